+incdir+rtl/include
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
rtl/hl_ram_fifo.v
rtl/hl_dma_data.v
rtl/hl_dma_irq.v
rtl/hl_dma_buffer.v
rtl/hl_dma_response.v
rtl/hl_cmp_step.v
rtl/hl_cmp.v
rtl/hl_dma.v

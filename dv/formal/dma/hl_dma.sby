# Stream writer proofs at reduced sizes (blocks of four records, four bursts in
# flight). The space task proves by induction that no burst passes the tail,
# with a ring of eight records. The order task checks record order, the
# records' ring places and the tail rule on W to depth 20, with a ring of four
# records. The reach task covers the first write after the ring wraps (step
# 18) and a write that fills the ring, both within that depth.

[tasks]
space
order
reach

[options]
timeout 1800
space: mode prove
space: depth 4
order: mode bmc
order: depth 20
reach: mode cover
reach: depth 20

[engines]
space: smtbmc yices
reach: smtbmc yices
order: abc bmc3

[script]
space: read_slang --single-unit --top hl_dma_formal hl_defs.vh hl_dma_sizes.vh hl_ram_1p.v hl_ram_fifo.v hl_dma_data.v hl_dma_irq.v hl_dma_buffer.v hl_dma_response.v hl_cmp_step.v hl_cmp.v hl_dma.v hl_dma_formal.sv
order: read_slang --single-unit -D HL_DMA_ORDER -G RING_SIZE=5 --top hl_dma_formal hl_defs.vh hl_dma_sizes.vh hl_ram_1p.v hl_ram_fifo.v hl_dma_data.v hl_dma_irq.v hl_dma_buffer.v hl_dma_response.v hl_cmp_step.v hl_cmp.v hl_dma.v hl_dma_formal.sv
reach: read_slang --single-unit -D HL_DMA_ORDER -G RING_SIZE=5 --top hl_dma_formal hl_defs.vh hl_dma_sizes.vh hl_ram_1p.v hl_ram_fifo.v hl_dma_data.v hl_dma_irq.v hl_dma_buffer.v hl_dma_response.v hl_cmp_step.v hl_cmp.v hl_dma.v hl_dma_formal.sv
prep -top hl_dma_formal
flatten
order: memory_map
reach: memory_map
opt -full
opt_clean

[files]
../../../rtl/include/hl_defs.vh
hl_dma_sizes.vh
../../../rtl/hl_ram_1p.v
../../../rtl/hl_ram_fifo.v
../../../rtl/hl_dma_data.v
../../../rtl/hl_dma_irq.v
../../../rtl/hl_dma_buffer.v
../../../rtl/hl_dma_response.v
../../../rtl/hl_cmp_step.v
../../../rtl/hl_cmp.v
../../../rtl/hl_dma.v
hl_dma_formal.sv

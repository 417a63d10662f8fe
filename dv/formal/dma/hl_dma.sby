[tasks]
space
order

[options]
timeout 1800
space: mode prove
space: depth 4
order: mode bmc
order: depth 18

[engines]
space: smtbmc yices
order: abc bmc3

[script]
space: read_slang --single-unit --top hl_dma_formal hl_defs.vh hl_dma_sizes.vh hl_ram_1r1w.v hl_dma_data.v hl_dma_irq.v hl_dma.v hl_dma_formal.sv
order: read_slang --single-unit -D HL_DMA_ORDER --top hl_dma_formal hl_defs.vh hl_dma_sizes.vh hl_ram_1r1w.v hl_dma_data.v hl_dma_irq.v hl_dma.v hl_dma_formal.sv
prep -top hl_dma_formal
flatten
order: memory_map
opt -full
opt_clean

[files]
../../../rtl/include/hl_defs.vh
hl_dma_sizes.vh
../../../rtl/hl_ram_1r1w.v
../../../rtl/hl_dma_data.v
../../../rtl/hl_dma_irq.v
../../../rtl/hl_dma.v
hl_dma_formal.sv

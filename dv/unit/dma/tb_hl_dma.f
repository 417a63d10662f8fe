+incdir+dv/axi
-f
dv/unit/dma/hl_dma.f
-f
dv/sim_models.f
dv/axi/hl_axi_mem.sv
dv/bind/hl_ram_fifo_checker.sv
dv/bind/hl_dma_checker.sv
dv/bind/hl_dma_bind.sv
dv/bind/hl_cmp_internal_checker.sv
dv/bind/hl_cmp_internal_bind.sv
dv/bind/hl_cmp_checker.sv
dv/bind/hl_cmp_bind.sv
dv/unit/dma/tb_hl_dma.sv

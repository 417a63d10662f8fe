+incdir+dv/axi
-f
dv/unit/dma/hl_dma.f
-f
dv/sim_models.f
dv/axi/hl_axi_mem.sv
dv/bind/hl_cmp_internal_checker.sv
dv/bind/hl_cmp_internal_bind.sv
dv/unit/cmp/tb_hl_cmp_dma.sv

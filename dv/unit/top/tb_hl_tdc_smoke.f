+incdir+dv/top
+incdir+dv/axi
-f rtl/hl_tdc.f
-f dv/sim_models.f
dv/bind/hl_cap_checker.sv
dv/bind/hl_fin_table_checker.sv
dv/bind/hl_fin_checker.sv
dv/bind/hl_fin_lookup_checker.sv
dv/bind/hl_crs_checker.sv
dv/bind/hl_chq_checker.sv
dv/bind/hl_dma_checker.sv
dv/bind/hl_dma_bind.sv
dv/bind/hl_cmp_internal_checker.sv
dv/bind/hl_cmp_internal_bind.sv
dv/bind/hl_cmp_checker.sv
dv/bind/hl_cmp_bind.sv
dv/bind/hl_reg_checker.sv
dv/bind/hl_reg_bind.sv
dv/bind/hl_channel_checker.sv
dv/bind/hl_channel_bind.sv
dv/axi/hl_axi_mem.sv
dv/unit/top/tb_hl_tdc_smoke.sv

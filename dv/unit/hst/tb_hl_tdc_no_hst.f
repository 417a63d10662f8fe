+incdir+rtl/include
-f rtl/hl_tdc_no_hst.f
-f dv/sim_models.f
dv/top/hl_axil_host.sv
dv/unit/hst/tb_hl_tdc_no_hst.sv

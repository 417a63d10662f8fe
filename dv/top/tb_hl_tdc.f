-f
rtl/hl_tdc.f
-f
dv/sim_models.f
dv/top/hl_delay_line.sv
dv/top/hl_axil_host.sv
dv/top/hl_axi_memory.sv
dv/top/tb_hl_tdc.sv

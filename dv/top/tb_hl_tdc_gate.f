+incdir+dv/top
+incdir+dv/axi
+incdir+rtl/include
+define+HL_TB_NETLIST
-f
dv/sim_models.f
dv/top/hl_delay_line.sv
dv/top/hl_axil_host.sv
dv/axi/hl_axi_mem.sv
dv/top/hl_tdc_known_outputs.sv
dv/top/tb_hl_tdc.sv

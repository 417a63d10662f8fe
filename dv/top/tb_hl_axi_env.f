+incdir+rtl/include
+incdir+dv/top
+incdir+dv/axi
dv/top/hl_axil_host.sv
dv/axi/hl_axi_mem.sv
dv/top/tb_hl_axi_env.sv

+incdir+rtl/include
dv/top/hl_axil_host.sv
dv/top/hl_axi_memory.sv
dv/top/tb_hl_axi_env.sv

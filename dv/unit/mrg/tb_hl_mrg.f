+incdir+rtl/include
rtl/hl_mrg_node.v
rtl/hl_mrg.v
dv/bind/hl_mrg_checker.sv
dv/unit/mrg/hl_mrg_bind.sv
dv/unit/mrg/tb_hl_mrg.sv

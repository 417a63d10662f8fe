-f
dv/unit/cmp/hl_cmp.f
dv/bind/hl_cmp_internal_checker.sv
dv/bind/hl_cmp_internal_bind.sv
dv/unit/cmp/tb_hl_cmp.sv

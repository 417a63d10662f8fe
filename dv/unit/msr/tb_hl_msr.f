+incdir+rtl/include
-f rtl/hl_msr.f
dv/bind/hl_msr_checker.sv
dv/bind/hl_msr_context_checker.sv
dv/bind/hl_msr_bind.sv
dv/unit/msr/tb_hl_msr.sv

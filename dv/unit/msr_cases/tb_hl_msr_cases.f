+incdir+rtl/include
+incdir+dv/unit/hst
-f rtl/hl_msr.f
dv/unit/msr_cases/tb_hl_msr_cases.sv
dv/bind/hl_unit_port_checker.sv
dv/bind/hl_msr_checker.sv
dv/bind/hl_msr_context_checker.sv
dv/bind/hl_msr_bind.sv

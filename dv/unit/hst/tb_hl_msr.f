+incdir+rtl/include
+incdir+dv/unit/hst
-f dv/sim_models.f
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
-f rtl/hl_msr.f
dv/unit/hst/tb_hl_msr.sv
dv/bind/hl_unit_port_checker.sv
dv/bind/hl_msr_checker.sv
dv/bind/hl_msr_context_checker.sv
dv/bind/hl_msr_bind.sv

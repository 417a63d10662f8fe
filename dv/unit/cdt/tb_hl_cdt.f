+incdir+rtl/include
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
rtl/hl_ram_count.v
-f
rtl/hl_cdt.f
-f
dv/sim_models.f
dv/bind/hl_unit_port_checker.sv
dv/bind/hl_cdt_checker.sv
dv/bind/hl_cdt_bind.sv
dv/bind/hl_ram_count_checker.sv
dv/bind/hl_ram_count_bind.sv
dv/unit/cdt/hl_cdt_ports.sv
dv/unit/cdt/hl_cdt_harness.sv
dv/unit/cdt/tb_hl_cdt.sv

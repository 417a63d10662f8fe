+incdir+rtl/include
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
-f
rtl/hl_wnd.f
-f
dv/sim_models.f
dv/bind/hl_wnd_checker.sv
dv/bind/hl_wnd_bind.sv
dv/bind/hl_unit_port_checker.sv
dv/unit/wnd/tb_hl_wnd.sv

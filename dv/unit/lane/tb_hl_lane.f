+incdir+rtl/include
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
-f
rtl/hl_lane.f
-f
dv/sim_models.f
dv/bind/hl_lane_checker.sv
dv/unit/lane/tb_hl_lane.sv

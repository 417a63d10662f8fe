+incdir+rtl/include
+incdir+dv/unit/cap
rtl/hl_priority_encoder.v
rtl/hl_cap_line.v
rtl/hl_cap.v
dv/unit/cap/tb_hl_cap_smoke.sv
dv/bind/hl_cap_checker.sv

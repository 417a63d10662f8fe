+incdir+rtl/include
+incdir+dv/unit/cap
-y rtl
+libext+.v
dv/unit/cap/tb_hl_cap.sv
dv/bind/hl_cap_checker.sv

+incdir+rtl/include
-y rtl
+libext+.v
dv/unit/cap/tb_hl_cap.sv
dv/bind/hl_cap_checker.sv

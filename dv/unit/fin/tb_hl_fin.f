+incdir+rtl/include
+incdir+dv/unit/fin
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
rtl/hl_crs_counter.v
rtl/hl_crs.v
rtl/hl_fin_table.v
rtl/hl_fin_linear.v
rtl/hl_fin_time.v
rtl/hl_fin.v
-f
dv/sim_models.f
dv/bind/hl_crs_checker.sv
dv/bind/hl_fin_table_checker.sv
dv/bind/hl_fin_checker.sv
dv/bind/hl_fin_lookup_checker.sv
dv/bind/hl_swap_checker.sv
dv/unit/fin/tb_hl_fin.sv

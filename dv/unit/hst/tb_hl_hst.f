+incdir+rtl/include
+incdir+dv/unit/hst
-f dv/sim_models.f
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
rtl/hl_ram_count.v
-f rtl/hl_hst.f
dv/unit/hst/tb_hl_hst.sv
dv/bind/hl_unit_port_checker.sv
dv/bind/hl_hst_checker.sv
dv/bind/hl_hst_bin_checker.sv
dv/bind/hl_hst_fifo_checker.sv
dv/bind/hl_hst_pair_checker.sv
dv/bind/hl_hst_step_checker.sv
dv/bind/hl_hst_near_checker.sv
dv/bind/hl_hst_bind.sv
dv/bind/hl_ram_count_checker.sv
dv/bind/hl_ram_count_bind.sv

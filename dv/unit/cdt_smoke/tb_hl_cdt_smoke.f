+incdir+rtl/include
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
rtl/hl_ram_fifo.v
rtl/hl_ram_count.v
rtl/hl_priority_encoder.v
rtl/hl_cap_line.v
rtl/hl_cap.v
rtl/hl_crs_counter.v
rtl/hl_crs.v
rtl/hl_fin_linear.v
rtl/hl_fin_table.v
rtl/hl_fin_time.v
rtl/hl_fin.v
rtl/hl_chq_counter.v
rtl/hl_chq_count_fifo.v
rtl/hl_chq_queue.v
rtl/hl_chq.v
rtl/hl_channel.v
-f
rtl/hl_cdt.f
-f
dv/sim_models.f
dv/bind/hl_cap_checker.sv
dv/bind/hl_fin_table_checker.sv
dv/bind/hl_fin_checker.sv
dv/bind/hl_fin_lookup_checker.sv
dv/bind/hl_chq_checker.sv
dv/bind/hl_ram_fifo_checker.sv
dv/bind/hl_unit_port_checker.sv
dv/bind/hl_cdt_checker.sv
dv/bind/hl_cdt_bind.sv
dv/bind/hl_ram_count_checker.sv
dv/bind/hl_ram_count_bind.sv
dv/unit/cdt/hl_cdt_ports.sv
dv/unit/cdt/hl_cdt_harness.sv
dv/unit/cdt_smoke/tb_hl_cdt_smoke.sv

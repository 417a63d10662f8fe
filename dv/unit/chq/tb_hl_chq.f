-f
dv/unit/chq/hl_chq.f
-f
dv/sim_models.f
dv/bind/hl_chq_checker.sv
dv/bind/hl_ram_fifo_checker.sv
dv/unit/chq/tb_hl_chq.sv

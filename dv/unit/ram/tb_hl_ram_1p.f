-f
rtl/hl_tdc.f
-f
dv/sim_models.f
dv/unit/ram/tb_hl_ram_1p.sv

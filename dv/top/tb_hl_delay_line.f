dv/top/hl_delay_line.sv
dv/top/tb_hl_delay_line.sv

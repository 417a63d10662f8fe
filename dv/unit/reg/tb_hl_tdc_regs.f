+incdir+rtl/include
+incdir+dv/unit/reg
rtl/hl_reg_channel.v
rtl/hl_reg_read.v
rtl/hl_reg_reset.v
rtl/hl_reg_unit.v
rtl/hl_reg_write.v
rtl/hl_reg_global.v
rtl/hl_reg_table.v
rtl/hl_reg_irq.v
rtl/hl_reg.v
dv/bind/hl_reg_checker.sv
dv/bind/hl_reg_bind.sv
dv/unit/reg/tb_hl_tdc_regs.sv

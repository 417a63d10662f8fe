rtl/hl_msr_square.v
rtl/hl_msr_acc.v
rtl/hl_msr_buffer.v
rtl/hl_msr_order.v
rtl/hl_msr_mode.v
rtl/hl_msr_context.v
rtl/hl_msr_regs.v
rtl/hl_msr.v

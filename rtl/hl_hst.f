rtl/hl_hst_fifo.v
rtl/hl_hst_counter.v
rtl/hl_hst_intake.v
rtl/hl_hst_pair.v
rtl/hl_hst_rmw.v
rtl/hl_hst_bin.v
rtl/hl_hst_bank.v
rtl/hl_hst_step.v
rtl/hl_hst_coinc.v
rtl/hl_hst_regs.v
rtl/hl_hst.v

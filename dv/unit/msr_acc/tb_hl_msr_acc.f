+incdir+rtl/include
-f rtl/hl_msr.f
dv/unit/msr_acc/tb_hl_msr_acc.sv

+incdir+rtl/include
rtl/hl_cmp_step.v
rtl/hl_cmp.v

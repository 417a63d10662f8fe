+incdir+rtl/include
rtl/hl_ram_1r1w.v

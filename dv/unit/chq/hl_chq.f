+incdir+rtl/include
rtl/hl_ram_1r1w.v
rtl/hl_ram_1p.v
rtl/hl_ram_fifo.v
rtl/hl_chq_counter.v
rtl/hl_chq_count_fifo.v
rtl/hl_chq_queue.v
rtl/hl_chq.v

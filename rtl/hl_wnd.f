rtl/hl_wnd_sampler.v
rtl/hl_wnd_ring.v
rtl/hl_wnd_deque.v
rtl/hl_wnd_tdev.v
rtl/hl_wnd_engine.v
rtl/hl_wnd_regs.v
rtl/hl_wnd.v

rtl/hl_cdt_histogram.v
rtl/hl_cdt_count.v
rtl/hl_cdt_build.v
rtl/hl_cdt_offset.v
rtl/hl_cdt_settings.v
rtl/hl_cdt_control.v
rtl/hl_cdt.v

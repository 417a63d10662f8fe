rtl/hl_lane.v

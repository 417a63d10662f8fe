`verilator_config

// Build the capture line once for every instance
hier_block -module "hl_cap_line"

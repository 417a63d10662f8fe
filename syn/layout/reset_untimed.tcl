# Leave the reset port untimed during the floorplan's repair
set_false_path -from [get_ports rst_n]

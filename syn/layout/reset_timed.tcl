# Time the reset port again from placement on
unset_path_exceptions -from [get_ports rst_n]

# placement has buffered the reset net, so time it from here on
unset_path_exceptions -from [get_ports rst_n]

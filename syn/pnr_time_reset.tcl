# Take back the false path of the SDC from rst_n into the registers
unset_path_exceptions -from [get_ports rst_n]

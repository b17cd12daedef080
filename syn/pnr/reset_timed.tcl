# Put the reset back into timing before the floorplan writes its constraints
unset_path_exceptions -from [get_ports rst_n]

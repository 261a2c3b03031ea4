unset_path_exceptions -from [get_ports rst_n]
puts "rst_n is timed from here on"

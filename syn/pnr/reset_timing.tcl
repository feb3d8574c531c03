# Reset timing from the clock tree on

# Placement has buffered the reset net, so recovery and removal are timed from here
puts "reset timing: taking back the false paths from rst_n"
unset_path_exceptions -from [get_ports rst_n]

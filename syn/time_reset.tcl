# Reset timing after placement

# Remove the cut on rst_ni from the constraints once placement has buffered
# the reset net. The stage writes its constraints with the cut gone, so the
# clock tree, routing and final reports time recovery and removal.
puts "time_reset: timing rst_ni from here on"
unset_path_exceptions -from [get_ports rst_ni]

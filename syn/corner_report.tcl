# Sign-off reports per corner

# The flow's metrics keep only the worst slack over all corners, so the
# worst setup and hold endpoints are written for each corner apart. The
# summary reads these files and fails where one is missing or unreadable.
set report_dir $::env(REPORTS_DIR)
set corner_file $report_dir/6_corners.rpt
set constraint_file $report_dir/6_constraints.rpt

# Report the worst endpoint of each path group, per corner and check
file delete -force $corner_file
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set channel [open $corner_file a]
    puts $channel "section $corner $check"
    close $channel
    report_checks -corner $corner -path_delay $check -group_path_count 1 \
      -format end -digits 2 -no_line_splits >> $corner_file
  }
}
set channel [open $corner_file a]
puts $channel "routed [design_is_routed]"
puts $channel "end"
close $channel

# List ports without both delays, untimed endpoints and loops
check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops > $constraint_file
set channel [open $constraint_file a]
puts $channel "end"
close $channel

puts "corner_report: per-corner slack in $corner_file"

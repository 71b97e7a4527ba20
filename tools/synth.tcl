# gatesyn synthesis of Imphal-FMCW at the ASAP7 slow corner

# Settings from the environment
proc setting {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

foreach required {IMF_ROOT FLOW_HOME} {
  if {![info exists ::env($required)]} {
    puts "synth: ERROR, $required is not set"
    exit 1
  }
}

set root $::env(IMF_ROOT)
set platform [setting PLATFORM_DIR $::env(FLOW_HOME)/platforms/asap7]
set top [setting SYNTH_TOP imf_top]
set file_list [setting SYNTH_LIST $root/rtl/imf.f]
set sdc [setting SYNTH_SDC $root/syn/imf.sdc]
set out [setting SYNTH_OUT $root/build/synth]
set threads [setting SYNTH_THREADS 2]
set effort [setting SYNTH_EFFORT medium]
set path_count [setting SYNTH_PATHS 20]
set skip_missing [setting SYNTH_SKIP_MISSING 0]
set keep_nets [setting SYNTH_KEEP_NETS ""]

file mkdir $out
puts "synth: top $top, output in $out"

# Libraries, slow corner, RVT
# The cell libraries come first because the first library sets the time
# unit, picoseconds, in which the constraints are written. The RAM macros'
# libraries are in nanoseconds and only follow.
set lib_dir $platform/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros {fakeram_256x64 fakeram_256x128 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256}

foreach lib $cell_libs {
  read_liberty $lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Keep the platform's barred cells out
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Wires of the process
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# Read the sources named by the file list
proc expand_env {text} {
  return [regsub -all {\$\{?([A-Za-z_][A-Za-z0-9_]*)\}?} $text {$::env(\1)}]
}

set channel [open $file_list r]
set sources {}
set include_dirs {}
while {[gets $channel line] >= 0} {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq ""} {
    continue
  }
  set line [subst -nocommands -nobackslashes [expand_env $line]]
  if {[string match "+incdir+*" $line]} {
    lappend include_dirs [string range $line 8 end]
  } elseif {[file exists $line]} {
    lappend sources $line
  } elseif {$skip_missing} {
    puts "synth: $line is missing, read without it"
  } else {
    puts "synth: ERROR, $line is missing"
    exit 1
  }
}
close $channel
puts "synth: [llength $sources] sources from $file_list"

set read_args [list -top $top -define IMF_ASAP7_MACROS=1 -ignore_assertions]
foreach dir $include_dirs {
  lappend read_args -include $dir
}

# Registers keep the polarity of the source, for the equivalence check
set_design_rules -same_polarity
set_reset_inputs rst_ni
set_thread_count $threads
read_rtl {*}$read_args {*}$sources

# Keep the nets that a netlist bench reads by name
# dont_touch also gives such a net a gate of its own and no buffers.
foreach net $keep_nets {
  puts "synth: keeping net $net under its name"
  set_dont_touch [get_nets $net]
}

read_sdc $sdc

# Build
synthesize -effort $effort -stages $out/stages

# Reports
report_results > $out/results.txt
report_worst_slack -max > $out/worst_slack.txt
report_tns > $out/tns.txt
report_checks -path_count $path_count -group_path_count $path_count > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_estimate > $out/estimate.txt
report_memories > $out/memories.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.txt
report_self_check > $out/self_check.txt

write_netlist $out/$top.v

puts "synth: worst setup slack [worst_slack -max] ps"
puts "synth: done, netlist $out/$top.v"

# Full-design synthesis

lassign $argv top rtl_list sdc out_dir
set libraries [lrange $argv 4 end]

# Expand a file list, paths from the repository root
proc list_files {list_file} {
  set files {}
  set stream [open $list_file]
  foreach line [split [read $stream] "\n"] {
    set line [string trim [regsub {//.*} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[list_files [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $stream
  return $files
}

# Read the cells first, so their picosecond units hold, and the macros last
read_liberty {*}$libraries
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_rtl -top $top {*}[list_files $rtl_list]
set_reset_inputs rst_ni
link_design $top
read_sdc $sdc

# Keep the inner stages, which guide the equivalence check
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Report area and the worst paths
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 3 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_tns -max

# Judge timing by the layout estimate, which times the buffers that layout
# adds on high-fanout nets. The netlist paths above leave those nets
# unbuffered and are kept for reference.
set stream [open $out_dir/estimate.txt]
set estimate [read $stream]
close $stream
set slacks [regexp -all -inline {slack (-?[0-9.]+)} $estimate]
if {[llength $slacks] == 0} {
  puts "synthesis: no path found in the layout estimate"
  exit 1
}
set estimate_slack 1e30
foreach {match value} $slacks {
  if {$value < $estimate_slack} {
    set estimate_slack $value
  }
}
puts "netlist worst setup slack [worst_slack -max] ps, endpoints in $out_dir/endpoints.txt"
puts "layout estimate worst setup slack $estimate_slack ps, paths in $out_dir/estimate.txt"
if {$estimate_slack < 0} {
  puts "synthesis: timing not met at the slow corner"
  exit 1
}

# Layout sign-off figures

# Worst slack of a set of path ends, or none when the set is empty
proc worst_slack {path_ends} {
  set worst none
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# Write slack per corner, port constraints, routing and instance counts to
# one report
proc write_signoff {report_name reset_port} {
  set report [open $::env(REPORTS_DIR)/$report_name w]
  set block [ord::get_db_block]

  # Find the worst setup and hold slack of every corner
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set worst [worst_slack [find_timing_paths -path_delay $delay -corner $corner]]
      puts $report "slack $corner $check $worst"
    }
  }

  # List the ports that the timer finds without an input or output delay
  puts $report "port delays begin"
  sta::redirect_string_begin
  check_setup -verbose -no_input_delay -no_output_delay
  foreach line [split [sta::redirect_string_end] "\n"] {
    if {[string trim $line] ne ""} {
      puts $report "port delays: $line"
    }
  }
  puts $report "port delays end"

  # Time the reset input into the synchronizer at every corner. No path
  # means that the port has no delay for that check.
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set path_ends [find_timing_paths -from [get_ports $reset_port] -path_delay $delay -corner $corner]
      puts $report "reset $corner $check [worst_slack $path_ends]"
    }
  }

  # Count signal nets with two or more pins and no detailed wire
  set unrouted 0
  set signal_nets 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $report "nets signal $signal_nets unrouted $unrouted"

  # Count the cells, macros and their area, without fillers and taps
  set cells 0
  set macros 0
  set area 0.0
  set dbu [$block getDbUnitsPerMicron]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
      continue
    }
    if {[$master isBlock]} {
      incr macros
    } else {
      incr cells
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
  puts $report "instances cells $cells macros $macros"
  puts $report "area [format %.1f $area]"
  close $report
}

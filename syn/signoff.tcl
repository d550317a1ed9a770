# Layout sign-off figures

# Write slack per corner, routing and instance counts to one report
proc write_signoff {report_name} {
  set report [open $::env(REPORTS_DIR)/$report_name w]
  set block [ord::get_db_block]

  # Find the worst setup and hold slack of every corner
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set worst ""
      foreach path_end [find_timing_paths -path_delay $delay -corner $corner] {
        set slack [get_property $path_end slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      puts $report "slack $corner $check $worst"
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

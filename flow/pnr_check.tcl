# Sign-off check of a routed block for `make pnr` and `make pnr-<block>`: every signal net routed,
# no router DRC violation, and no negative worst setup (slow corner) or hold (fast corner) slack
# per clock and at the ports, resets included, on the final database with its extracted
# parasitics and the constraints' margins. Exits 1 on any miss, a missing report or margin, a
# clock with no timed path, or a port with none that is not cut, unloaded or tied to a constant.
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set failed 0
proc miss {text} { global failed; puts "FAIL: $text"; set failed 1 }

foreach file [list $results/6_final.odb $results/6_final.sdc $results/6_final.spef \
                  $reports/5_route_drc.rpt] {
  if {![file exists $file]} { puts "FAIL: missing $file"; exit 1 }
}

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
define_corners WC BC
foreach corner {WC BC} tag {SS FF} {
  foreach lib [list AO_RVT_${tag}_nldm_211120.lib.gz INVBUF_RVT_${tag}_nldm_220122.lib.gz \
                   OA_RVT_${tag}_nldm_211120.lib.gz SEQ_RVT_${tag}_nldm_220123.lib \
                   SIMPLE_RVT_${tag}_nldm_211120.lib.gz] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$lib
  }
  foreach lib $::env(MACRO_LIBS) { read_liberty -corner $corner $lib }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

# The sign-off margins must have reached the final constraints: a nonzero setup and hold
# uncertainty for every clock checked (the flow writes one line per clock and kind)
set sdc_file [open $results/6_final.sdc]
set sdc [read $sdc_file]
close $sdc_file
foreach clock $::env(PNR_CLOCKS) {
  foreach kind {setup hold} {
    set margin [regexp -inline -line "^set_clock_uncertainty -$kind (\\S+) \\{?$clock\\}?\$" $sdc]
    if {[llength $margin] != 2 || [lindex $margin 1] <= 0} {
      miss "$clock has no $kind clock uncertainty in the final constraints"
    } else {
      puts [format "%-9s %-5s margin %s ps" $clock $kind [lindex $margin 1]]
    }
  }
}

# The router's DRC report lists one "violation type" line per violation; empty means clean
set drc_file [open $reports/5_route_drc.rpt]
set drc [regexp -all -line {^\s*violation type} [read $drc_file]]
close $drc_file
puts "router DRC violations: $drc"
if {$drc != 0} { miss "router DRC violations" }

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
}
puts "signal nets without a routed wire: $unrouted"
if {$unrouted != 0} { miss "unrouted nets" }

proc worst {corner group delay} {
  set paths [find_timing_paths -corner $corner -path_group [list $group] -path_delay $delay \
                 -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} { return "none" }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}
foreach clock $::env(PNR_CLOCKS) {
  foreach {corner delay what} {WC max setup BC min hold} {
    set slack [worst $corner $clock $delay]
    puts [format "%-9s %-5s %s worst slack %s ps" $clock $what $corner $slack]
    if {$slack eq "none"} { miss "$clock has no timed $what endpoint" } elseif {$slack < 0} {
      miss "$clock $what slack negative"
    }
  }
}
# Every port on its own: each input but the clocks and the asynchronous pins cut by false paths
# (PNR_UNTIMED_INPUTS) and each output must have a timed setup (slow) and hold (fast) path, so a
# port left without a minimum delay fails here; the worst slack of each side is printed
proc port_slack {corner delay side port} {
  set paths [find_timing_paths -corner $corner -path_delay $delay -$side $port \
                 -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} { return "none" }
  return [get_property [lindex $paths 0] slack]
}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] { lappend clock_ports [get_full_name $source] }
}
# A port without a timed path passes only where the layout shows that it has no path to time:
# an input that drives no cell pin (a pin the specification ignores) or an output whose one
# driver is a tie cell (a constant bit); each such port is named
proc pathless {name} {
  set bterm [[ord::get_db_block] findBTerm $name]
  if {$bterm eq "NULL"} { return "" }
  set net [$bterm getNet]
  if {$net eq "NULL"} { return "" }
  set drivers {}
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} { lappend drivers [[[$iterm getInst] getMaster] getName] }
  }
  if {[$bterm getIoType] eq "INPUT"} {
    if {[llength [$net getITerms]] == 0} { return "drives no cell" }
  } elseif {[llength $drivers] == 1 && [string match TIE* [lindex $drivers 0]]} {
    return "tied to a constant"
  }
  return ""
}
foreach {side what ports} [list from inputs [all_inputs] to outputs [all_outputs]] {
  foreach {corner delay check} {WC max setup BC min hold} {
    set worst "none"
    set timed 0
    set missing 0
    set untimed 0
    set no_path 0
    foreach port $ports {
      set name [get_full_name $port]
      if {$name in $clock_ports} { continue }
      if {$side eq "from" && $name in $::env(PNR_UNTIMED_INPUTS)} { incr untimed; continue }
      set slack [port_slack $corner $delay $side $port]
      if {$slack eq "none"} {
        set reason [pathless $name]
        if {$reason eq ""} { miss "$name has no timed $check path"; incr missing; continue }
        if {$check eq "setup"} { puts [format "%-9s %s: %s, no path to time" $what $name $reason] }
        incr no_path
        continue
      }
      incr timed
      if {$worst eq "none" || $slack < $worst} { set worst $slack }
    }
    # A block whose every input but its clocks is asynchronous and cut has no timed input
    if {$worst eq "none" && $side eq "from" && $missing == 0 && $untimed > 0} {
      puts [format "%-9s %-5s %s none timed: %d asynchronous inputs cut, %d with no path" $what \
                $check $corner $untimed $no_path]
      continue
    }
    if {$worst eq "none"} { miss "no timed $check path $side the $what"; continue }
    puts [format "%-9s %-5s %s worst slack %.1f ps over %d ports" $what $check $corner $worst \
              $timed]
    if {$worst < 0} { miss "$check slack negative $side the $what" }
  }
}
# The asynchronous pins are cut: none of them may have a timed path
foreach name $::env(PNR_UNTIMED_INPUTS) {
  foreach {corner delay} {WC max BC min} {
    if {[port_slack $corner $delay from [get_ports $name]] ne "none"} {
      miss "$name is meant to be cut but has a timed path"
    }
  }
}
# Reset recovery and removal checks, and the bounded crossings (max delay), where present
foreach {group corner delay what} {asynchronous WC max recovery asynchronous BC min removal
                                   "path delay" WC max max-delay} {
  set slack [worst $corner $group $delay]
  puts [format "%-9s %-8s %s worst slack %s ps" $group $what $corner $slack]
  if {$slack ne "none" && $slack < 0} { miss "$group $what slack negative" }
}
puts "cells [llength [get_cells *]]"
report_design_area
if {$failed} { puts "PNR CHECK FAILED"; exit 1 }
puts "PNR CHECK PASSED"
exit 0

# ============================================================================
# sta.tcl : Slow-corner timing report of a synthesized netlist
# ============================================================================

set top        $::env(WJR_TOP)
set netlist    $::env(WJR_NETLIST)
set sdc        $::env(WJR_SDC)
set report_dir $::env(WJR_REPORT_DIR)
set macro_ref  fakeregfile_128x64
set path_count 20

foreach lib $::env(WJR_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design $top

read_sdc $sdc

set summary [open $report_dir/summary.txt w]
set failures {}

proc put {channel text} {
  puts $channel $text
  puts $text
}

# ============================================================================
# Size
# ============================================================================
set cells  [get_cells *]
set macros [get_cells -quiet -filter "ref_name == $macro_ref" *]
put $summary [format "%-24s %s" design $top]
put $summary [format "%-24s %d" cells [llength $cells]]
put $summary [format "%-24s %d" "macros ($macro_ref)" [llength $macros]]

# ============================================================================
# Slack per clock
# ============================================================================
# Each clock is its own path group, so a group holds the paths the clock
# captures. A clock that captures nothing is reported as a failure. Hold is
# listed for information only, because the clocks are ideal until the layout
# flow builds their trees and repairs hold.
put $summary ""
put $summary [format "%-20s %10s %12s %10s %8s %14s" clock "period" "WNS (ps)" "TNS (ps)" "failing" "hold WNS (ps)"]
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
set other_groups {}
foreach group [sta::path_group_names] {
  if {[lsearch -exact $clock_names $group] < 0 && $group != "unconstrained"} {
    lappend other_groups $group
  }
}

# Groups other than clocks (gated clock, asynchronous checks, path delay)
# may be empty
foreach name [concat $clock_names $other_groups] {
  set is_clock [expr {[lsearch -exact $clock_names $name] >= 0}]
  set period   [expr {$is_clock ? [format "%.1f" [get_property [get_clocks $name] period]] : "-"}]
  set ends     [find_timing_paths -path_delay max -path_group [list $name] \
                  -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  if {[llength $ends] == 0} {
    put $summary [format "%-20s %10s %12s %10s %8s %14s" $name $period "no paths" "-" "-" "-"]
    if {$is_clock} {
      lappend failures "$name: no paths found"
    }
    continue
  }
  set worst  [get_property [lindex $ends 0] slack]
  set total  0.0
  set failed 0
  foreach end $ends {
    set slack [get_property $end slack]
    if {$slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr failed
    }
  }
  set hold_ends [find_timing_paths -path_delay min -path_group [list $name] -group_path_count 1]
  if {[llength $hold_ends] == 0} {
    set hold_text "no paths"
  } else {
    set hold_text [format "%.1f" [get_property [lindex $hold_ends 0] slack]]
  }
  put $summary [format "%-20s %10s %12.1f %10.1f %8d %14s" $name $period $worst $total $failed $hold_text]
  if {$worst < 0} {
    lappend failures [format "%s: WNS %.1f ps, TNS %.1f ps" $name $worst $total]
  }
}

# ============================================================================
# Worst paths
# ============================================================================
# Logic depth counts the cells a path passes through after its start point
proc path_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    if {[get_property [get_property $point pin] direction] == "output"} {
      incr depth
    }
  }
  set start [get_full_name [get_property $path_end startpoint]]
  if {[llength [get_ports -quiet $start]] == 0} {
    incr depth -1
  }
  return [expr {max($depth, 0)}]
}

set worst_paths [find_timing_paths -path_delay max -sort_by_slack \
                   -group_path_count $path_count -endpoint_path_count 1]
set worst_paths [lrange $worst_paths 0 [expr {$path_count - 1}]]

put $summary ""
put $summary "Worst $path_count setup paths"
put $summary [format "%-4s %10s %6s %-16s %-16s %s" rank "slack" depth launch capture "start -> end"]
set rank 0
foreach path_end $worst_paths {
  incr rank
  set start [get_full_name [get_property $path_end startpoint]]
  set end   [get_full_name [get_property $path_end endpoint]]
  set launch  [get_name [get_property $path_end startpoint_clock]]
  set capture [get_name [get_property $path_end endpoint_clock]]
  put $summary [format "%-4d %10.1f %6d %-16s %-16s %s -> %s" $rank \
    [get_property $path_end slack] [path_depth $path_end] $launch $capture $start $end]
}

# Full reports
report_checks -path_delay max -sort_by_slack -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $report_dir/worst_paths.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 > $report_dir/hold_paths.rpt
report_clock_properties > $report_dir/clocks.rpt
check_setup -verbose > $report_dir/check_setup.rpt

# Unconstrained endpoints, listed in the check report
set handle [open $report_dir/check_setup.rpt r]
set checks [read $handle]
close $handle
set unconstrained 0
regexp {There are ([0-9]+) unconstrained endpoints} $checks -> unconstrained
put $summary ""
put $summary [format "%-24s %d (check_setup.rpt)" "unconstrained endpoints" $unconstrained]

# ============================================================================
# Result
# ============================================================================
put $summary ""
if {[llength $failures] == 0} {
  put $summary "PASS synth $top"
} else {
  foreach failure $failures {
    put $summary "miss $failure"
  }
  put $summary "FAIL synth $top"
}
close $summary

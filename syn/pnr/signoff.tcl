# ============================================================================
# signoff.tcl : Routed nets and worst slack per clock and corner
# ============================================================================

# Run through the flow's script target on the final database, with the
# parasitics that the final step extracted after routing
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef [file join $::env(RESULTS_DIR) 6_final.spef]

set out [open [file join $::env(REPORTS_DIR) 7_signoff.rpt] w]

# ============================================================================
# Routing
# ============================================================================
# A signal net with two or more terminals and no wire is unrouted
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $signal_nets"
puts $out "unrouted $unrouted"

# ============================================================================
# Worst slack
# ============================================================================
# One line per clock, corner and check, and "none" for a clock that captures
# no path
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -to $clock -path_delay $delay -corner $corner \
                   -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
      set worst none
      foreach path $paths {
        set slack [get_property $path slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
      puts $out "slack $name $corner $check $worst"
    }
  }
}
close $out

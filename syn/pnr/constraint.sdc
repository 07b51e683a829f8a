# ============================================================================
# constraint.sdc : Layout timing constraints of every unit
# ============================================================================

# Units are picoseconds and femtofarads (ASAP7 libraries)

set unit $::env(WJR_PNR_UNIT)

# ============================================================================
# Clocks
# ============================================================================
set core_period   2083
set shift_divide  2
set shift_period  [expr {$shift_divide * $core_period}]
set func_period   2083
set tester_period 10000
set tck_period    20000
set num_domains   4

# Clock ports of each unit
set core_port [dict create \
  slice   {} \
  stream  i_core_clk \
  seq     i_core_clk \
  clk     i_core_clk \
  clkcam  i_core_clk \
  regfile i_clk \
  ctrl    i_clk \
  sig     i_core_clk \
  collect i_core_clk \
  log     i_clk \
  tap     i_core_clk \
  sigwalk {} \
  sigwrite {} \
  sigread i_clk \
  sigram  i_rd_clk \
  pin     {}]
set shift_port [dict create \
  slice   i_clk \
  stream  i_shift_clk \
  seq     i_clk \
  clk     {} \
  clkcam  {} \
  regfile {} \
  ctrl    {} \
  sig     i_clk \
  collect i_clk \
  log     {} \
  tap     {} \
  sigwalk i_clk \
  sigwrite i_clk \
  sigread {} \
  sigram  i_wr_clk \
  pin     i_clk]

set clock_ports {}
set core_clock_port [dict get $core_port $unit]
set shift_clock_port [dict get $shift_port $unit]

if {$core_clock_port ne {}} {
  create_clock -name core_clk -period $core_period [get_ports $core_clock_port]
  lappend clock_ports $core_clock_port
}

# In the build the shift clock is the divider register, which toggles on the
# core edge. A unit that takes it as a port gets it as a clock of twice the
# core period whose rising edge falls on a core rising edge, and its paths
# to and from the core clock are timed as in the build.
if {$shift_clock_port ne {}} {
  create_clock -name clk_shift -period $shift_period \
    -waveform [list 0 [expr {$shift_period / 2}]] [get_ports $shift_clock_port]
  lappend clock_ports $shift_clock_port
}

# The clock controller holds the divider itself
if {$unit in {clk clkcam}} {
  set shift_div_pin [get_pins -of_objects [get_cells {u_shift_div.o_clk$_DFF*}] \
                       -filter "direction == output"]
  create_generated_clock -name clk_shift -source [get_ports i_core_clk] \
    -divide_by $shift_divide $shift_div_pin
  for {set d 0} {$d < $num_domains} {incr d} {
    create_clock -name func_clk$d -period $func_period [get_ports "i_func_clk\[$d\]"]
  }
  lappend clock_ports i_func_clk* i_tester_clk
}

# The camera variant passes the divided clock or the tester clock through
# its shift clock mux, and both clocks propagate through the mux gate to the
# shift domain. The mux never passes both. A generated clock per source on
# the gate output, as in the synthesis constraints of the camera build, puts
# two clocks on one net, which clock tree synthesis refuses.
set tester_group {}
if {$unit eq "clkcam"} {
  create_clock -name tester_clk -period $tester_period [get_ports i_tester_clk]
  set tester_group [list -group tester_clk]
}

# Functional clocks and the tester clock have their own sources and are
# asynchronous to the core clock and to one another. Their crossings pass
# synchronizers.
if {$unit in {clk clkcam}} {
  set_clock_groups -asynchronous \
    -group {core_clk clk_shift} \
    {*}$tester_group \
    -group func_clk0 \
    -group func_clk1 \
    -group func_clk2 \
    -group func_clk3
}

# The TAP runs on TCK, which the tester drives with no relation to the core
# clock. Its crossings pass the access handshake and synchronizers.
if {$unit eq "tap"} {
  create_clock -name tck -period $tck_period [get_ports i_tck]
  lappend clock_ports i_tck
  set_clock_groups -asynchronous \
    -group core_clk \
    -group tck
}

# In a tester session the pin router's clock is the tester clock, and in
# every other session the divided core clock. Both are declared on its
# clock port. The mux in front never passes both, and the configuration that
# the shift clock launches here is locked while a session runs, so nothing
# crosses between the two.
if {$unit eq "pin"} {
  create_clock -name tester_clk -period $tester_period -add [get_ports i_clk]
  set_clock_groups -logically_exclusive \
    -group clk_shift \
    -group tester_clk
}

# ============================================================================
# Port environment
# ============================================================================
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet $clock_ports]]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Maximum delays share the period of the port's clock between the driving
# unit, the wire and the receiving unit.
set in_max_share   0.20
set out_max_share  0.20

# Minimum delays are one hold budget in picoseconds for every clock. A unit
# keeps each output stable for that long after the clock edge and counts on
# the same from each input. A share of the period would ask for 100 to
# 200 ps of hold buffers on every port of a unit.
set hold_budget    25

# Every port delay is taken from the clock edge at a register of the unit,
# so it moves with the clock tree. In the build one balanced tree feeds the
# registers on both sides of a port, and a delay from the clock port would
# leave the whole insertion delay of the tree as hold to be repaired.
proc reference_pin {clock} {
  return [lindex [all_registers -rise_clock $clock -edge_triggered -clock_pins] 0]
}

proc port_delays {clock period inputs outputs {launch_offset 0} args} {
  global in_max_share out_max_share hold_budget
  set reference [reference_pin $clock]
  set options [list -clock $clock {*}$args]
  if {$reference ne {} && "-reference_pin" ni $args} {
    lappend options -reference_pin $reference
  }
  if {[llength $inputs] > 0} {
    set_input_delay {*}$options -max [expr {$launch_offset + $in_max_share * $period}] $inputs
    set_input_delay {*}$options -min $hold_budget $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay {*}$options -max [expr {$out_max_share * $period}] $outputs
    set_output_delay {*}$options -min [expr {-$hold_budget}] $outputs
  }
}

# ============================================================================
# Port domains
# ============================================================================
# Ports of a two-clock unit that the core clock launches or captures. The
# static configuration comes from register-file flops on the core clock. Every
# other data port belongs to the shift clock.
set core_ports [dict create \
  slice   {} \
  stream  {i_core_rst_n i_s_axis_* o_s_axis_tready o_m_axis_* i_m_axis_tready
           i_part_en* i_chan_mode* i_warmup* i_chain_len* i_session_open i_abort
           i_egress_clear o_proto_* o_end_of_set o_egress_idle o_ingress_idle
           o_ingress_dropped* o_egress_discarded* o_stray i_compare} \
  seq     {i_core_rst_n i_run o_run_done i_clear o_clear_ack o_capture_miss
           o_pattern_index_core* o_capture_stats* i_mode* i_part_en* i_chain_len*
           i_warmup* i_settle_fall* i_settle_rise* i_window_min* i_pattern_count*
           i_reload_interval* i_snapshot_interval* i_mask_table* i_restart
           i_restart_pattern* i_restart_seed_ptr* i_restart_reload_left*
           i_restart_mask_ptr* i_compare} \
  clk     {i_core_rst_n i_tester_sel o_core_rst_n i_shift_div* i_part_en*
           i_clk_take o_clk_taken i_abort o_clk_released o_func_reset
           o_func_reset_domain* o_take_late o_return_late o_func_late_domains*
           o_tester_clk_lost o_capture_late i_capture_prog* o_test_mode*} \
  clkcam  {i_core_rst_n i_tester_sel o_core_rst_n i_shift_div* i_part_en*
           i_clk_take o_clk_taken i_abort o_clk_released o_func_reset
           o_func_reset_domain* o_take_late o_return_late o_func_late_domains*
           o_tester_clk_lost o_capture_late i_capture_prog* o_test_mode*} \
  regfile * \
  ctrl    * \
  sig     {i_core_rst_n i_part_en* i_chain_len* i_snap_select* i_checkpoint*
           i_run i_restart i_clear o_restart_ready o_snap_count* i_snap_rd_en
           i_snap_rd_addr* o_snap_rd_data* o_snap_status* o_snap_overflow} \
  collect {i_core_rst_n i_mode* i_part_en* i_chain_len* i_pattern_count*
           o_golden_pass* o_golden_fail* o_settled i_clear o_clear_ack
           o_rec_valid i_rec_ready o_rec_data* i_compare o_cmp_status* o_cmp_fail*} \
  log     * \
  tap     {i_core_rst_n o_tap_reset o_tap_req o_tap_write o_tap_addr* o_tap_wdata*
           i_tap_ack i_tap_rdata* i_tap_err i_busy} \
  sigwalk {} \
  sigwrite {} \
  sigread * \
  sigram  {i_rd_en i_rd_addr* o_rd_data*} \
  pin     {}]

set core_patterns [dict get $core_ports $unit]
set core_inputs  [delete_from_list \
                   [get_ports -quiet -filter "direction == input" $core_patterns] \
                   [get_ports -quiet $clock_ports]]
set core_outputs [get_ports -quiet -filter "direction == output" $core_patterns]

# Clock outputs of the clock controller carry no data delay, and each
# functional reset belongs to its own domain
set other_ports {}
if {$unit in {clk clkcam}} {
  set other_ports [get_ports -quiet {o_clk_shift o_part_clk* i_func_rst_n*}]
  for {set d 0} {$d < $num_domains} {incr d} {
    port_delays func_clk$d $func_period [get_ports "i_func_rst_n\[$d\]"] {}
  }
}

# TAP pins move on TCK, and the tester pins on the tester clock
if {$unit eq "tap"} {
  set other_ports [get_ports {i_trst_n i_tms i_tdi o_tdo o_tdo_en}]
  port_delays tck $tck_period [get_ports {i_trst_n i_tms i_tdi}] [get_ports {o_tdo o_tdo_en}]
}
if {$unit eq "pin"} {
  set other_ports [get_ports {i_tester_si* o_tester_so*}]
  port_delays tester_clk $tester_period [get_ports i_tester_si*] [get_ports o_tester_so*]
}

# The pin router has no core clock. Its configuration inputs come from
# core-clock flops, at the latest from the core edge halfway through the
# shift period.
if {$unit eq "pin"} {
  set other_ports [concat $other_ports [get_ports {i_mode* i_part_en* i_chan_mode* i_pin_base* i_deskew*}]]
  port_delays clk_shift $core_period [get_ports {i_mode* i_part_en* i_chan_mode* i_pin_base* i_deskew*}] {} \
    $core_period
}

# The start status of the TAP comes from shift-clock flops, whose edges fall
# on core edges
if {$unit eq "tap"} {
  set other_ports [concat $other_ports [get_ports {i_start_ready i_started}]]
  port_delays core_clk $shift_period [get_ports {i_start_ready i_started}] {}
}

if {$core_clock_port ne {}} {
  port_delays core_clk $core_period $core_inputs $core_outputs
}
if {$shift_clock_port ne {} || $unit in {clk clkcam}} {
  set shift_inputs  [delete_from_list $data_inputs [concat $core_inputs $other_ports]]
  set shift_outputs [delete_from_list [all_outputs] [concat $core_outputs $other_ports]]
  port_delays clk_shift $shift_period $shift_inputs $shift_outputs
}

# Shift ports of the camera variant also move on the tester clock. It
# reaches its detector flop ahead of the mux too, so these delays are taken
# from a register behind the mux.
if {$unit eq "clkcam"} {
  port_delays tester_clk $tester_period $shift_inputs $shift_outputs 0 \
    -add_delay -reference_pin [reference_pin clk_shift]
}

# ============================================================================
# constraint.sdc : Timing constraints of wjr_lbist_cc
# ============================================================================

# Units are picoseconds and femtofarads (ASAP7 libraries)

# ============================================================================
# Clocks
# ============================================================================
set core_period    2083
set shift_divide   2
set func_period    2083
set num_domains    4

create_clock -name core_clk -period $core_period [get_ports i_core_clk]

# The divider register is the shift clock. Ratio 2 is the fastest setting and
# the one timed, the slower ratios only add cycles.
set shift_div_pin [get_pins -of_objects [get_cells {u_core.u_clk_ctrl.u_shift_div.o_clk$_DFF*}] \
                     -filter "direction == output"]
create_generated_clock -name clk_shift -source [get_ports i_core_clk] \
  -divide_by $shift_divide $shift_div_pin

for {set d 0} {$d < $num_domains} {incr d} {
  create_clock -name func_clk$d -period $func_period [get_ports "i_func_clk\[$d\]"]
}

# Functional clocks have their own sources and are asynchronous to the core
# clock and to one another. Their crossings pass synchronizers or carry
# configuration that is locked while a session runs.
set_clock_groups -asynchronous \
  -group {core_clk clk_shift} \
  -group func_clk0 \
  -group func_clk1 \
  -group func_clk2 \
  -group func_clk3

# Take code skew. The two bits of each OCC take code must reach the OCC
# synchronizer within one 480 MHz period (2083 ps) of each other, because a
# core reset from code 11 changes both bits and the OCC filters a mixed value
# for one sample only. OpenSTA has no set_max_skew and cuts these paths with
# the clock groups above, so the rule is not checked by this flow.

# ============================================================================
# Port environment
# ============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs] [get_ports {i_core_clk i_func_clk*}]]
set_load 2.0 [all_outputs]

# Input and output delays as a fraction of the period of the port's clock.
# The minimum output delay is the negative of the receiver's hold time.
set in_max_share   0.20
set in_min_share   0.05
set out_max_share  0.20
set out_min_share  -0.05

proc port_delays {clock period inputs outputs} {
  global in_max_share in_min_share out_max_share out_min_share
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr {$in_max_share * $period}] $inputs
    set_input_delay -clock $clock -min [expr {$in_min_share * $period}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr {$out_max_share * $period}] $outputs
    set_output_delay -clock $clock -min [expr {$out_min_share * $period}] $outputs
  }
}

# Core domain, reset pin included although it enters a synchronizer
port_delays core_clk $core_period \
  [get_ports {i_core_rst_n i_apb_* i_sm_gnt i_s_axis_* i_m_axis_tready}] \
  [get_ports {o_apb_* o_sm_* o_irq o_s_axis_tready o_m_axis_* o_test_mode*}]

# Functional-domain resets, each entering its own domain's synchronizer
for {set d 0} {$d < $num_domains} {incr d} {
  port_delays func_clk$d $func_period [get_ports "i_func_rst_n\[$d\]"] {}
}

# Scan ports move on the partition clocks, which are clk_shift gated
port_delays clk_shift [expr {$shift_divide * $core_period}] \
  [get_ports {i_scan_out*}] \
  [get_ports {o_scan_in* o_scan_en*}]

# o_part_clk carries the gated partition clocks, which the partitions take
# as their clocks, so it has no data delay

# ============================================================================
# Resets
# ============================================================================
# Every reset is timed as data, before placement as well. The mapper has
# already put buffer trees on the reset synchronizer outputs, so no reset
# path is left out.

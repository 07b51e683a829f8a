# M17: the capture-chain loop of wjr_clk_ctrl runs one slot past the end.
# The submodules are black boxes, so only the logic of wjr_clk_ctrl itself
# is compared, with the outputs of every submodule shared by both designs.

[gold]
read_slang \
  {gold}/rtl/pkg/wjr_lbist_pkg.sv \
  {gold}/rtl/common/wjr_sync_bit.sv \
  {gold}/rtl/common/wjr_sync_toggle.sv \
  {gold}/rtl/common/wjr_sync_pulse.sv \
  {gold}/rtl/common/wjr_rst_sync.sv \
  {gold}/rtl/common/wjr_clk_gate.sv \
  {gold}/rtl/common/wjr_clk_mux2.sv \
  {gold}/rtl/common/wjr_ram_1r1w.sv \
  {gold}/rtl/common/wjr_fifo_dc.sv \
  {gold}/rtl/clk/wjr_reset_ctrl.sv \
  {gold}/rtl/clk/wjr_shift_div.sv \
  {gold}/rtl/clk/wjr_pulse_gen.sv \
  {gold}/rtl/clk/wjr_occ.sv \
  {gold}/rtl/clk/wjr_clk_handover.sv \
  {gold}/rtl/clk/wjr_clk_tester.sv \
  {gold}/rtl/clk/wjr_clk_part_out.sv \
  {gold}/rtl/clk/wjr_capture_limit.sv \
  {gold}/rtl/clk/wjr_clk_ctrl.sv \
  --top wjr_clk_ctrl --keep-hierarchy
prep -top wjr_clk_ctrl
blackbox * wjr_clk_ctrl %d

[gate]
read_slang \
  {gate}/rtl/pkg/wjr_lbist_pkg.sv \
  {gate}/rtl/common/wjr_sync_bit.sv \
  {gate}/rtl/common/wjr_sync_toggle.sv \
  {gate}/rtl/common/wjr_sync_pulse.sv \
  {gate}/rtl/common/wjr_rst_sync.sv \
  {gate}/rtl/common/wjr_clk_gate.sv \
  {gate}/rtl/common/wjr_clk_mux2.sv \
  {gate}/rtl/common/wjr_ram_1r1w.sv \
  {gate}/rtl/common/wjr_fifo_dc.sv \
  {gate}/rtl/clk/wjr_reset_ctrl.sv \
  {gate}/rtl/clk/wjr_shift_div.sv \
  {gate}/rtl/clk/wjr_pulse_gen.sv \
  {gate}/rtl/clk/wjr_occ.sv \
  {gate}/rtl/clk/wjr_clk_handover.sv \
  {gate}/rtl/clk/wjr_clk_tester.sv \
  {gate}/rtl/clk/wjr_clk_part_out.sv \
  {gate}/rtl/clk/wjr_capture_limit.sv \
  {gate}/rtl/clk/wjr_clk_ctrl.sv \
  --top wjr_clk_ctrl --keep-hierarchy
prep -top wjr_clk_ctrl
blackbox * wjr_clk_ctrl %d

# One partition for the whole design, so that a single proof covers it
[collect *]
group *

[strategy pdr]
use sby
engine abc pdr

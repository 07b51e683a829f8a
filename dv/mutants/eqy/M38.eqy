# M38: the reset value of overrun_r in wjr_tap_network is inverted. The
# network is compared under the TAP's own reset synchronizer and controller,
# with every other input free. No internal net is matched, so the reset
# value can show only through an output of the network.

[gold]
read_slang \
  {gold}/rtl/tap/wjr_tap_pkg.sv \
  {gold}/rtl/tap/wjr_tap_rst_sync.sv \
  {gold}/rtl/tap/wjr_tap_fsm.sv \
  {gold}/rtl/tap/wjr_tap_network.sv \
  {gold}/dv/mutants/eqy/wjr_tap_network_eqy.sv \
  --top wjr_tap_network_eqy
prep -top wjr_tap_network_eqy

[gate]
read_slang \
  {gate}/rtl/tap/wjr_tap_pkg.sv \
  {gate}/rtl/tap/wjr_tap_rst_sync.sv \
  {gate}/rtl/tap/wjr_tap_fsm.sv \
  {gate}/rtl/tap/wjr_tap_network.sv \
  {gate}/dv/mutants/eqy/wjr_tap_network_eqy.sv \
  --top wjr_tap_network_eqy
prep -top wjr_tap_network_eqy

[match *]
gold-nomatch u_*
gold-nomatch state
gold-nomatch in_reset
gold-nomatch tap_rst_n

# One partition for the whole design, so that a single proof covers it
[collect *]
group *

[strategy pdr]
use sby
engine abc pdr

rtl/tap/wjr_tap_pkg.sv
rtl/tap/wjr_tap_rst_sync.sv
rtl/tap/wjr_tap_fsm.sv
rtl/tap/wjr_tap_access.sv
rtl/tap/wjr_tap_network.sv
rtl/tap/wjr_tap.sv

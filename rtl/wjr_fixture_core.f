// top: wjr_fixture_core
rtl/pkg/wjr_lbist_pkg.sv
rtl/fixture/wjr_fixture_pkg.sv
rtl/fixture/wjr_fixture_scan_bank.sv
rtl/fixture/wjr_fixture_requests.sv
rtl/fixture/wjr_fixture_arbiter.sv
rtl/fixture/wjr_fixture_multiplier.sv
rtl/fixture/wjr_fixture_accumulate.sv
rtl/fixture/wjr_fixture_core.sv

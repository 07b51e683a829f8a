[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 60
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_verilog -formal -sv wjr_retake_check.sv
read_slang -D FORMAL -D SYNTHESIS -D WJR_NUM_PARTITIONS=2 --top wjr_retake_formal wjr_lbist_pkg.sv wjr_sync_bit.sv wjr_clk_gate.sv wjr_shift_div.sv wjr_pulse_gen.sv wjr_occ.sv wjr_clk_handover.sv wjr_clk_part_out.sv wjr_retake_formal.sv
prep -flatten -top wjr_retake_formal

[files]
../../rtl/pkg/wjr_lbist_pkg.sv
../../rtl/common/wjr_sync_bit.sv
../../rtl/common/wjr_clk_gate.sv
../../rtl/clk/wjr_shift_div.sv
../../rtl/clk/wjr_pulse_gen.sv
../../rtl/clk/wjr_occ.sv
../../rtl/clk/wjr_clk_handover.sv
../../rtl/clk/wjr_clk_part_out.sv
wjr_retake_check.sv
wjr_retake_formal.sv

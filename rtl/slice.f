rtl/pkg/wjr_lbist_pkg.sv
rtl/pkg/wjr_lbist_tables_pkg.sv
rtl/slice/wjr_ring_gen.sv
rtl/slice/wjr_toggle_ctl.sv
rtl/slice/wjr_phase_shifter.sv
rtl/slice/wjr_weight_fill.sv
rtl/slice/wjr_decompressor.sv
rtl/slice/wjr_compactor.sv
rtl/slice/wjr_misr.sv
rtl/slice/wjr_sig_compare.sv
rtl/slice/wjr_partition_slice.sv

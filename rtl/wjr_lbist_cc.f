// top: wjr_lbist_cc
rtl/pkg/wjr_lbist_pkg.sv
rtl/pkg/wjr_lbist_tables_pkg.sv
rtl/pkg/wjr_lbist_regs_pkg.sv
rtl/sig/wjr_sig_pkg.sv
rtl/seq/wjr_seq_pkg.sv
rtl/stream/wjr_stream_pkg.sv
rtl/common/wjr_assert_off.sv
rtl/common/wjr_sync_bit.sv
rtl/common/wjr_sync_toggle.sv
rtl/common/wjr_sync_pulse.sv
rtl/common/wjr_rst_sync.sv
rtl/common/wjr_clk_gate.sv
rtl/common/wjr_clk_mux2.sv
rtl/common/wjr_ram_1r1w.sv
rtl/common/wjr_fifo_dc.sv
rtl/slice/wjr_ring_gen.sv
rtl/slice/wjr_toggle_ctl.sv
rtl/slice/wjr_phase_shifter.sv
rtl/slice/wjr_weight_fill.sv
rtl/slice/wjr_decompressor.sv
rtl/slice/wjr_compactor.sv
rtl/slice/wjr_misr.sv
rtl/slice/wjr_sig_compare.sv
rtl/slice/wjr_partition_slice.sv
rtl/sig/wjr_ckpt_walk.sv
rtl/sig/wjr_snap_write.sv
rtl/sig/wjr_snap_read.sv
rtl/sig/wjr_sig.sv
rtl/clk/wjr_reset_ctrl.sv
rtl/clk/wjr_shift_div.sv
rtl/clk/wjr_pulse_gen.sv
rtl/clk/wjr_occ.sv
rtl/clk/wjr_clk_handover.sv
rtl/clk/wjr_clk_tester.sv
rtl/clk/wjr_clk_part_out.sv
rtl/clk/wjr_capture_limit.sv
rtl/clk/wjr_clk_ctrl.sv
rtl/seq/wjr_seq_part.sv
rtl/seq/wjr_seq_masks.sv
rtl/seq/wjr_seq_cfg.sv
rtl/seq/wjr_seq_count.sv
rtl/seq/wjr_seq_stats.sv
rtl/seq/wjr_seq_window.sv
rtl/seq/wjr_seq_ctrl.sv
rtl/seq/wjr_seq_sync.sv
rtl/seq/wjr_seq.sv
rtl/stream/wjr_stream_ingress.sv
rtl/stream/wjr_stream_unpack.sv
rtl/stream/wjr_stream_maskq.sv
rtl/stream/wjr_stream_pack.sv
rtl/stream/wjr_stream_egress.sv
rtl/stream/wjr_stream_port.sv
rtl/ctrl/wjr_reg_access.sv
rtl/ctrl/wjr_regfile.sv
rtl/ctrl/wjr_pin_check.sv
rtl/ctrl/wjr_start_check.sv
rtl/ctrl/wjr_session_timers.sv
rtl/ctrl/wjr_abort_cause.sv
rtl/ctrl/wjr_lbist_ctrl.sv
rtl/ctrl/wjr_fail_group_queue.sv
rtl/ctrl/wjr_fail_collect.sv
rtl/ctrl/wjr_fail_log.sv
rtl/top/wjr_lbist_core.sv
rtl/top/wjr_lbist_cc.sv

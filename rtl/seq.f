rtl/seq/wjr_seq_pkg.sv
rtl/seq/wjr_seq_part.sv
rtl/seq/wjr_seq_masks.sv
rtl/seq/wjr_seq_cfg.sv
rtl/seq/wjr_seq_count.sv
rtl/seq/wjr_seq_stats.sv
rtl/seq/wjr_seq_window.sv
rtl/seq/wjr_seq_ctrl.sv
rtl/seq/wjr_seq_sync.sv
rtl/seq/wjr_seq.sv

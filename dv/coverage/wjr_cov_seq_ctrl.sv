// ============================================================================
// wjr_cov_seq_ctrl.sv : Sequencer cover points
// ============================================================================

module wjr_cov_seq_ctrl (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_last_shift_stall,
  input logic i_reload_with_snapshot
);

  c_last_shift_stall :
  cover property (@(posedge i_clk) i_rst_n && i_last_shift_stall);

  c_reload_with_snapshot :
  cover property (@(posedge i_clk) i_rst_n && i_reload_with_snapshot);

endmodule

// The conditions are evaluated in the scope of the sequencer
bind wjr_seq_ctrl wjr_cov_seq_ctrl u_cov (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_last_shift_stall    ((state_r == SEQ_LOAD) && stream_r && !final_r && (cnt_r != len_r)
                          && is_last_adv && !issue),
  .i_reload_with_snapshot(seed_load_r && snap_due_r)
);

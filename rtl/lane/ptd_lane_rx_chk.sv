module ptd_lane_rx_chk
  import ptd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input lane_rx_mode_e                   fsm_lr_mode,
    input logic          [  PHY_LANES-1:0] fsm_lr_lane_mask,
    input logic                            lr_fsm_test_done,
    input logic          [  PHY_LANES-1:0] lr_fsm_good_mask,
    input logic                            lr_fsm_deskew_done,
    input logic          [     BEAT_W-1:0] lr_rr_beat,
    input logic                            lr_rr_valid,
    input logic          [FLIT_BEAT_W-1:0] lr_rr_beat_idx,
    input logic                            pop,
    input logic          [ DATA_LANES-1:0] head_valid,
    input logic                            started_q,
    input logic                            valid_s3_q
);

  logic [FLIT_BEAT_W-1:0] idx_expect_q;

  // own beat count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idx_expect_q <= '0;
    else if (!lr_fsm_deskew_done) idx_expect_q <= '0;
    else if (lr_rr_valid) idx_expect_q <= lr_rr_beat_idx + 1'b1;
  end

  a_beat_after_deskew :
  assert property (@(posedge clk) disable iff (!rst_n) lr_rr_valid |-> lr_fsm_deskew_done)
  else $error("lane_rx: beat before deskew");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) lr_rr_valid |-> !$isunknown(lr_rr_beat))
  else $error("lane_rx: unknown beat");

  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n) lr_rr_valid |-> lr_rr_beat_idx == idx_expect_q)
  else $error("lane_rx: beat index out of step");

  a_deskew_in_link :
  assert property (@(posedge clk) disable iff (!rst_n) lr_fsm_deskew_done |-> $past(
      fsm_lr_mode
  ) == LANE_RX_LINK)
  else $error("lane_rx: deskew done outside link mode");

  a_test_in_test :
  assert property (@(posedge clk) disable iff (!rst_n) lr_fsm_test_done |-> $past(
      fsm_lr_mode
  ) == LANE_RX_TEST)
  else $error("lane_rx: test done outside test mode");

  a_good_mask_held :
  assert property (@(posedge clk) disable iff (!rst_n) lr_fsm_test_done && $past(
      lr_fsm_test_done
  ) |-> $stable(
      lr_fsm_good_mask
  ))
  else $error("lane_rx: good mask changed while test done");

  a_mask_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_lr_mode == LANE_RX_LINK && $past(
      fsm_lr_mode
  ) == LANE_RX_LINK |-> $stable(
      fsm_lr_lane_mask
  ))
  else $error("lane_rx: lane mask changed in link mode");

  a_read_together :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> &head_valid)
  else $error("lane_rx: deskew read with an empty lane");

  a_read_keeps_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q && valid_s3_q && fsm_lr_mode == LANE_RX_LINK
    |=> pop || fsm_lr_mode != LANE_RX_LINK)
  else $error("lane_rx: deskew fifo ran dry after start");

endmodule

bind ptd_lane_rx ptd_lane_rx_chk u_lane_rx_chk (
    .clk               (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n             (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .fsm_lr_mode       (fsm_lr_mode),
    .fsm_lr_lane_mask  (fsm_lr_lane_mask),
    .lr_fsm_test_done  (lr_fsm_test_done),
    .lr_fsm_good_mask  (lr_fsm_good_mask),
    .lr_fsm_deskew_done(lr_fsm_deskew_done),
    .lr_rr_beat        (lr_rr_beat),
    .lr_rr_valid       (lr_rr_valid),
    .lr_rr_beat_idx    (lr_rr_beat_idx),
    .pop               (pop),
    .head_valid        (head_valid),
    .started_q         (st_q.started),
    .valid_s3_q        (st_q.valid_s3)
);

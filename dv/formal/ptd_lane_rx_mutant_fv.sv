module ptd_lane_rx_mutant_fv
  import ptd_pkg::*;
  import ptd_formal_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic          [PHY_LANES-1:0][LANE_W-1:0] phy_rx_data,
    input logic                                      phy_rx_valid,
    input lane_rx_mode_e                             fsm_lr_mode,
    input logic          [PHY_LANES-1:0]             fsm_lr_lane_mask
);

  reset_t                   dut_rst_n;
  logic                     started_q = 1'b0;
  logic                     design_lr_fsm_test_done;
  logic   [  PHY_LANES-1:0] design_lr_fsm_good_mask;
  logic                     design_lr_fsm_deskew_done;
  logic   [     BEAT_W-1:0] design_lr_rr_beat;
  logic                     design_lr_rr_valid;
  logic   [FLIT_BEAT_W-1:0] design_lr_rr_beat_idx;
  logic                     design_lr_reg_mismatch;
  logic                     mutant_lr_fsm_test_done;
  logic   [  PHY_LANES-1:0] mutant_lr_fsm_good_mask;
  logic                     mutant_lr_fsm_deskew_done;
  logic   [     BEAT_W-1:0] mutant_lr_rr_beat;
  logic                     mutant_lr_rr_valid;
  logic   [FLIT_BEAT_W-1:0] mutant_lr_rr_beat_idx;
  logic                     mutant_lr_reg_mismatch;

  assign dut_rst_n = reset_of(rst_n);

  // power-up with the reset asserted
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  ptd_reset_window #(
      .ASSUME(1'b1)
  ) u_window (
      .clk  (clk),
      .rst_n(dut_rst_n),
      .quiet(fsm_lr_mode == LANE_RX_OFF)
  );

  ptd_lane_rx u_design (
      .clk               (clk),
      .rst_n             (dut_rst_n),
      .phy_rx_data       (phy_rx_data),
      .phy_rx_valid      (phy_rx_valid),
      .fsm_lr_mode       (fsm_lr_mode),
      .fsm_lr_lane_mask  (fsm_lr_lane_mask),
      .lr_fsm_test_done  (design_lr_fsm_test_done),
      .lr_fsm_good_mask  (design_lr_fsm_good_mask),
      .lr_fsm_deskew_done(design_lr_fsm_deskew_done),
      .lr_rr_beat        (design_lr_rr_beat),
      .lr_rr_valid       (design_lr_rr_valid),
      .lr_rr_beat_idx    (design_lr_rr_beat_idx),
      .lr_reg_mismatch   (design_lr_reg_mismatch)
  );

  // the proof script renames the mutated copy of the unit
  ptd_lane_rx_mutant u_mutant (
      .clk               (clk),
      .rst_n             (dut_rst_n),
      .phy_rx_data       (phy_rx_data),
      .phy_rx_valid      (phy_rx_valid),
      .fsm_lr_mode       (fsm_lr_mode),
      .fsm_lr_lane_mask  (fsm_lr_lane_mask),
      .lr_fsm_test_done  (mutant_lr_fsm_test_done),
      .lr_fsm_good_mask  (mutant_lr_fsm_good_mask),
      .lr_fsm_deskew_done(mutant_lr_fsm_deskew_done),
      .lr_rr_beat        (mutant_lr_rr_beat),
      .lr_rr_valid       (mutant_lr_rr_valid),
      .lr_rr_beat_idx    (mutant_lr_rr_beat_idx),
      .lr_reg_mismatch   (mutant_lr_reg_mismatch)
  );

  // ports
  always_comb begin
    a_lr_fsm_test_done : assert (mutant_lr_fsm_test_done == design_lr_fsm_test_done);
    a_lr_fsm_good_mask : assert (mutant_lr_fsm_good_mask == design_lr_fsm_good_mask);
    a_lr_fsm_deskew_done : assert (mutant_lr_fsm_deskew_done == design_lr_fsm_deskew_done);
    a_lr_rr_beat : assert (mutant_lr_rr_beat == design_lr_rr_beat);
    a_lr_rr_valid : assert (mutant_lr_rr_valid == design_lr_rr_valid);
    a_lr_rr_beat_idx : assert (mutant_lr_rr_beat_idx == design_lr_rr_beat_idx);
    a_lr_reg_mismatch : assert (mutant_lr_reg_mismatch == design_lr_reg_mismatch);
  end

  // words without a reset power up alike in both copies
  for (genvar p = 0; p < PHY_LANES; p++) begin : g_align_pair
    always_comb begin
      if (!started_q) begin
        assume (u_mutant.g_align[p].u_align.word_s1_q == u_design.g_align[p].u_align.word_s1_q);
        assume (u_mutant.g_align[p].u_align.word_prev_q == u_design.g_align[p].u_align.word_prev_q);
        assume (u_mutant.g_align[p].u_align.al_word_q == u_design.g_align[p].u_align.al_word_q);
      end
    end
  end

  for (genvar i = 0; i < DATA_LANES; i++) begin : g_deskew_pair
    always_comb begin
      if (!started_q) begin
        assume (u_mutant.g_deskew[i].u_deskew.mem_q == u_design.g_deskew[i].u_deskew.mem_q);
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (u_mutant.lg_word_s3_q == u_design.lg_word_s3_q);
      assume (u_mutant.beat_q == u_design.beat_q);
    end
  end

  // state, which makes the port compare inductive
  // the flag differs only in the window, and the word it loads only while no valid flag marks it
  always_comb begin
    a_mode_prev : assert (u_mutant.st_q.mode_prev == u_design.st_q.mode_prev);
    a_valid_s1 : assert (u_mutant.st_q.valid_s1 == u_design.st_q.valid_s1);
    a_valid_s2 : assert (u_window.window || u_mutant.st_q.valid_s2 == u_design.st_q.valid_s2);
    a_valid_s3 : assert (u_mutant.st_q.valid_s3 == u_design.st_q.valid_s3);
    a_started : assert (u_mutant.st_q.started == u_design.st_q.started);
    a_deskew_done : assert (u_mutant.st_q.deskew_done == u_design.st_q.deskew_done);
    a_beat_valid : assert (u_mutant.st_q.beat_valid == u_design.st_q.beat_valid);
    a_beat_idx : assert (u_mutant.st_q.beat_idx == u_design.st_q.beat_idx);
    a_next_idx : assert (u_mutant.st_q.next_idx == u_design.st_q.next_idx);
    a_test : assert (u_mutant.test_q == u_design.test_q);
    a_map : assert (u_mutant.map_sel_q == u_design.map_sel_q);
    a_lg_word : assert (!u_design.st_q.valid_s3 || u_mutant.lg_word_s3_q == u_design.lg_word_s3_q);
    a_beat : assert (u_mutant.beat_q == u_design.beat_q);
  end

  for (genvar p = 0; p < PHY_LANES; p++) begin : g_lane_state
    always_comb begin
      a_word_s1 :
      assert (u_mutant.g_align[p].u_align.word_s1_q == u_design.g_align[p].u_align.word_s1_q);
      a_word_prev :
      assert (u_mutant.g_align[p].u_align.word_prev_q == u_design.g_align[p].u_align.word_prev_q);
      a_al_word :
      assert (u_mutant.g_align[p].u_align.al_word_q == u_design.g_align[p].u_align.al_word_q);
      a_align : assert (u_mutant.g_align[p].u_align.st_q == u_design.g_align[p].u_align.st_q);
      a_test_state : assert (u_mutant.g_test[p].u_test.st_q == u_design.g_test[p].u_test.st_q);
      a_history :
      assert (u_mutant.g_test[p].u_test.u_check.history_q ==
              u_design.g_test[p].u_test.u_check.history_q);
      a_count :
      assert (u_mutant.g_test[p].u_test.u_check.count_q ==
              u_design.g_test[p].u_test.u_check.count_q);
    end
  end

  for (genvar i = 0; i < DATA_LANES; i++) begin : g_data_state
    always_comb begin
      a_deskew : assert (u_mutant.g_deskew[i].u_deskew.st_q == u_design.g_deskew[i].u_deskew.st_q);
      a_mem : assert (u_mutant.g_deskew[i].u_deskew.mem_q == u_design.g_deskew[i].u_deskew.mem_q);
      a_scrambler :
      assert (u_mutant.g_descramble[i].u_scrambler.state_q ==
              u_design.g_descramble[i].u_scrambler.state_q);
    end
  end

endmodule

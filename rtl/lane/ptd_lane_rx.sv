module ptd_lane_rx
  import ptd_pkg::*;
#(
    parameter int unsigned TEST_LIMIT_WORDS = 2 * PRBS_WINDOW_WORDS
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic          [  PHY_LANES-1:0][LANE_W-1:0] phy_rx_data,
    input  logic                                        phy_rx_valid,
    input  lane_rx_mode_e                               fsm_lr_mode,
    input  logic          [  PHY_LANES-1:0]             fsm_lr_lane_mask,
    output logic                                        lr_fsm_test_done,
    output logic          [  PHY_LANES-1:0]             lr_fsm_good_mask,
    output logic                                        lr_fsm_deskew_done,
    output logic          [     BEAT_W-1:0]             lr_rr_beat,
    output logic                                        lr_rr_valid,
    output logic          [FLIT_BEAT_W-1:0]             lr_rr_beat_idx,
    output logic                                        lr_reg_mismatch
);

  localparam int unsigned TEST_W = $clog2(TEST_LIMIT_WORDS + 1);
  localparam int unsigned START_LIMIT = TEST_LIMIT_WORDS - PRBS_WINDOW_WORDS;
  localparam int unsigned RANK_W = $clog2(PHY_LANES + 1);

  // one-hot source of a logical lane: physical i, i+1 or i+2
  typedef logic [SPARE_LANES:0] lane_sel_t;

  lane_rx_mode_e mode_prev_q;
  logic align_restart;
  logic align_clear;
  logic align_search;
  logic in_test;
  logic in_link;

  logic valid_s1_q;
  logic valid_s2_q;
  logic valid_s3_q;
  logic [PHY_LANES-1:0][LANE_W-1:0] al_word_s2;
  logic [PHY_LANES-1:0] al_locked;

  logic [TEST_W-1:0] test_words_q;
  logic start_open;
  logic [PHY_LANES-1:0] lane_done;
  logic [PHY_LANES-1:0] lane_pass;
  logic test_done_q;
  logic [PHY_LANES-1:0] good_mask_q;

  lane_sel_t [DATA_LANES-1:0] map_sel_next;
  lane_sel_t [DATA_LANES-1:0] map_sel_q;
  logic [DATA_LANES-1:0][LANE_W-1:0] lg_word_s3_q;

  logic [DATA_LANES-1:0][LANE_W-1:0] head_word;
  logic [DATA_LANES-1:0] head_valid;
  logic [DATA_LANES-1:0] marker_seen;
  logic [DATA_LANES-1:0][LANE_W-1:0] scramble_key;
  logic pop;
  logic started_q;
  logic deskew_done_q;

  logic [BEAT_W-1:0] beat_q;
  logic beat_valid_q;
  logic [FLIT_BEAT_W-1:0] beat_idx_q;
  logic [FLIT_BEAT_W-1:0] next_idx_q;

  // mode decode
  assign in_test = fsm_lr_mode == LANE_RX_TEST;
  assign in_link = fsm_lr_mode == LANE_RX_LINK;
  assign align_restart = fsm_lr_mode == LANE_RX_ALIGN && mode_prev_q != LANE_RX_ALIGN;
  assign align_clear = fsm_lr_mode == LANE_RX_OFF || align_restart;
  assign align_search = fsm_lr_mode == LANE_RX_ALIGN || in_test;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mode_prev_q <= LANE_RX_OFF;
    else mode_prev_q <= fsm_lr_mode;
  end

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s1_q <= phy_rx_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q && in_link;
    end
  end

  // word alignment
  for (genvar p = 0; p < PHY_LANES; p++) begin : g_align
    ptd_lane_align u_align (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (align_clear),
        .search      (align_search),
        .phy_word    (phy_rx_data[p]),
        .phy_valid   (phy_rx_valid),
        .window_valid(valid_s1_q),
        .al_word     (al_word_s2[p]),
        .al_locked   (al_locked[p])
    );
  end

  // lane test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_words_q <= '0;
    end else if (!in_test) begin
      test_words_q <= '0;
    end else if (valid_s2_q && test_words_q != TEST_W'(TEST_LIMIT_WORDS)) begin
      test_words_q <= test_words_q + 1'b1;
    end
  end

  assign start_open = test_words_q < TEST_W'(START_LIMIT);

  for (genvar p = 0; p < PHY_LANES; p++) begin : g_test
    ptd_lane_test u_test (
        .clk       (clk),
        .rst_n     (rst_n),
        .test_en   (in_test),
        .start_open(start_open),
        .al_locked (al_locked[p]),
        .al_word   (al_word_s2[p]),
        .al_valid  (valid_s2_q),
        .test_done (lane_done[p]),
        .test_pass (lane_pass[p])
    );
  end

  // the mask is kept after the test so that it can be read while the link trains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_done_q <= 1'b0;
      good_mask_q <= '0;
    end else if (!in_test) begin
      test_done_q <= 1'b0;
    end else if (!test_done_q) begin
      good_mask_q <= '0;
      if (&lane_done) begin
        test_done_q <= 1'b1;
        good_mask_q <= lane_pass;
      end
    end
  end

  assign lr_fsm_test_done = test_done_q;
  assign lr_fsm_good_mask = good_mask_q;

  // receive remap
  always_comb begin
    logic [RANK_W-1:0] rank;
    rank = '0;
    map_sel_next = '0;
    for (int p = 0; p < PHY_LANES; p++) begin
      for (int k = 0; k <= SPARE_LANES; k++) begin
        if (fsm_lr_lane_mask[p] && p >= k && p - k < DATA_LANES && rank == RANK_W'(p - k)) begin
          map_sel_next[p-k][k] = 1'b1;
        end
      end
      rank = rank + RANK_W'(fsm_lr_lane_mask[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) map_sel_q <= '0;
    else map_sel_q <= map_sel_next;
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      for (int i = 0; i < DATA_LANES; i++) begin
        lg_word_s3_q[i] <= '0;
        for (int k = 0; k <= SPARE_LANES; k++) begin
          if (map_sel_q[i][k]) lg_word_s3_q[i] <= al_word_s2[i+k];
        end
      end
    end
  end

  // deskew, read once every lane holds a word
  for (genvar i = 0; i < DATA_LANES; i++) begin : g_deskew
    ptd_lane_deskew u_deskew (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (!in_link),
        .lg_word    (lg_word_s3_q[i]),
        .lg_valid   (valid_s3_q),
        .pop        (pop),
        .head_word  (head_word[i]),
        .head_valid (head_valid[i]),
        .marker_seen(marker_seen[i])
    );
  end

  assign pop = in_link && &head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      deskew_done_q <= 1'b0;
    end else begin
      started_q <= in_link && (started_q || pop);
      deskew_done_q <= in_link && &marker_seen;
    end
  end

  assign lr_fsm_deskew_done = deskew_done_q;

  // descramble
  for (genvar i = 0; i < DATA_LANES; i++) begin : g_descramble
    ptd_scrambler #(
        .SEED(scramble_seed(i))
    ) u_scrambler (
        .clk    (clk),
        .rst_n  (rst_n),
        .load   (!started_q && !pop),
        .advance(pop),
        .key    (scramble_key[i])
    );
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int i = 0; i < DATA_LANES; i++) begin
        beat_q[LANE_W*i+:LANE_W] <= head_word[i] ^ scramble_key[i];
      end
    end
  end

  // beat index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_idx_q   <= '0;
      next_idx_q   <= '0;
    end else begin
      beat_valid_q <= pop;
      if (!in_link) begin
        next_idx_q <= '0;
      end else if (pop) begin
        beat_idx_q <= next_idx_q;
        next_idx_q <= next_idx_q + 1'b1;
      end
    end
  end

  assign lr_rr_beat = beat_q;
  assign lr_rr_valid = beat_valid_q;
  assign lr_rr_beat_idx = beat_idx_q;

  assign lr_reg_mismatch = 1'b0;

endmodule

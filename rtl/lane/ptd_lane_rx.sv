module ptd_lane_rx
  import ptd_pkg::*;
#(
    parameter int unsigned TEST_LIMIT_WORDS = 2 * PRBS_WINDOW_WORDS
) (
    input  logic                                             clk,
    input  ptd_pkg::rst_tree_t                               rst_n,
    input  logic               [  PHY_LANES-1:0][LANE_W-1:0] phy_rx_data,
    input  logic                                             phy_rx_valid,
    input  lane_rx_mode_e                                    fsm_lr_mode,
    input  logic               [  PHY_LANES-1:0]             fsm_lr_lane_mask,
    output logic                                             lr_fsm_test_done,
    output logic               [  PHY_LANES-1:0]             lr_fsm_good_mask,
    output logic                                             lr_fsm_deskew_done,
    output logic               [     BEAT_W-1:0]             lr_rr_beat,
    output logic                                             lr_rr_valid,
    output logic               [FLIT_BEAT_W-1:0]             lr_rr_beat_idx,
    output logic                                             lr_reg_mismatch
);

  localparam int unsigned TEST_W = $clog2(TEST_LIMIT_WORDS + 1);
  localparam int unsigned START_LIMIT = TEST_LIMIT_WORDS - PRBS_WINDOW_WORDS;
  localparam int unsigned RANK_W = $clog2(PHY_LANES + 1);

  // one-hot source of a logical lane: physical i, i+1 or i+2
  typedef logic [SPARE_LANES:0] lane_sel_t;

  typedef struct packed {
    lane_rx_mode_e          mode_prev;
    logic                   valid_s1;
    logic                   valid_s2;
    logic                   valid_s3;
    logic                   started;
    logic                   deskew_done;
    logic                   beat_valid;
    logic [FLIT_BEAT_W-1:0] beat_idx;
    logic [FLIT_BEAT_W-1:0] next_idx;
  } rx_state_t;

  localparam rx_state_t RX_STATE_RESET = '{mode_prev: LANE_RX_OFF, default: '0};

  typedef struct packed {
    logic [TEST_W-1:0]    words;
    logic                 done;
    logic [PHY_LANES-1:0] good_mask;
  } rx_test_t;

  rx_state_t st_q;
  rx_state_t st_d;
  logic [2:0] st_mismatch;
  logic align_restart;
  logic align_clear;
  logic align_search;
  logic in_test;
  logic in_link;

  logic [PHY_LANES-1:0][LANE_W-1:0] al_word_s2;
  logic [PHY_LANES-1:0] al_locked;
  logic [PHY_LANES-1:0] align_mismatch;

  rx_test_t test_q;
  rx_test_t test_d;
  logic [2:0] test_mismatch;
  logic start_open;
  logic [PHY_LANES-1:0] lane_done;
  logic [PHY_LANES-1:0] lane_pass;
  logic [PHY_LANES-1:0] lane_test_mismatch;

  lane_sel_t [DATA_LANES-1:0] map_sel_next;
  lane_sel_t [DATA_LANES-1:0] map_sel_q;
  logic [2:0] map_mismatch;
  logic [DATA_LANES-1:0][LANE_W-1:0] lg_word_s3_q;

  logic [DATA_LANES-1:0][LANE_W-1:0] head_word;
  logic [DATA_LANES-1:0] head_valid;
  logic [DATA_LANES-1:0] marker_seen;
  logic [DATA_LANES-1:0] deskew_overflow;
  logic [DATA_LANES-1:0] deskew_mismatch;
  logic [DATA_LANES-1:0][LANE_W-1:0] scramble_key;
  logic [DATA_LANES-1:0] scramble_mismatch;
  logic pop;

  logic [BEAT_W-1:0] beat_q;

  // mode decode
  assign in_test = fsm_lr_mode == LANE_RX_TEST;
  assign in_link = fsm_lr_mode == LANE_RX_LINK;
  assign align_restart = fsm_lr_mode == LANE_RX_ALIGN && st_q.mode_prev != LANE_RX_ALIGN;
  assign align_clear = fsm_lr_mode == LANE_RX_OFF || align_restart;
  assign align_search = fsm_lr_mode == LANE_RX_ALIGN || in_test;

  // mode, valid pipeline, deskew and beat position
  always_comb begin
    st_d = st_q;
    st_d.mode_prev = fsm_lr_mode;
    st_d.valid_s1 = phy_rx_valid;
    st_d.valid_s2 = st_q.valid_s1;
    st_d.valid_s3 = st_q.valid_s2 && in_link;
    st_d.started = in_link && (st_q.started || pop);
    st_d.deskew_done = in_link && &marker_seen && !(|deskew_overflow);
    st_d.beat_valid = pop;
    if (!in_link) begin
      st_d.next_idx = '0;
    end else if (pop) begin
      st_d.beat_idx = st_q.next_idx;
      st_d.next_idx = st_q.next_idx + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(rx_state_t)),
      .RESET(RX_STATE_RESET)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (st_d),
      .q       (st_q),
      .mismatch(st_mismatch)
  );

  // word alignment
  for (genvar p = 0; p < PHY_LANES; p++) begin : g_align
    ptd_lane_align u_align (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (align_clear),
        .search      (align_search),
        .phy_word    (phy_rx_data[p]),
        .phy_valid   (phy_rx_valid),
        .window_valid(st_q.valid_s1),
        .al_word     (al_word_s2[p]),
        .al_locked   (al_locked[p]),
        .mismatch    (align_mismatch[p])
    );
  end

  // lane test
  assign start_open = test_q.words < TEST_W'(START_LIMIT);

  for (genvar p = 0; p < PHY_LANES; p++) begin : g_test
    ptd_lane_test u_test (
        .clk       (clk),
        .rst_n     (rst_n),
        .test_en   (in_test),
        .start_open(start_open),
        .al_locked (al_locked[p]),
        .al_word   (al_word_s2[p]),
        .al_valid  (st_q.valid_s2),
        .test_done (lane_done[p]),
        .test_pass (lane_pass[p]),
        .mismatch  (lane_test_mismatch[p])
    );
  end

  // the mask is kept after the test so that it can be read while the link trains
  always_comb begin
    test_d = test_q;
    if (!in_test) begin
      test_d.words = '0;
      test_d.done  = 1'b0;
    end else begin
      if (st_q.valid_s2 && test_q.words != TEST_W'(TEST_LIMIT_WORDS)) begin
        test_d.words = test_q.words + 1'b1;
      end
      if (!test_q.done) begin
        test_d.good_mask = '0;
        if (&lane_done) begin
          test_d.done = 1'b1;
          test_d.good_mask = lane_pass;
        end
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(rx_test_t))
  ) u_test (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (test_d),
      .q       (test_q),
      .mismatch(test_mismatch)
  );

  assign lr_fsm_test_done = test_q.done;
  assign lr_fsm_good_mask = test_q.good_mask;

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

  ptd_tmr_reg #(
      .WIDTH($bits(map_sel_q))
  ) u_map (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (map_sel_next),
      .q       (map_sel_q),
      .mismatch(map_mismatch)
  );

  always_ff @(posedge clk) begin
    if (st_q.valid_s2) begin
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
        .lg_valid   (st_q.valid_s3),
        .pop        (pop),
        .head_word  (head_word[i]),
        .head_valid (head_valid[i]),
        .marker_seen(marker_seen[i]),
        .overflow   (deskew_overflow[i]),
        .mismatch   (deskew_mismatch[i])
    );
  end

  // a lane whose fifo dropped a word keeps the deskew from completing until the step times out
  assign pop = in_link && &head_valid && !(|deskew_overflow);

  assign lr_fsm_deskew_done = st_q.deskew_done;

  // descramble
  for (genvar i = 0; i < DATA_LANES; i++) begin : g_descramble
    ptd_scrambler #(
        .SEED(scramble_seed(i))
    ) u_scrambler (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (!st_q.started && !pop),
        .advance (pop),
        .key     (scramble_key[i]),
        .mismatch(scramble_mismatch[i])
    );
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int i = 0; i < DATA_LANES; i++) begin
        beat_q[LANE_W*i+:LANE_W] <= head_word[i] ^ scramble_key[i];
      end
    end
  end

  assign lr_rr_beat = beat_q;
  assign lr_rr_valid = st_q.beat_valid;
  assign lr_rr_beat_idx = st_q.beat_idx;

  assign lr_reg_mismatch = (|st_mismatch) || (|test_mismatch) || (|map_mismatch) || (|align_mismatch)
      || (|lane_test_mismatch) || (|deskew_mismatch) || (|scramble_mismatch);

endmodule

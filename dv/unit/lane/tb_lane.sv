`include "tb_upset.svh"

module tb_lane;
  import ptd_pkg::*;

  localparam int unsigned PHY_LATENCY = 2;
  localparam int unsigned MAX_SKEW = 3;
  localparam int unsigned HISTORY = MAX_SKEW + 2;
  localparam int unsigned LEAD_DATA = DESKEW_LEAD_WORDS + 1;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  typedef logic [PHY_LANES-1:0][LANE_W-1:0] lanes_t;

  typedef struct {
    lanes_t      words;
    int unsigned stamp;
  } phy_entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [2:0] rx_copy_pulse = '0;

  lane_tx_mode_e fsm_lt_mode;
  logic [PHY_LANES-1:0] fsm_lt_lane_mask;
  lane_tx_mode_e lt_fsm_mode;
  logic [BEAT_W-1:0] rt_lt_beat;
  logic rt_lt_last;
  logic lt_rt_ready;
  lanes_t phy_tx_data;
  logic phy_tx_valid;

  lanes_t phy_rx_data;
  logic phy_rx_valid;
  lane_rx_mode_e fsm_lr_mode;
  logic [PHY_LANES-1:0] fsm_lr_lane_mask;
  logic lr_fsm_test_done;
  logic [PHY_LANES-1:0] lr_fsm_good_mask;
  logic lr_fsm_deskew_done;
  logic [BEAT_W-1:0] lr_rr_beat;
  logic lr_rr_valid;
  logic [FLIT_BEAT_W-1:0] lr_rr_beat_idx;
  logic lt_reg_mismatch;
  logic lr_reg_mismatch;

  // lockstep copies, never upset
  lane_tx_mode_e s_lt_fsm_mode;
  logic s_lt_rt_ready;
  lanes_t s_phy_tx_data;
  logic s_phy_tx_valid;
  logic s_lt_reg_mismatch;
  logic s_lr_fsm_test_done;
  logic [PHY_LANES-1:0] s_lr_fsm_good_mask;
  logic s_lr_fsm_deskew_done;
  logic [BEAT_W-1:0] s_lr_rr_beat;
  logic s_lr_rr_valid;
  logic [FLIT_BEAT_W-1:0] s_lr_rr_beat_idx;
  logic s_lr_reg_mismatch;

  always #5 clk = ~clk;

  ptd_lane_tx u_tx (
      .clk             (clk),
      .rst_n           ({4{rst_n}}),
      .fsm_lt_mode     (fsm_lt_mode),
      .fsm_lt_lane_mask(fsm_lt_lane_mask),
      .lt_fsm_mode     (lt_fsm_mode),
      .rt_lt_beat      (rt_lt_beat),
      .rt_lt_last      (rt_lt_last),
      .lt_rt_ready     (lt_rt_ready),
      .phy_tx_data     (phy_tx_data),
      .phy_tx_valid    (phy_tx_valid),
      .lt_reg_mismatch (lt_reg_mismatch)
  );

  ptd_lane_tx u_tx_shadow (
      .clk             (clk),
      .rst_n           ({4{rst_n}}),
      .fsm_lt_mode     (fsm_lt_mode),
      .fsm_lt_lane_mask(fsm_lt_lane_mask),
      .lt_fsm_mode     (s_lt_fsm_mode),
      .rt_lt_beat      (rt_lt_beat),
      .rt_lt_last      (rt_lt_last),
      .lt_rt_ready     (s_lt_rt_ready),
      .phy_tx_data     (s_phy_tx_data),
      .phy_tx_valid    (s_phy_tx_valid),
      .lt_reg_mismatch (s_lt_reg_mismatch)
  );

  ptd_lane_rx u_rx (
      .clk               (clk),
      .rst_n             ({rst_n, {3{rst_n}} & ~rx_copy_pulse}),
      .phy_rx_data       (phy_rx_data),
      .phy_rx_valid      (phy_rx_valid),
      .fsm_lr_mode       (fsm_lr_mode),
      .fsm_lr_lane_mask  (fsm_lr_lane_mask),
      .lr_fsm_test_done  (lr_fsm_test_done),
      .lr_fsm_good_mask  (lr_fsm_good_mask),
      .lr_fsm_deskew_done(lr_fsm_deskew_done),
      .lr_rr_beat        (lr_rr_beat),
      .lr_rr_valid       (lr_rr_valid),
      .lr_rr_beat_idx    (lr_rr_beat_idx),
      .lr_reg_mismatch   (lr_reg_mismatch)
  );

  ptd_lane_rx u_rx_shadow (
      .clk               (clk),
      .rst_n             ({4{rst_n}}),
      .phy_rx_data       (phy_rx_data),
      .phy_rx_valid      (phy_rx_valid),
      .fsm_lr_mode       (fsm_lr_mode),
      .fsm_lr_lane_mask  (fsm_lr_lane_mask),
      .lr_fsm_test_done  (s_lr_fsm_test_done),
      .lr_fsm_good_mask  (s_lr_fsm_good_mask),
      .lr_fsm_deskew_done(s_lr_fsm_deskew_done),
      .lr_rr_beat        (s_lr_rr_beat),
      .lr_rr_valid       (s_lr_rr_valid),
      .lr_rr_beat_idx    (s_lr_rr_beat_idx),
      .lr_reg_mismatch   (s_lr_reg_mismatch)
  );

  // settings
  int unsigned seed = 1;
  int unsigned rounds = 2;
  int unsigned beats_per_round = 1500;
  int unsigned gap_pct = 0;
  int unsigned ber_ppm = 0;
  int unsigned bad_ppm = 20_000;
  int stuck0_lane = -1;
  int stuck1_lane = -1;
  int bad_lane = -1;
  int bad_lane2 = -1;
  int zero_lane = -1;
  int prbs_zero_lane = -1;
  int noalign_lane = -1;
  int unsigned early_leave = 0;
  int unsigned upsets = 0;

  // random source
  logic [31:0] rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned limit);
    int unsigned value;
    value = rnd();
    while (value >= (32'hFFFF_FFFF / limit) * limit) value = rnd();
    return value - (value / limit) * limit;
  endfunction

  // reference lfsrs, word and state after sixteen bits
  function automatic logic [LANE_W+PRBS_W-1:0] prbs_run(input logic [PRBS_W-1:0] state);
    logic [LANE_W-1:0] word;
    for (int j = 0; j < LANE_W; j++) begin
      word[j] = state[PRBS_W-1] ^ state[PRBS_W-2];
      state   = {state[PRBS_W-2:0], word[j]};
    end
    return {state, word};
  endfunction

  function automatic logic [LANE_W+SCRAMBLE_W-1:0] scramble_run(input logic [SCRAMBLE_W-1:0] state);
    logic [LANE_W-1:0] word;
    for (int j = 0; j < LANE_W; j++) begin
      word[j] = state[22] ^ state[17];
      state   = {state[21:0], word[j]};
    end
    return {state, word};
  endfunction

  // logical lane of each physical lane, -1 when unused
  function automatic void lane_map(input logic [PHY_LANES-1:0] mask, output int logical[PHY_LANES]);
    int rank;
    rank = 0;
    for (int p = 0; p < PHY_LANES; p++) begin
      logical[p] = -1;
      if (mask[p] && rank < DATA_LANES) logical[p] = rank;
      if (mask[p]) rank++;
    end
  endfunction

  // results
  int unsigned errors = 0;
  int unsigned beats_checked = 0;
  int unsigned tx_words_checked = 0;
  int unsigned masks_checked = 0;
  int unsigned stuck_beats_checked = 0;
  int unsigned stuck_beats_nonzero = 0;
  int unsigned boundary_checks = 0;
  int unsigned cycle = 0;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // beat source
  logic [BEAT_W-1:0] beat_q;
  logic [FLIT_BEAT_W-1:0] flit_beat_q;
  logic zero_beats = 1'b0;
  logic [BEAT_W-1:0] sent_q[$];
  int unsigned link_beats = 0;
  int unsigned link_beats_at_exit = 0;

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int k = 0; k < BEAT_W / 32; k++) beat[32*k+:32] = rnd();
    return zero_beats ? '0 : beat;
  endfunction

  assign rt_lt_beat = beat_q;
  assign rt_lt_last = flit_beat_q == FLIT_BEAT_W'(BEATS_PER_FLIT - 1);

  always @(posedge clk) begin
    if (lt_fsm_mode != LANE_TX_LINK) begin
      flit_beat_q <= '0;
      if (link_beats != 0) link_beats_at_exit = link_beats;
      link_beats = 0;
    end else if (lt_rt_ready) begin
      sent_q.push_back(beat_q);
      link_beats++;
      beat_q <= random_beat();
      flit_beat_q <= flit_beat_q + 1'b1;
    end
  end

  // phy model
  phy_entry_t phy_q[$];
  lanes_t source_history[HISTORY];
  int unsigned slip[PHY_LANES];
  int unsigned skew[PHY_LANES];
  logic train_noise = 1'b0;
  logic zero_stuck_on = 1'b0;
  logic prbs_stuck_on = 1'b0;
  logic noalign_on = 1'b0;
  logic [PRBS_W-1:0] noalign_prbs = 15'h1ACE;

  function automatic logic [LANE_W-1:0] add_noise(input logic [LANE_W-1:0] word,
                                                  input int unsigned ppm);
    for (int j = 0; j < LANE_W; j++) begin
      if (ppm != 0 && rnd_below(1_000_000) < ppm) word[j] = ~word[j];
    end
    return word;
  endfunction

  always @(posedge clk) begin
    phy_entry_t entry;
    lanes_t rx_words;
    if (phy_tx_valid) begin
      entry.words = phy_tx_data;
      if (noalign_on && phy_tx_data[noalign_lane] == ALIGN_WORD)
        {noalign_prbs, entry.words[noalign_lane]} = prbs_run(noalign_prbs);
      entry.stamp = cycle;
      phy_q.push_back(entry);
    end
    if (phy_q.size() != 0 && cycle >= phy_q[0].stamp + PHY_LATENCY - 1 && rnd_below(
            100
        ) >= gap_pct) begin
      entry = phy_q.pop_front();
      for (int h = HISTORY - 1; h > 0; h--) source_history[h] = source_history[h-1];
      source_history[0] = entry.words;
      for (int p = 0; p < PHY_LANES; p++) begin
        logic [LANE_W-1:0] now_word;
        logic [LANE_W-1:0] before_word;
        logic [LANE_W-1:0] word;
        now_word = source_history[skew[p]][p];
        before_word = source_history[skew[p]+1][p];
        word = slip[p] == 0 ? now_word : LANE_W'({now_word, before_word} >> (LANE_W - slip[p]));
        if (train_noise) word = add_noise(word, ber_ppm);
        if (p == bad_lane || p == bad_lane2) word = add_noise(word, bad_ppm);
        if (p == stuck0_lane || (p == zero_lane && zero_stuck_on) || (p == prbs_zero_lane && prbs_stuck_on))
          word = '0;
        if (p == stuck1_lane) word = '1;
        rx_words[p] = word;
      end
      phy_rx_data  <= rx_words;
      phy_rx_valid <= 1'b1;
    end else begin
      phy_rx_valid <= 1'b0;
    end
    cycle++;
  end

  // transmit lane monitor
  lane_tx_mode_e mon_mode = LANE_TX_OFF;
  lane_tx_mode_e mon_mode_before = LANE_TX_OFF;
  logic mon_ready = 1'b0;
  logic [BEAT_W-1:0] mon_beat;
  logic [PHY_LANES-1:0] mon_mask;
  int unsigned mon_lead = 0;
  logic [PRBS_W-1:0] tx_prbs_state[PHY_LANES];
  logic [SCRAMBLE_W-1:0] tx_scramble_state[DATA_LANES];

  always @(posedge clk) begin
    if (rst_n) begin
      int logical[PHY_LANES];
      logic [LANE_W-1:0] expect_word;
      lane_map(mon_mask, logical);
      if (mon_mode == LANE_TX_LINK && mon_mode_before != LANE_TX_LINK) begin
        mon_lead = 0;
        for (int i = 0; i < DATA_LANES; i++) tx_scramble_state[i] = scramble_seed(i);
      end
      if (mon_mode == LANE_TX_OFF || mon_mode == LANE_TX_ALIGN) begin
        for (int p = 0; p < PHY_LANES; p++) tx_prbs_state[p] = prbs_seed(p);
      end
      if (phy_tx_valid != (mon_mode != LANE_TX_OFF))
        fail($sformatf("tx valid %0b in mode %s", phy_tx_valid, mon_mode.name()));
      if (mon_mode == LANE_TX_LINK && mon_ready != (mon_lead == LEAD_DATA))
        fail($sformatf("tx ready %0b after %0d lead words", mon_ready, mon_lead));
      for (int p = 0; p < PHY_LANES; p++) begin
        unique case (mon_mode)
          LANE_TX_OFF:   expect_word = '0;
          LANE_TX_ALIGN: expect_word = ALIGN_WORD;
          LANE_TX_PRBS: begin
            {tx_prbs_state[p], expect_word} = prbs_run(tx_prbs_state[p]);
          end
          default: begin
            if (logical[p] < 0) {tx_prbs_state[p], expect_word} = prbs_run(tx_prbs_state[p]);
            else if (mon_lead < DESKEW_LEAD_WORDS) expect_word = ALIGN_WORD;
            else if (mon_lead == DESKEW_LEAD_WORDS) expect_word = MARKER_WORD;
            else begin
              {tx_scramble_state[logical[p]], expect_word} =
                  scramble_run(tx_scramble_state[logical[p]]);
              expect_word ^= mon_beat[LANE_W*logical[p]+:LANE_W];
            end
          end
        endcase
        if (phy_tx_data[p] !== expect_word)
          fail($sformatf(
               "tx lane %0d mode %s lead %0d: %h, expected %h",
               p,
               mon_mode.name(),
               mon_lead,
               phy_tx_data[p],
               expect_word
               ));
        tx_words_checked++;
      end
      if (mon_mode == LANE_TX_LINK && mon_lead != LEAD_DATA) mon_lead++;
    end
    mon_mode_before = mon_mode;
    mon_mode = lt_fsm_mode;
    mon_ready = lt_rt_ready;
    mon_beat = rt_lt_beat;
    mon_mask = fsm_lt_lane_mask;
  end

  // receive check
  logic rx_check_on = 1'b0;
  logic tx_link_over = 1'b0;
  int unsigned rx_beats = 0;
  int zero_logical = -1;
  int unsigned stuck_stage = 0;
  logic [SCRAMBLE_W-1:0] rx_scramble_state[DATA_LANES];

  always @(posedge clk) begin
    // once the transmitter has left link mode the words after the last flit are not beats
    if (rx_check_on && lr_rr_valid && !(tx_link_over && sent_q.size() == 0)) begin
      logic [BEAT_W-1:0] expect_beat;
      logic [DATA_LANES-1:0][LANE_W-1:0] key;
      for (int i = 0; i < DATA_LANES; i++)
      {rx_scramble_state[i], key[i]} = scramble_run(rx_scramble_state[i]);
      if (sent_q.size() == 0) begin
        fail($sformatf("beat %0d received but none sent", rx_beats));
      end else begin
        expect_beat = sent_q.pop_front();
        if (lr_rr_beat_idx != FLIT_BEAT_W'(rx_beats))
          fail($sformatf("beat %0d has index %0d", rx_beats, lr_rr_beat_idx));
        for (int i = 0; i < DATA_LANES; i++) begin
          logic [LANE_W-1:0] got;
          got = lr_rr_beat[LANE_W*i+:LANE_W];
          if (i == zero_logical && zero_stuck_on && stuck_stage == 0 && got !== expect_beat[LANE_W*i+:LANE_W]) begin
            // the first word hit by the fault may be partly old data
            stuck_stage = 1;
          end else if (i == zero_logical && stuck_stage != 0) begin
            if (expect_beat[LANE_W*i+:LANE_W] != '0) fail("stuck lane saw a non-zero beat");
            if (got !== key[i])
              fail($sformatf("stuck lane beat %0d: %h, expected keystream %h", rx_beats, got, key[i]
                   ));
            stuck_beats_checked++;
            if (got != '0) stuck_beats_nonzero++;
          end else if (got !== expect_beat[LANE_W*i+:LANE_W]) begin
            fail($sformatf(
                 "beat %0d lane %0d: %h, expected %h",
                 rx_beats,
                 i,
                 got,
                 expect_beat[LANE_W*i+:LANE_W]
                 ));
          end
        end
        beats_checked++;
      end
      rx_beats++;
    end
  end

  // upset targets, one per voted register
  localparam int unsigned TX_STATE = 0;
  localparam int unsigned TX_MAP = 1;
  localparam int unsigned TX_PRBS = 2;
  localparam int unsigned TX_SCRAMBLE = TX_PRBS + PHY_LANES;
  localparam int unsigned RX_STATE = TX_SCRAMBLE + DATA_LANES;
  localparam int unsigned RX_TEST = RX_STATE + 1;
  localparam int unsigned RX_MAP = RX_STATE + 2;
  localparam int unsigned RX_ALIGN = RX_STATE + 3;
  localparam int unsigned RX_LANE_TEST = RX_ALIGN + PHY_LANES;
  localparam int unsigned RX_HISTORY = RX_LANE_TEST + PHY_LANES;
  localparam int unsigned RX_COUNT = RX_HISTORY + PHY_LANES;
  localparam int unsigned RX_DESKEW = RX_COUNT + PHY_LANES;
  localparam int unsigned RX_SCRAMBLE = RX_DESKEW + DATA_LANES;
  localparam int unsigned TARGETS = RX_SCRAMBLE + DATA_LANES;

  event upset_go;
  int unsigned upset_target;
  int unsigned upset_copy;
  int unsigned upset_bit;
  logic upset_on = 1'b0;
  logic [31:0] upset_rng;
  int unsigned upset_hits[TARGETS];
  int unsigned upset_copies[3];
  int unsigned tx_upsets = 0;
  int unsigned rx_upsets = 0;
  int unsigned tx_pulses = 0;
  int unsigned rx_pulses = 0;
  int unsigned lockstep_checks = 0;

  function automatic int unsigned upset_rnd(int unsigned limit);
    upset_rng ^= upset_rng << 13;
    upset_rng ^= upset_rng >> 17;
    upset_rng ^= upset_rng << 5;
    return upset_rng % limit;
  endfunction

  // the macro needs a static word in the scope that expands it
  logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;

  always @(upset_go) begin
    unique case (upset_target)
      TX_STATE: `TB_UPSET(u_tx.u_state, upset_copy, upset_bit)
      TX_MAP:   `TB_UPSET(u_tx.u_map, upset_copy, upset_bit)
      RX_STATE: `TB_UPSET(u_rx.u_state, upset_copy, upset_bit)
      RX_TEST:  `TB_UPSET(u_rx.u_test, upset_copy, upset_bit)
      RX_MAP:   `TB_UPSET(u_rx.u_map, upset_copy, upset_bit)
      default:  ;
    endcase
  end

  for (genvar p = 0; p < PHY_LANES; p++) begin : g_upset_phy
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
    always @(upset_go) begin
      if (upset_target == TX_PRBS + p) begin
        `TB_UPSET(u_tx.g_prbs[p].u_prbs.u_state, upset_copy, upset_bit)
      end else if (upset_target == RX_ALIGN + p) begin
        `TB_UPSET(u_rx.g_align[p].u_align.u_state, upset_copy, upset_bit)
      end else if (upset_target == RX_LANE_TEST + p) begin
        `TB_UPSET(u_rx.g_test[p].u_test.u_state, upset_copy, upset_bit)
      end else if (upset_target == RX_HISTORY + p) begin
        `TB_UPSET(u_rx.g_test[p].u_test.u_check.u_history, upset_copy, upset_bit)
      end else if (upset_target == RX_COUNT + p) begin
        `TB_UPSET(u_rx.g_test[p].u_test.u_check.u_count, upset_copy, upset_bit)
      end
    end
  end

  for (genvar i = 0; i < DATA_LANES; i++) begin : g_upset_logical
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
    always @(upset_go) begin
      if (upset_target == TX_SCRAMBLE + i) begin
        `TB_UPSET(u_tx.g_scramble[i].u_scrambler.u_state, upset_copy, upset_bit)
      end else if (upset_target == RX_DESKEW + i) begin
        `TB_UPSET(u_rx.g_deskew[i].u_deskew.u_state, upset_copy, upset_bit)
      end else if (upset_target == RX_SCRAMBLE + i) begin
        `TB_UPSET(u_rx.g_descramble[i].u_scrambler.u_state, upset_copy, upset_bit)
      end
    end
  end

  // every target once per pass in a fresh order, one cycle between upsets at the least
  initial begin
    int unsigned order[TARGETS];
    wait (upset_on);
    forever begin
      for (int t = 0; t < TARGETS; t++) order[t] = t;
      for (int t = TARGETS - 1; t > 0; t--) begin
        int unsigned other;
        int unsigned held;
        other = upset_rnd(t + 1);
        held = order[t];
        order[t] = order[other];
        order[other] = held;
      end
      for (int t = 0; t < TARGETS; t++) begin
        repeat (2 + upset_rnd(12)) @(posedge clk);
        if (!upset_on) break;
        @(negedge clk);
        upset_target = order[t];
        upset_copy = upset_rnd(3);
        upset_bit = upset_rnd(`TB_UPSET_MAX_W);
        ->upset_go;
        upset_hits[upset_target]++;
        upset_copies[upset_copy]++;
        if (upset_target < RX_STATE) tx_upsets++;
        else rx_upsets++;
      end
      if (!upset_on) break;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      tx_pulses += lt_reg_mismatch;
      rx_pulses += lr_reg_mismatch;
    end
  end

  // the upset side must match its lockstep copy in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      lockstep_checks++;
      if ({lt_fsm_mode, lt_rt_ready, phy_tx_data, phy_tx_valid} !==
          {s_lt_fsm_mode, s_lt_rt_ready, s_phy_tx_data, s_phy_tx_valid})
        fail($sformatf("cycle %0d: transmitter differs from its lockstep copy", cycle));
      if ({lr_fsm_test_done, lr_fsm_good_mask, lr_fsm_deskew_done, lr_rr_valid, lr_rr_beat_idx} !==
          {s_lr_fsm_test_done, s_lr_fsm_good_mask, s_lr_fsm_deskew_done, s_lr_rr_valid,
           s_lr_rr_beat_idx} || (lr_rr_valid && lr_rr_beat !== s_lr_rr_beat))
        fail($sformatf("cycle %0d: receiver differs from its lockstep copy", cycle));
      if (s_lt_reg_mismatch || s_lr_reg_mismatch)
        fail($sformatf("cycle %0d: mismatch on a lockstep copy", cycle));
    end
  end

  // one training and link round
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_round(input int unsigned round, input bit test_only = 1'b0);
    logic [PHY_LANES-1:0] expect_good;
    logic [PHY_LANES-1:0] good;
    int logical[PHY_LANES];
    int unsigned waited;

    // fresh slip and skew, as after a retrain
    for (int p = 0; p < PHY_LANES; p++) begin
      slip[p] = rnd_below(LANE_W);
      skew[p] = rnd_below(MAX_SKEW + 1);
    end
    expect_good = '1;
    if (stuck0_lane >= 0) expect_good[stuck0_lane] = 1'b0;
    if (stuck1_lane >= 0) expect_good[stuck1_lane] = 1'b0;
    if (bad_lane >= 0) expect_good[bad_lane] = 1'b0;
    if (bad_lane2 >= 0) expect_good[bad_lane2] = 1'b0;
    if (prbs_zero_lane >= 0) expect_good[prbs_zero_lane] = 1'b0;

    // a lane that sends prbs in place of the align pattern cannot lock, so it fails the test
    if (test_only) begin
      expect_good[noalign_lane] = 1'b0;
      noalign_on <= 1'b1;
    end

    // align
    prbs_stuck_on <= 1'b0;
    train_noise   <= 1'b1;
    fsm_lt_mode   <= LANE_TX_ALIGN;
    fsm_lr_mode   <= LANE_RX_ALIGN;
    wait_cycles(100 + phy_q.size() + rnd_below(50));

    // lane test, the receiver starting close to the first prbs word
    fsm_lt_mode   <= LANE_TX_PRBS;
    prbs_stuck_on <= 1'b1;
    wait_cycles(phy_q.size() + rnd_below(20));
    fsm_lr_mode <= LANE_RX_TEST;
    waited = 0;
    while (!lr_fsm_test_done && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!lr_fsm_test_done) begin
      fail($sformatf("round %0d: lane test did not finish", round));
      return;
    end
    good = lr_fsm_good_mask;
    masks_checked++;
    if (good !== expect_good)
      fail($sformatf("round %0d: good mask %b, expected %b", round, good, expect_good));
    $display("round %0d: lane test done after %0d cycles, good mask %b", round, waited, good);
    wait_cycles(1 + rnd_below(4));
    if (lr_fsm_good_mask !== good) fail("good mask not held");
    if (test_only) begin
      noalign_on  <= 1'b0;
      fsm_lt_mode <= LANE_TX_ALIGN;
      fsm_lr_mode <= LANE_RX_ALIGN;
      return;
    end

    // link, receiver first as its own test finished
    train_noise <= 1'b0;
    lane_map(good, logical);
    zero_logical = zero_lane >= 0 ? logical[zero_lane] : -1;
    stuck_stage  = 0;
    fsm_lr_lane_mask <= good;
    fsm_lr_mode <= LANE_RX_LINK;
    for (int i = 0; i < DATA_LANES; i++) rx_scramble_state[i] = scramble_seed(i);
    sent_q.delete();
    tx_link_over = 1'b0;
    rx_beats = 0;
    rx_check_on <= 1'b1;
    wait_cycles(rnd_below(30));
    fsm_lt_lane_mask <= good;
    fsm_lt_mode <= LANE_TX_LINK;

    // a retrain request during the lead is taken at once and the lead starts again
    if (early_leave != 0) begin
      wait_cycles(1 + rnd_below(DESKEW_LEAD_WORDS - 4));
      fsm_lt_mode <= LANE_TX_ALIGN;
      wait_cycles(1 + rnd_below(4));
      if (lt_fsm_mode != LANE_TX_ALIGN) fail("transmitter did not leave the lead at once");
      fsm_lt_mode <= LANE_TX_LINK;
    end
    waited = 0;
    while (!lr_fsm_deskew_done && waited < 2000 + phy_q.size()) begin
      @(posedge clk);
      waited++;
    end
    if (!lr_fsm_deskew_done) begin
      fail($sformatf("round %0d: no deskew", round));
      return;
    end

    // traffic, with the stuck lane case when asked for
    waited = 0;
    while (beats_checked < beats_per_round * (round + 1) && waited < 20 * beats_per_round) begin
      @(posedge clk);
      waited++;
      if (zero_lane >= 0 && rx_beats == beats_per_round / 4) zero_beats = 1'b1;
      if (zero_lane >= 0 && rx_beats == beats_per_round / 2) zero_stuck_on <= 1'b1;
    end

    // leave link mid-flit, taken at the next flit boundary
    while (rt_lt_last) @(posedge clk);
    fsm_lt_mode <= LANE_TX_ALIGN;
    @(posedge clk);
    waited = 0;
    while (lt_fsm_mode == LANE_TX_LINK && waited < 10) begin
      @(posedge clk);
      waited++;
    end
    tx_link_over = 1'b1;
    @(posedge clk);
    boundary_checks++;
    if (lt_fsm_mode == LANE_TX_LINK) fail("transmitter did not leave link mode");
    if (link_beats_at_exit == 0 || link_beats_at_exit % BEATS_PER_FLIT != 0)
      fail($sformatf("transmitter left link mode after %0d beats", link_beats_at_exit));

    // drain what is on the wire
    waited = 0;
    while (sent_q.size() != 0 && waited < 2000 + phy_q.size()) begin
      @(posedge clk);
      waited++;
    end
    if (sent_q.size() != 0)
      fail($sformatf("round %0d: %0d beats never arrived", round, sent_q.size()));
    if (rx_beats % BEATS_PER_FLIT != 0) fail("received beats do not end on a flit");
    rx_check_on <= 1'b0;
    zero_beats = 1'b0;
    zero_stuck_on <= 1'b0;
    fsm_lr_mode   <= LANE_RX_ALIGN;
    $display("round %0d: %0d beats checked", round, beats_checked);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("beats=%d", beats_per_round));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("ber_ppm=%d", ber_ppm));
    void'($value$plusargs("bad_ppm=%d", bad_ppm));
    void'($value$plusargs("stuck0=%d", stuck0_lane));
    void'($value$plusargs("stuck1=%d", stuck1_lane));
    void'($value$plusargs("bad=%d", bad_lane));
    void'($value$plusargs("bad2=%d", bad_lane2));
    void'($value$plusargs("zero=%d", zero_lane));
    void'($value$plusargs("prbs_zero=%d", prbs_zero_lane));
    void'($value$plusargs("noalign=%d", noalign_lane));
    void'($value$plusargs("early_leave=%d", early_leave));
    void'($value$plusargs("upsets=%d", upsets));
    rng_state = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    upset_rng = 32'h1B87_3593 ^ (seed * 32'h85EB_CA6B);
    if (upset_rng == 0) upset_rng = 1;

    fsm_lt_mode = LANE_TX_OFF;
    fsm_lr_mode = LANE_RX_OFF;
    fsm_lt_lane_mask = '0;
    fsm_lr_lane_mask = '0;
    phy_rx_valid = 1'b0;
    phy_rx_data = '0;
    beat_q = '0;
    for (int h = 0; h < HISTORY; h++) source_history[h] = '0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(10);

    // a transient on each copy net while the receiver holds its reset state, which raises no mismatch
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      rx_copy_pulse[k] = 1'b1;
      @(negedge clk);
      rx_copy_pulse[k] = 1'b0;
      wait_cycles(4);
    end
    upset_on = upsets != 0;

    for (int round = 0; round < rounds && errors == 0; round++) begin
      run_round(round);
      fsm_lt_mode <= LANE_TX_OFF;
      fsm_lr_mode <= LANE_RX_OFF;
      wait_cycles(20);
    end

    // extra lane test round without the align pattern on one lane
    if (noalign_lane >= 0 && errors == 0) begin
      // align words of the last round can still wait in the phy model and would lock the lane
      while (phy_q.size() != 0) @(posedge clk);
      wait_cycles(10);
      run_round(rounds, 1'b1);
      fsm_lt_mode <= LANE_TX_OFF;
      fsm_lr_mode <= LANE_RX_OFF;
      wait_cycles(20);
    end
    upset_on = 1'b0;
    wait_cycles(20);

    $display("checked %0d beats, %0d transmit words, %0d masks, %0d stuck-lane beats",
             beats_checked, tx_words_checked, masks_checked, stuck_beats_checked);
    if (beats_checked < beats_per_round * rounds || masks_checked != rounds + (noalign_lane >= 0) ||
        boundary_checks != rounds)
      fail("too few checks");
    if (zero_lane >= 0 && (stuck_beats_checked < beats_per_round / 4 || stuck_beats_nonzero == 0))
      fail("stuck lane not seen through the scrambler");
    if (upsets != 0) begin
      int unsigned missed;
      missed = 0;
      for (int t = 0; t < TARGETS; t++) missed += upset_hits[t] == 0;
      $display("upsets: %0d transmit, %0d receive, copies %0d %0d %0d, %0d lockstep cycles",
               tx_upsets, rx_upsets, upset_copies[0], upset_copies[1], upset_copies[2],
               lockstep_checks);
      $display("mismatch pulses: %0d transmit, %0d receive", tx_pulses, rx_pulses);
      if (missed != 0) fail($sformatf("%0d voted registers never upset", missed));
      if (upset_copies[0] == 0 || upset_copies[1] == 0 || upset_copies[2] == 0)
        fail("a copy index never upset");
      if (tx_pulses != tx_upsets) fail("transmit mismatch pulses differ from the upsets");
      if (rx_pulses != rx_upsets) fail("receive mismatch pulses differ from the upsets");
      if (lockstep_checks == 0) fail("no lockstep comparison ran");
    end else if (tx_pulses != 0 || rx_pulses != 0) begin
      fail("mismatch without an upset");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $error("watchdog expired");
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

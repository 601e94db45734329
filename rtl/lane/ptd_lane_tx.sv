module ptd_lane_tx
  import ptd_pkg::*;
(
    input  logic                                           clk,
    input  ptd_pkg::rst_tree_t                             rst_n,
    input  lane_tx_mode_e                                  fsm_lt_mode,
    input  logic               [PHY_LANES-1:0]             fsm_lt_lane_mask,
    output lane_tx_mode_e                                  lt_fsm_mode,
    input  logic               [   BEAT_W-1:0]             rt_lt_beat,
    input  logic                                           rt_lt_last,
    output logic                                           lt_rt_ready,
    output logic               [PHY_LANES-1:0][LANE_W-1:0] phy_tx_data,
    output logic                                           phy_tx_valid,
    output logic                                           lt_reg_mismatch
);

  localparam int unsigned LEAD_W = $clog2(DESKEW_LEAD_WORDS + 2);
  localparam logic [LEAD_W-1:0] LEAD_MARKER = LEAD_W'(DESKEW_LEAD_WORDS);
  localparam logic [LEAD_W-1:0] LEAD_DATA = LEAD_W'(DESKEW_LEAD_WORDS + 1);
  localparam int unsigned RANK_W = $clog2(PHY_LANES + 1);

  // one-hot source of a physical lane: logical lane p, p-1 or p-2
  typedef logic [SPARE_LANES:0] lane_sel_t;

  typedef struct packed {
    lane_tx_mode_e     mode;
    logic [LEAD_W-1:0] lead;
    logic              phy_valid;
  } tx_state_t;

  localparam tx_state_t TX_STATE_RESET = '{mode: LANE_TX_OFF, lead: '0, phy_valid: 1'b0};

  typedef struct packed {
    lane_sel_t [PHY_LANES-1:0] sel;
    logic [PHY_LANES-1:0]      used;
  } tx_map_t;

  tx_state_t st_q;
  tx_state_t st_d;
  logic [2:0] st_mismatch;
  lane_tx_mode_e mode_next;
  logic in_link;
  logic in_data;
  logic flit_boundary;

  tx_map_t map_q;
  tx_map_t map_d;
  logic [2:0] map_mismatch;

  logic [PHY_LANES-1:0][LANE_W-1:0] prbs_word;
  logic [PHY_LANES-1:0] prbs_advance;
  logic [PHY_LANES-1:0] prbs_mismatch;
  logic prbs_load;
  logic [DATA_LANES-1:0][LANE_W-1:0] scramble_key;
  logic [DATA_LANES-1:0] scramble_mismatch;
  logic [DATA_LANES-1:0][LANE_W-1:0] lt_beat_s0;

  logic [PHY_LANES-1:0][LANE_W-1:0] phy_data_next;
  logic [PHY_LANES-1:0][LANE_W-1:0] phy_data_q;

  // mode in force
  assign in_link = st_q.mode == LANE_TX_LINK;
  assign in_data = in_link && (st_q.lead == LEAD_DATA);
  assign lt_rt_ready = in_data;

  // leaving link waits for the end of a flit, and no flit is open before the first beat
  assign flit_boundary = !in_data || (rt_lt_last && lt_rt_ready);

  always_comb begin
    mode_next = st_q.mode;
    if (fsm_lt_mode != st_q.mode && (!in_link || flit_boundary)) mode_next = fsm_lt_mode;
  end

  always_comb begin
    st_d = st_q;
    st_d.mode = mode_next;
    if (mode_next != st_q.mode) begin
      st_d.lead = '0;
    end else if (in_link && st_q.lead != LEAD_DATA) begin
      st_d.lead = st_q.lead + 1'b1;
    end
    st_d.phy_valid = st_q.mode != LANE_TX_OFF;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(tx_state_t)),
      .RESET(TX_STATE_RESET)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (st_d),
      .q       (st_q),
      .mismatch(st_mismatch)
  );

  assign lt_fsm_mode = st_q.mode;

  // transmit remap
  always_comb begin
    logic [RANK_W-1:0] rank;
    rank  = '0;
    map_d = '0;
    for (int p = 0; p < PHY_LANES; p++) begin
      if (fsm_lt_lane_mask[p] && rank < RANK_W'(DATA_LANES)) begin
        for (int k = 0; k <= SPARE_LANES; k++) begin
          if (RANK_W'(p) == rank + RANK_W'(k)) map_d.sel[p][k] = 1'b1;
        end
        map_d.used[p] = 1'b1;
      end
      rank = rank + RANK_W'(fsm_lt_lane_mask[p]);
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(tx_map_t))
  ) u_map (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (map_d),
      .q       (map_q),
      .mismatch(map_mismatch)
  );

  // lane test pattern generators
  assign prbs_load = st_q.mode == LANE_TX_OFF || st_q.mode == LANE_TX_ALIGN;

  for (genvar p = 0; p < PHY_LANES; p++) begin : g_prbs
    assign prbs_advance[p] = st_q.mode == LANE_TX_PRBS || (in_link && !map_q.used[p]);

    ptd_prbs #(
        .SEED(prbs_seed(p))
    ) u_prbs (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (prbs_load),
        .advance (prbs_advance[p]),
        .word    (prbs_word[p]),
        .mismatch(prbs_mismatch[p])
    );
  end

  // scramblers
  for (genvar i = 0; i < DATA_LANES; i++) begin : g_scramble
    ptd_scrambler #(
        .SEED(scramble_seed(i))
    ) u_scrambler (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (!in_data),
        .advance (lt_rt_ready),
        .key     (scramble_key[i]),
        .mismatch(scramble_mismatch[i])
    );

    assign lt_beat_s0[i] = rt_lt_beat[LANE_W*i+:LANE_W] ^ scramble_key[i];
  end

  // lane words
  always_comb begin
    for (int p = 0; p < PHY_LANES; p++) begin
      logic [LANE_W-1:0] link_word;
      link_word = '0;
      for (int k = 0; k <= SPARE_LANES; k++) begin
        if (p >= k && p - k < DATA_LANES && map_q.sel[p][k]) link_word = lt_beat_s0[p-k];
      end
      if (st_q.lead == LEAD_MARKER) link_word = MARKER_WORD;
      else if (st_q.lead != LEAD_DATA) link_word = ALIGN_WORD;

      unique case (st_q.mode)
        LANE_TX_OFF:   phy_data_next[p] = '0;
        LANE_TX_ALIGN: phy_data_next[p] = ALIGN_WORD;
        LANE_TX_PRBS:  phy_data_next[p] = prbs_word[p];
        default:       phy_data_next[p] = map_q.used[p] ? link_word : prbs_word[p];
      endcase
    end
  end

  // phy outputs
  // The lane words have no reset, so a transient on voted_n leaves a lane test or a flit in flight alone.
  // They load in every cycle, so they are known from the first clock edge of a reset.
  always_ff @(posedge clk) begin
    phy_data_q <= phy_data_next;
  end

  assign phy_tx_data = phy_data_q;
  assign phy_tx_valid = st_q.phy_valid;

  assign lt_reg_mismatch = (|st_mismatch) || (|map_mismatch) || (|prbs_mismatch) || (|scramble_mismatch);

endmodule

module ptd_lane_align
  import ptd_pkg::*;
(
    input  logic                            clk,
    input  ptd_pkg::rst_tree_t              rst_n,
    input  logic                            clear,
    input  logic                            search,
    input  logic               [LANE_W-1:0] phy_word,
    input  logic                            phy_valid,
    input  logic                            window_valid,
    output logic               [LANE_W-1:0] al_word,
    output logic                            al_locked,
    output logic                            mismatch
);

  localparam int unsigned OFFSET_W = $clog2(LANE_W);
  localparam int unsigned RUN_W = $clog2(ALIGN_LOCK_WORDS + 1);

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [RUN_W-1:0]    run;
    logic                locked;
    logic                primed;
  } align_state_t;

  logic [LANE_W-1:0] word_s1_q;
  logic [LANE_W-1:0] word_prev_q;
  logic [2*LANE_W-1:0] window;
  logic [LANE_W-1:0] match;
  logic match_any;
  logic [OFFSET_W-1:0] match_offset;
  align_state_t st_q;
  align_state_t st_d;
  logic st_en;
  logic [2:0] st_mismatch;
  logic [LANE_W-1:0] al_word_q;

  // input register and window
  always_ff @(posedge clk) begin
    if (phy_valid) word_s1_q <= phy_word;
    if (window_valid) word_prev_q <= word_s1_q;
  end

  assign window = {word_s1_q, word_prev_q};

  // one comparator per offset
  always_comb begin
    match_any = 1'b0;
    match_offset = '0;
    for (int o = 0; o < LANE_W; o++) begin
      match[o] = window[o+:LANE_W] == ALIGN_WORD;
      if (match[o]) begin
        match_any = 1'b1;
        match_offset = OFFSET_W'(o);
      end
    end
  end

  // lock on repeated matches at one offset
  // The window words have no reset, so no match is taken before the first window has been loaded. That
  // keeps unknown words out of the alignment state after reset.
  assign st_en = clear || (window_valid && ((search && !st_q.locked) || !st_q.primed));

  always_comb begin
    st_d = st_q;
    if (window_valid) st_d.primed = 1'b1;
    if (clear) begin
      st_d.run = '0;
      st_d.locked = 1'b0;
    end else if (!match_any || !st_q.primed) begin
      st_d.run = '0;
    end else if (match_offset != st_q.offset || st_q.run == '0) begin
      st_d.offset = match_offset;
      st_d.run = RUN_W'(1);
    end else if (st_q.run == RUN_W'(ALIGN_LOCK_WORDS - 1)) begin
      st_d.locked = 1'b1;
    end else begin
      st_d.run = st_q.run + 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(align_state_t))
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (st_en),
      .d       (st_d),
      .q       (st_q),
      .mismatch(st_mismatch)
  );

  assign mismatch = |st_mismatch;

  // aligned word
  always_ff @(posedge clk) begin
    if (window_valid) al_word_q <= window[{1'b0, st_q.offset}+:LANE_W];
  end

  assign al_word   = al_word_q;
  assign al_locked = st_q.locked;

endmodule

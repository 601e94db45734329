module ptd_lane_align
  import ptd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              search,
    input  logic [LANE_W-1:0] phy_word,
    input  logic              phy_valid,
    input  logic              window_valid,
    output logic [LANE_W-1:0] al_word,
    output logic              al_locked
);

  localparam int unsigned OFFSET_W = $clog2(LANE_W);
  localparam int unsigned RUN_W = $clog2(ALIGN_LOCK_WORDS + 1);

  logic [LANE_W-1:0] word_s1_q;
  logic [LANE_W-1:0] word_prev_q;
  logic [2*LANE_W-1:0] window;
  logic [LANE_W-1:0] match;
  logic match_any;
  logic [OFFSET_W-1:0] match_offset;
  logic [OFFSET_W-1:0] offset_q;
  logic [RUN_W-1:0] run_q;
  logic locked_q;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      run_q <= '0;
      locked_q <= 1'b0;
    end else if (clear) begin
      run_q <= '0;
      locked_q <= 1'b0;
    end else if (window_valid && search && !locked_q) begin
      if (!match_any) begin
        run_q <= '0;
      end else if (match_offset != offset_q || run_q == '0) begin
        offset_q <= match_offset;
        run_q <= RUN_W'(1);
      end else if (run_q == RUN_W'(ALIGN_LOCK_WORDS - 1)) begin
        locked_q <= 1'b1;
      end else begin
        run_q <= run_q + 1'b1;
      end
    end
  end

  // aligned word
  always_ff @(posedge clk) begin
    if (window_valid) al_word_q <= window[{1'b0, offset_q}+:LANE_W];
  end

  assign al_word   = al_word_q;
  assign al_locked = locked_q;

endmodule

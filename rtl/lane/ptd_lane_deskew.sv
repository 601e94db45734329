module ptd_lane_deskew
  import ptd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic [LANE_W-1:0] lg_word,
    input  logic              lg_valid,
    input  logic              pop,
    output logic [LANE_W-1:0] head_word,
    output logic              head_valid,
    output logic              marker_seen
);

  localparam int unsigned PTR_W = $clog2(DESKEW_DEPTH);
  localparam int unsigned FILL_W = $clog2(DESKEW_DEPTH + 1);

  logic [LANE_W-1:0] prev_word_q;
  logic marker_q;
  logic marker_hit;
  logic push;
  logic full;
  logic [DESKEW_DEPTH-1:0][LANE_W-1:0] mem_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [FILL_W-1:0] count_q;

  // marker only counts straight after an align word
  always_ff @(posedge clk) begin
    if (lg_valid) prev_word_q <= lg_word;
  end

  assign marker_hit = lg_valid && !marker_q && prev_word_q == ALIGN_WORD && lg_word == MARKER_WORD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= 1'b0;
    end else if (flush) begin
      marker_q <= 1'b0;
    end else if (marker_hit) begin
      marker_q <= 1'b1;
    end
  end

  // word fifo
  assign full = count_q == FILL_W'(DESKEW_DEPTH);
  assign push = lg_valid && marker_q && !full;

  always_ff @(posedge clk) begin
    if (push) mem_q[wr_ptr_q] <= lg_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  assign head_word   = mem_q[rd_ptr_q];
  assign head_valid  = count_q != '0;
  assign marker_seen = marker_q;

endmodule

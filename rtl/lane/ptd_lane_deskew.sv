module ptd_lane_deskew
  import ptd_pkg::*;
(
    input  logic                            clk,
    input  ptd_pkg::rst_tree_t              rst_n,
    input  logic                            flush,
    input  logic               [LANE_W-1:0] lg_word,
    input  logic                            lg_valid,
    input  logic                            pop,
    output logic               [LANE_W-1:0] head_word,
    output logic                            head_valid,
    output logic                            marker_seen,
    output logic                            overflow,
    output logic                            mismatch
);

  localparam int unsigned PTR_W = $clog2(DESKEW_DEPTH);
  localparam int unsigned FILL_W = $clog2(DESKEW_DEPTH + 1);

  typedef struct packed {
    logic              prev_align;
    logic              marker;
    logic              overflow;
    logic [PTR_W-1:0]  wr_ptr;
    logic [PTR_W-1:0]  rd_ptr;
    logic [FILL_W-1:0] count;
  } deskew_state_t;

  deskew_state_t st_q;
  deskew_state_t st_d;
  logic [2:0] st_mismatch;
  logic marker_hit;
  logic push;
  logic full;
  logic [DESKEW_DEPTH-1:0][LANE_W-1:0] mem_q;

  // marker only counts straight after an align word
  assign marker_hit = lg_valid && !st_q.marker && st_q.prev_align && lg_word == MARKER_WORD;

  // word fifo
  assign full = st_q.count == FILL_W'(DESKEW_DEPTH);
  assign push = lg_valid && st_q.marker && !full;

  always_ff @(posedge clk) begin
    if (push) mem_q[st_q.wr_ptr] <= lg_word;
  end

  always_comb begin
    st_d = st_q;
    if (lg_valid) st_d.prev_align = lg_word == ALIGN_WORD;
    if (flush) begin
      st_d.marker = 1'b0;
      st_d.overflow = 1'b0;
      st_d.wr_ptr = '0;
      st_d.rd_ptr = '0;
      st_d.count = '0;
    end else begin
      if (marker_hit) st_d.marker = 1'b1;
      if (lg_valid && st_q.marker && full) st_d.overflow = 1'b1;
      if (push) st_d.wr_ptr = st_q.wr_ptr + 1'b1;
      if (pop) st_d.rd_ptr = st_q.rd_ptr + 1'b1;
      if (push && !pop) st_d.count = st_q.count + 1'b1;
      else if (pop && !push) st_d.count = st_q.count - 1'b1;
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(deskew_state_t))
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (flush || lg_valid || pop),
      .d       (st_d),
      .q       (st_q),
      .mismatch(st_mismatch)
  );

  assign head_word   = mem_q[st_q.rd_ptr];
  assign head_valid  = st_q.count != '0;
  assign marker_seen = st_q.marker;
  assign overflow    = st_q.overflow;
  assign mismatch    = |st_mismatch;

endmodule

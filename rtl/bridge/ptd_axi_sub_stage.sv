module ptd_axi_sub_stage
  import ptd_pkg::*;
#(
    parameter int unsigned WORDS = 32,
    parameter int unsigned WIDTH = 2 * CODE_W
) (
    input  logic                                 clk,
    input  ptd_pkg::rst_tree_t                   rst_n,
    // write side
    input  logic                                 push,
    input  logic               [$clog2(WORDS):0] push_ptr,
    input  logic               [      WIDTH-1:0] push_code,
    // output stage
    input  logic                                 pop,
    input  logic                                 flush,
    output logic               [      WIDTH-1:0] head_code_q,
    output logic                                 head_valid_q,
    output logic                                 reg_corrected,
    output logic                                 reg_uncorrectable,
    output logic               [            2:0] reg_mismatch
);

  localparam int unsigned PTR_W = $clog2(WORDS) + 1;
  localparam int unsigned CODE_WORDS = WIDTH / CODE_W;

  typedef struct packed {
    logic [PTR_W-1:0] ptr;
    logic             valid;
  } fetch_t;

  fetch_t fetch_q, fetch_d;
  logic [2:0] fetch_mismatch, queue_mismatch;
  logic fetch_ready, load;
  logic [WIDTH-1:0] fetch_code, fetch_fixed;
  logic [CODE_WORDS-1:0] fetch_single, fetch_double;
  /* verilator lint_off UNUSEDSIGNAL */  // the stage keeps codes, the data only yields the flags
  logic [CODE_WORDS*QWORD_W-1:0] fetch_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // The word at the fetch pointer waits in the queue's read register, which is read one word ahead.
  // It moves into the stage when the stage is empty or popped, so one word per cycle comes out.
  assign fetch_ready = fetch_q.ptr != push_ptr;
  assign load = fetch_ready && (!fetch_q.valid || pop) && !flush;

  always_comb begin
    if (flush) begin
      fetch_d = '0;
    end else begin
      fetch_d.ptr   = fetch_q.ptr + PTR_W'(load);
      fetch_d.valid = load || (fetch_q.valid && !pop);
    end
  end

  ptd_tmr_reg #(
      .WIDTH($bits(fetch_t))
  ) u_fetch (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (fetch_d),
      .q       (fetch_q),
      .mismatch(fetch_mismatch)
  );

  ptd_axi_sub_queue #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (push),
      .push_ptr     (push_ptr),
      .push_code    (push_code),
      .head_move    (load || flush),
      .head_ptr_next(fetch_d.ptr),
      .head_code    (fetch_code),
      .reg_mismatch (queue_mismatch)
  );

  // correction on the way into the stage
  for (genvar q = 0; q < CODE_WORDS; q++) begin : g_check
    ptd_secded_fix u_fix (
        .code  (fetch_code[q*CODE_W+:CODE_W]),
        .fixed (fetch_fixed[q*CODE_W+:CODE_W]),
        .data  (fetch_data[q*QWORD_W+:QWORD_W]),
        .single(fetch_single[q]),
        .double(fetch_double[q])
    );
  end

  always_ff @(posedge clk) begin
    if (load) head_code_q <= fetch_fixed;
  end

  assign head_valid_q = fetch_q.valid;
  assign reg_corrected = load && (|fetch_single);
  assign reg_uncorrectable = load && (|fetch_double);
  assign reg_mismatch = fetch_mismatch | queue_mismatch;

endmodule

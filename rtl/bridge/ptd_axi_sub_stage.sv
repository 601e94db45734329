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

  localparam int unsigned IDX_W = $clog2(WORDS);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned CODE_WORDS = WIDTH / CODE_W;
  localparam int unsigned STAGE_DEPTH = 2;

  typedef struct packed {
    logic [PTR_W-1:0] ptr;
    logic             read_valid;
  } fetch_t;

  fetch_t fetch_q, fetch_d;
  logic [1:0] count_q, count_d;
  logic [2:0] fetch_mismatch, count_mismatch;
  logic read, move, load_head, load_tail;
  logic [WIDTH-1:0] ram_code, ram_fixed, stage_tail_q;
  logic [CODE_WORDS-1:0] ram_single, ram_double;
  /* verilator lint_off UNUSEDSIGNAL */  // the stage keeps codes, the data only yields the flags
  logic [CODE_WORDS*QWORD_W-1:0] ram_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // read and move from flops only
  // The array is read at the fetch pointer and its word waits in the read register until the stage
  // has a free entry, counted without this cycle's pop. The pop then steers only the stage, and two
  // stage entries behind the read register still give one word per cycle.
  assign read = fetch_q.ptr != push_ptr && (!fetch_q.read_valid || count_q < 2'(STAGE_DEPTH)) &&
      !flush;
  assign move = fetch_q.read_valid && count_q < 2'(STAGE_DEPTH) && !flush;

  always_comb begin
    if (flush) begin
      fetch_d = '0;
      count_d = '0;
    end else begin
      fetch_d.ptr        = fetch_q.ptr + PTR_W'(read);
      fetch_d.read_valid = read || (fetch_q.read_valid && !move);
      count_d            = count_q + 2'(move) - 2'(pop);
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

  ptd_tmr_reg #(
      .WIDTH(2)
  ) u_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (count_d),
      .q       (count_q),
      .mismatch(count_mismatch)
  );

  // a word becomes readable the cycle after its write, so no read meets a write of its address
  ptd_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(push_ptr[IDX_W-1:0]),
      .wr_data(push_code),
      .rd_en  (read),
      .rd_addr(fetch_q.ptr[IDX_W-1:0]),
      .rd_data(ram_code)
  );

  // correction on the way into the stage
  for (genvar q = 0; q < CODE_WORDS; q++) begin : g_check
    ptd_secded_fix u_fix (
        .code  (ram_code[q*CODE_W+:CODE_W]),
        .fixed (ram_fixed[q*CODE_W+:CODE_W]),
        .data  (ram_data[q*QWORD_W+:QWORD_W]),
        .single(ram_single[q]),
        .double(ram_double[q])
    );
  end

  // two-entry stage
  assign load_head = pop ? count_q == 2'd2 || move : count_q == 2'd0 && move;
  assign load_tail = move && count_q == 2'd1 && !pop;

  always_ff @(posedge clk) begin
    if (load_head) head_code_q <= count_q == 2'd2 ? stage_tail_q : ram_fixed;
    if (load_tail) stage_tail_q <= ram_fixed;
  end

  assign head_valid_q = count_q != '0;
  assign reg_mismatch = fetch_mismatch | count_mismatch;
  assign reg_corrected = move && (|ram_single);
  assign reg_uncorrectable = move && (|ram_double);

endmodule

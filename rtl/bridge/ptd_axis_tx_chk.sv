module ptd_axis_tx_chk
  import ptd_pkg::*;
#(
    parameter int unsigned DEPTH = INGRESS_DEPTH,
    parameter int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic        [         BEAT_W-1:0] s_axis_tdata,
    input logic        [     BEAT_BYTES-1:0] s_axis_tkeep,
    input logic                              s_axis_tlast,
    input logic                              s_axis_tvalid,
    input logic                              s_axis_tready,
    input txc_offer_t                        br_ta_offer,
    input qword_code_t                       br_pk_flag,
    input logic                              ta_br_grant,
    input logic        [      SEG_LEN_W-1:0] ta_br_grant_len,
    input logic                              pk_br_pop,
    input logic                              fsm_failed,
    input logic                              br_reg_uncorrectable,
    input logic                              br_fsm_loss,
    input logic        [          PTR_W-1:0] write_ptr_q,
    input logic        [          PTR_W-1:0] grant_ptr_q,
    input logic        [          PTR_W-1:0] fetch_ptr_q,
    input logic        [          PTR_W-1:0] pop_ptr_q,
    input logic        [                1:0] stage_count_q,
    input logic                              ram_rd_valid_q,
    input logic                              in_store,
    input logic                              stage_push,
    input beat_code_t                        check_fixed,
    input logic        [QWORDS_PER_BEAT-1:0] check_double
);

  // verilator lint_off SYNCASYNCNET // disable iff samples the asynchronous reset
  logic [PTR_W-1:0] committed;
  logic [PTR_W-1:0] fill;
  logic             tready_seen;

  assign committed = grant_ptr_q - pop_ptr_q;
  assign fill = write_ptr_q - pop_ptr_q;

  // input stream rules
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("ptd_axis_tx: TVALID dropped before TREADY");

  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast}
  ))
  else $error("ptd_axis_tx: input beat changed before TREADY");

  assert property (@(posedge clk) disable iff (!rst_n) fsm_failed |-> !s_axis_tready)
  else $error("ptd_axis_tx: TREADY high while failed");

  // tready is low in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_seen <= 1'b0;
    end else begin
      tready_seen <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !tready_seen |-> !s_axis_tready)
  else $error("ptd_axis_tx: TREADY high in the first cycle after reset");

  // channel port
  assert property (@(posedge clk) disable iff (!rst_n)
      ta_br_grant |-> ta_br_grant_len >= 1 && ta_br_grant_len <= br_ta_offer.held)
  else $error("ptd_axis_tx: grant of %0d beats with %0d held", ta_br_grant_len, br_ta_offer.held);

  assert property (@(posedge clk) disable iff (!rst_n) pk_br_pop |-> committed != '0)
  else $error("ptd_axis_tx: pop with no committed beat");

  assert property (@(posedge clk) disable iff (!rst_n) br_ta_offer.held <= SEG_LEN_W'(MAX_SEG_BEATS))
  else $error("ptd_axis_tx: held above the maximum segment");

  assert property (@(posedge clk) disable iff (!rst_n)
      br_ta_offer.eop_held |-> br_ta_offer.held != '0)
  else $error("ptd_axis_tx: eop offered with nothing held");

  assert property (@(posedge clk) disable iff (!rst_n)
      br_ta_offer.flag_mask == '0 && br_ta_offer.id == '0 && br_ta_offer.kind == KIND_WRITE)
  else $error("ptd_axis_tx: stream offer with flags, id or read kind");

  assert property (@(posedge clk) disable iff (!rst_n)
      !br_ta_offer.eop_held |-> br_ta_offer.last_bytes == '0)
  else $error("ptd_axis_tx: last bytes offered without the packet end");

  assert property (@(posedge clk) disable iff (!rst_n)
      ta_br_grant && br_ta_offer.eop_held && ta_br_grant_len == br_ta_offer.held |=>
      br_ta_offer.sop)
  else $error("ptd_axis_tx: packet after a finished one offered without sop");

  // coded payload
  assert property (@(posedge clk) disable iff (!rst_n) br_pk_flag == '0)
  else $error("ptd_axis_tx: flag qword code not zero");

  assert property (@(posedge clk) disable iff (!rst_n) br_fsm_loss == br_reg_uncorrectable)
  else $error("ptd_axis_tx: uncorrectable ingress word without a loss");

  // a word without a double error enters the stage corrected
  for (genvar q = 0; q < QWORDS_PER_BEAT; q++) begin : g_clean
    assert property (@(posedge clk) disable iff (!rst_n) stage_push && !check_double[q] |->
        check_fixed[q][CODE_W-1:QWORD_W] == ptd_secded_pkg::check_bits(
        check_fixed[q][QWORD_W-1:0]
    ))
    else $error("ptd_axis_tx: qword %0d enters the output stage with a single error", q);
  end

  // buffer invariants
  assert property (@(posedge clk) disable iff (!rst_n) committed != '0 |-> stage_count_q != '0)
  else $error("ptd_axis_tx: committed beat not ready in the output stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      fill <= PTR_W'(DEPTH) && committed <= fill && (fetch_ptr_q - pop_ptr_q) <= fill)
  else $error("ptd_axis_tx: buffer pointers out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(br_ta_offer.held) <= write_ptr_q - grant_ptr_q)
  else $error("ptd_axis_tx: offer holds beats that were not written");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch_ptr_q - pop_ptr_q) == PTR_W'(stage_count_q) + PTR_W'(ram_rd_valid_q))
  else $error("ptd_axis_tx: output stage count lost");

  assert property (@(posedge clk) disable iff (!rst_n) in_store |-> fill < PTR_W'(DEPTH))
  else $error("ptd_axis_tx: write into a full buffer");

  // verilator lint_on SYNCASYNCNET

  // cover points
  logic        s_take;
  logic [15:0] packet_bytes;
  logic [15:0] packet_bytes_q;

  assign s_take = s_axis_tvalid && s_axis_tready;
  assign packet_bytes = packet_bytes_q + 16'($countones(s_axis_tkeep));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_bytes_q <= '0;
    end else if (s_take) begin
      packet_bytes_q <= s_axis_tlast ? '0 : packet_bytes;
    end
  end

  c_packet_below_64 :
  cover property (@(posedge clk) disable iff (!rst_n) s_take && s_axis_tlast && packet_bytes < 16'd64);

  c_packet_64 :
  cover property (@(posedge clk) disable iff (!rst_n) s_take && s_axis_tlast && packet_bytes == 16'd64);

  c_packet_between :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_take && s_axis_tlast && packet_bytes > 16'd64 && packet_bytes < 16'd4096);

  c_packet_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) s_take && s_axis_tlast && packet_bytes == 16'd4096);

  c_stream_in_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);

  c_loss_ingress_word :
  cover property (@(posedge clk) disable iff (!rst_n) br_fsm_loss);

endmodule

bind ptd_axis_tx ptd_axis_tx_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk                 (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n               (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .s_axis_tdata        (s_axis_tdata),
    .s_axis_tkeep        (s_axis_tkeep),
    .s_axis_tlast        (s_axis_tlast),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .br_ta_offer         (br_ta_offer),
    .br_pk_flag          (br_pk_beat.flag),
    .ta_br_grant         (ta_br_grant),
    .ta_br_grant_len     (ta_br_grant_len),
    .pk_br_pop           (pk_br_pop),
    .fsm_failed          (fsm_failed),
    .br_reg_uncorrectable(br_reg_uncorrectable),
    .br_fsm_loss         (br_fsm_loss),
    .write_ptr_q         (pointer_q.write),
    .grant_ptr_q         (pointer_q.grant),
    .fetch_ptr_q         (fetch_q.fetch),
    .pop_ptr_q           (pointer_q.pop),
    .stage_count_q       (fetch_q.stage_count),
    .ram_rd_valid_q      (fetch_q.read_valid),
    .in_store            (in_store),
    .stage_push          (stage_push),
    .check_fixed         (check_fixed),
    .check_double        (check_double)
);

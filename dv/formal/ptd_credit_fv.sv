module ptd_credit_fv
  import ptd_pkg::*;
  import ptd_formal_pkg::*;
#(
    parameter bit STREAM = 1'b1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     fsm_cut,
    input logic                                     fsm_link_up,
    // bridge offers and packer
    input txc_offer_t [   NUM_VC-1:0]               br_ta_offer,
    input logic                                     pk_ta_ready,
    input logic       [SEG_LEN_W-1:0]               reg_ta_max_seg,
    // link and channel choices
    input logic                                     deliver_beat,
    input rx_entry_t                                up_vb_entry,
    input logic                                     br_vb_ready,
    input logic                                     header_sent,
    input logic                                     header_lost,
    input logic                                     header_arrives,
    input logic       [   NUM_VC-1:0][CREDIT_W-1:0] other_freed
);

  localparam int unsigned HELD_W = RX_PTR_W + 2;
  localparam int unsigned FLIGHT_W = CREDIT_W + 2;
  // a stream buffer keeps one entry for the abort marker of a cut
  localparam int unsigned WRITE_ROOM = STREAM ? RX_DEPTH - 1 : RX_DEPTH;

  reset_t                                  dut_rst_n;
  logic                                    started_q = 1'b0;

  logic      [  NUM_VC-1:0]                ta_br_grant;
  logic      [  NUM_VC-1:0][SEG_LEN_W-1:0] ta_br_grant_len;
  seg_desc_t                               ta_pk_desc;
  logic                                    ta_pk_valid;
  logic                                    ta_reg_mismatch;
  logic                                    rr_ta_credit_valid;
  logic      [    VC_W-1:0]                rr_ta_credit_vc;
  logic      [CREDIT_W-1:0]                rr_ta_credit_count;

  logic      [  NUM_VC-1:0][ CREDIT_W-1:0] vb_up_freed;
  logic      [    VC_W-1:0]                cr_rt_vc;
  logic      [CREDIT_W-1:0]                cr_rt_count;
  logic                                    cr_reg_mismatch;

  logic                                    up_vb_write;
  logic      [CREDIT_W-1:0]                freed;
  rx_entry_t                               vb_br_entry;
  logic                                    vb_br_valid;
  logic                                    vb_fsm_loss;
  logic                                    vb_reg_corrected;
  logic                                    vb_reg_uncorrectable;
  logic                                    vb_reg_mismatch;

  // beats granted on channel 0 and not yet written, and entries held by its buffer
  logic      [FLIGHT_W-1:0]                flight_q;
  logic      [FLIGHT_W-1:0]                granted;
  logic                                    written;
  logic                                    popped;
  logic      [  HELD_W-1:0]                buffer_held;

  // credit distances from the consumed count of channel 0
  logic      [CREDIT_W-1:0]                to_freed;
  logic      [CREDIT_W-1:0]                to_reported;
  logic      [CREDIT_W-1:0]                to_header;
  logic      [FLIGHT_W-1:0]                room;

  // header in the reverse channel, newest only
  logic                                    header_valid_q;
  logic      [    VC_W-1:0]                header_vc_q;
  logic      [CREDIT_W-1:0]                header_count_q;

  assign dut_rst_n = reset_of(rst_n);

  // start from reset, and the link cuts with its reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (!rst_n) assume (!fsm_link_up);
  end

  // transmitter
  ptd_tx_arbiter u_arbiter (
      .clk               (clk),
      .rst_n             (dut_rst_n),
      .br_ta_offer       (br_ta_offer),
      .ta_br_grant       (ta_br_grant),
      .ta_br_grant_len   (ta_br_grant_len),
      .rr_ta_credit_valid(rr_ta_credit_valid),
      .rr_ta_credit_vc   (rr_ta_credit_vc),
      .rr_ta_credit_count(rr_ta_credit_count),
      .ta_pk_desc        (ta_pk_desc),
      .ta_pk_valid       (ta_pk_valid),
      .pk_ta_ready       (pk_ta_ready),
      .fsm_cut           (fsm_cut),
      .reg_ta_max_seg    (reg_ta_max_seg),
      .ta_reg_mismatch   (ta_reg_mismatch)
  );

  // the link delivers every granted beat once, in order, and loses those in flight at a cut
  assign granted = ta_br_grant[0] ? FLIGHT_W'(ta_br_grant_len[0]) : '0;
  assign up_vb_write = deliver_beat && (flight_q != '0) && !fsm_cut;
  assign written = up_vb_write;

  always_ff @(posedge clk) begin
    if (!rst_n || fsm_cut) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + granted - FLIGHT_W'(written);
    end
  end

  // receive buffer of channel 0
  ptd_rx_vc_buffer #(
      .STREAM(STREAM)
  ) u_buffer (
      .clk                 (clk),
      .rst_n               (dut_rst_n),
      .up_vb_write         (up_vb_write),
      .up_vb_entry         (up_vb_entry),
      .vb_up_freed         (freed),
      .vb_br_entry         (vb_br_entry),
      .vb_br_valid         (vb_br_valid),
      .br_vb_ready         (br_vb_ready),
      .fsm_cut             (fsm_cut),
      .vb_fsm_loss         (vb_fsm_loss),
      .vb_reg_corrected    (vb_reg_corrected),
      .vb_reg_uncorrectable(vb_reg_uncorrectable),
      .vb_reg_mismatch     (vb_reg_mismatch)
  );

  assign popped = vb_br_valid && br_vb_ready;
  assign buffer_held = HELD_W'(u_buffer.ram_count) + HELD_W'(u_buffer.inflight_q) +
      HELD_W'(u_buffer.out_count_q);

  // receiver credit report, the other channels free at any rate
  always_comb begin
    vb_up_freed    = other_freed;
    vb_up_freed[0] = freed;
  end

  ptd_credit_report u_report (
      .clk            (clk),
      .rst_n          (dut_rst_n),
      .vb_up_freed    (vb_up_freed),
      .cr_rt_vc       (cr_rt_vc),
      .cr_rt_count    (cr_rt_count),
      .rt_cr_sent     (header_sent),
      .fsm_cut        (fsm_cut),
      .fsm_link_up    (fsm_link_up),
      .cr_reg_mismatch(cr_reg_mismatch)
  );

  // Headers go back in order. A newer header replaces one not yet delivered, which stands for
  // flits lost or failed on the way, and a cut empties the channel.
  always_ff @(posedge clk) begin
    if (!rst_n || fsm_cut) begin
      header_valid_q <= 1'b0;
    end else if (header_sent) begin
      header_valid_q <= !header_lost;
      header_vc_q    <= cr_rt_vc;
      header_count_q <= cr_rt_count;
    end else if (header_arrives) begin
      header_valid_q <= 1'b0;
    end
  end

  assign rr_ta_credit_valid = header_valid_q && header_arrives && !header_sent && !fsm_cut;
  assign rr_ta_credit_vc = header_vc_q;
  assign rr_ta_credit_count = header_count_q;

  // The freed count runs ahead of the consumed count by the free room. The reported count lies
  // between the two, and a count on its way back lies between the reported and the freed count.
  assign to_freed = freed - u_arbiter.consumed_q[0];
  assign to_reported = u_arbiter.reported_q[0] - u_arbiter.consumed_q[0];
  assign to_header = header_count_q - u_arbiter.consumed_q[0];
  assign room = FLIGHT_W'(WRITE_ROOM) - FLIGHT_W'(buffer_held) - flight_q +
      FLIGHT_W'(u_buffer.withhold_q);

  always_comb begin
    if (started_q && rst_n) begin
      a_room : assert (FLIGHT_W'(to_freed) == room);
      a_room_limit :
      assert ((flight_q <= FLIGHT_W'(RX_DEPTH)) &&
                             (flight_q + FLIGHT_W'(buffer_held) <=
                              FLIGHT_W'(WRITE_ROOM) + FLIGHT_W'(u_buffer.withhold_q)));
      a_reported_between : assert (to_reported <= to_freed);
      a_header_between :
      assert (!header_valid_q || (header_vc_q != '0) ||
                                 ((to_reported <= to_header) && (to_header <= to_freed)));
      a_withhold :
      assert (!u_buffer.withhold_q ||
                           (STREAM && (buffer_held == HELD_W'(RX_DEPTH)) && (flight_q == '0) &&
                            !u_buffer.open_q));
      a_out_count : assert (u_buffer.out_count_q <= 2'd2);
    end
  end

  // credit rule
  always_comb begin
    if (started_q && rst_n) begin
      a_credit_positive : assert (u_arbiter.available[0] <= CREDIT_W'(RX_DEPTH));
      a_no_overflow : assert (!up_vb_write || (buffer_held < HELD_W'(WRITE_ROOM)));
      a_buffer_held : assert (buffer_held <= HELD_W'(RX_DEPTH));
      a_ram_count : assert (u_buffer.ram_count <= (RX_PTR_W + 1)'(RX_DEPTH));
    end
  end

  // grants, writes, releases, cuts and spent credit are reached
  always_comb begin
    if (started_q && rst_n) begin
      c_grant : cover (ta_br_grant[0]);
      c_credit : cover (rr_ta_credit_valid && (rr_ta_credit_vc == '0));
      c_write_pop : cover (up_vb_write && popped);
      c_exhausted : cover ((to_reported == '0) && (u_arbiter.consumed_q[0] != '0));
      c_cut_held : cover (fsm_cut && (buffer_held != '0));
    end
  end

endmodule

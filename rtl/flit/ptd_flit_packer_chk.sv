module ptd_flit_packer_chk
  import ptd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [  SEG_LEN_W-1:0] ta_pk_len,
    input logic                   ta_pk_valid,
    input logic                   pk_ta_ready,
    input logic [     NUM_VC-1:0] pk_br_pop,
    input logic                   pk_rt_avail,
    input logic                   rt_pk_take,
    input logic [FLIT_BEAT_W-1:0] rt_pk_beat_idx,
    input logic                   fsm_cut,
    input logic [BEAT_CODE_W-1:0] pk_rt_payload,
    input logic [            3:0] count_q,
    input logic [            3:0] take_qwords,
    input logic [  SEG_LEN_W-1:0] beats_left_q,
    input logic                   pad_q
);

  // verilator lint_off SYNCASYNCNET // disable iff samples the asynchronous reset

  pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pk_br_pop))
  else $error("packer: more than one pop in a cycle");

  flit_start_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_pk_take && rt_pk_beat_idx == '0 |-> pk_rt_avail)
  else $error("packer: DATA flit started without payload available");

  // beats of a flit are taken in order, stalls allowed
  logic [FLIT_BEAT_W-1:0] next_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat_q <= '0;
    end else if (fsm_cut) begin
      next_beat_q <= '0;
    end else if (rt_pk_take) begin
      next_beat_q <= rt_pk_beat_idx + FLIT_BEAT_W'(1);
    end
  end

  flit_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) rt_pk_take && !fsm_cut |-> rt_pk_beat_idx == next_beat_q)
  else $error("packer: flit beats taken out of order");

  residue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 4'd14)
  else $error("packer: residue overflow");

  // padding only once the segment has been popped whole
  pad_only_after_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_pk_take && !pad_q && count_q < take_qwords |-> beats_left_q == '0)
  else $error("packer: payload ran short inside a segment");

  // once a flit is padded, the rest of it is zero
  logic padding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      padding_q <= 1'b0;
    end else if (fsm_cut) begin
      padding_q <= 1'b0;
    end else if (rt_pk_take) begin
      padding_q <= rt_pk_beat_idx != FLIT_BEAT_W'(BEATS_PER_FLIT - 1) && (padding_q || count_q < take_qwords);
    end
  end

  pad_to_flit_end :
  assert property (@(posedge clk) disable iff (!rst_n) rt_pk_take && padding_q |-> pk_rt_payload == '0)
  else $error("packer: segment started after padding in the same flit");

  desc_taken_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    ta_pk_valid && pk_ta_ready |-> ta_pk_len != '0)
  else $error("packer: descriptor of zero length");

endmodule

bind ptd_flit_packer ptd_flit_packer_chk u_chk (
    .clk           (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n         (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .ta_pk_len     (ta_pk_desc.len),
    .ta_pk_valid   (ta_pk_valid),
    .pk_ta_ready   (pk_ta_ready),
    .pk_br_pop     (pk_br_pop),
    .pk_rt_avail   (pk_rt_avail),
    .rt_pk_take    (rt_pk_take),
    .rt_pk_beat_idx(rt_pk_beat_idx),
    .fsm_cut       (fsm_cut),
    .pk_rt_payload (pk_rt_payload),
    .count_q       (count_q),
    .take_qwords   (take_qwords),
    .beats_left_q  (beats_left_q),
    .pad_q         (pad_q)
);

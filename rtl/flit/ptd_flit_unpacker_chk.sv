module ptd_flit_unpacker_chk
  import ptd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rr_up_valid,
    input logic [    FLIT_BEAT_W-1:0] rr_up_beat_idx,
    input logic [         NUM_VC-1:0] up_vb_write,
    input logic                       fsm_cut,
    input logic                       up_fsm_loss,
    input logic [                1:0] complete_count,
    input logic                       header_bad,
    input logic [    FLIT_BEAT_W-1:0] in_beat_idx_q,
    input logic [QWORDS_PER_BEAT-1:0] lane_open,
    input logic [QWORDS_PER_BEAT-1:0] lane_header,
    input logic                       halt_d,
    input logic                       halt_q,
    input logic [QWORDS_PER_BEAT-1:0] lane_flag,
    input logic [      SEG_LEN_W-1:0] seg_len,
    input logic [      SEG_LEN_W-1:0] beats_left_q,
    input logic [           VC_W-1:0] seg_vc,
    input logic                       seg_kind
);

  // verilator lint_off SYNCASYNCNET // disable iff samples the asynchronous reset
  // design review case R7
  one_entry_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) complete_count <= 2'd1 && $onehot0(
      up_vb_write
  ))
  else $error("unpacker: more than one entry completed in a cycle");

  no_write_at_cut :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_cut |-> up_vb_write == '0)
  else $error("unpacker: entry written in the cut cycle");

  // an entry completed before the bad header may still be written in the first cycle of the request
  no_write_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n) up_fsm_loss |=> up_vb_write == '0)
  else $error("unpacker: entry written after an uncorrectable header");

  loss_until_cut :
  assert property (@(posedge clk) disable iff (!rst_n) up_fsm_loss && !fsm_cut |=> up_fsm_loss)
  else $error("unpacker: loss request dropped before the cut");

  header_length :
  assert property (@(posedge clk) disable iff (!rst_n) !header_bad)
  else $error("unpacker: segment header with length outside 1..8");

  logic [FLIT_BEAT_W-1:0] next_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_idx_q <= '0;
    end else if (fsm_cut) begin
      next_idx_q <= '0;
    end else if (rr_up_valid) begin
      next_idx_q <= rr_up_beat_idx + FLIT_BEAT_W'(1);
    end
  end

  beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) rr_up_valid && !fsm_cut |-> rr_up_beat_idx == next_idx_q)
  else $error("unpacker: payload beats out of order");


  // cover points
  c_loss_header :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(up_fsm_loss));

  // beat of the decode stage, whose last qword is the flit header
  logic [FLIT_BEAT_W-1:0] decode_beat_q;
  logic [  SEG_LEN_W-1:0] flag_beat;
  logic                   flag_write;
  logic                   flag_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_beat_q <= '0;
    end else begin
      decode_beat_q <= in_beat_idx_q;
    end
  end

  // A header that stops the parser is the last header of its beat and is not padding.
  logic [QWORDS_PER_BEAT-1:0] lane_padding;

  always_comb begin
    logic stopped;
    lane_padding = lane_header & ~lane_open;
    stopped = !(halt_d && !halt_q);
    for (int lane = QWORDS_PER_BEAT - 1; lane >= 0; lane--) begin
      if (!stopped && lane_header[lane]) begin
        lane_padding[lane] = 1'b0;
        stopped = 1'b1;
      end
    end
  end

  // flag qwords by the position of their beat in the segment, counted from 1
  assign flag_beat  = seg_len - beats_left_q + SEG_LEN_W'(1);
  assign flag_write = |lane_flag && seg_vc == VC_W'(0) && !seg_kind;
  assign flag_read  = |lane_flag && seg_vc == VC_W'(1) && seg_kind;

  c_header_pos_0 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_open[0]);

  c_header_pos_1 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_open[1]);

  c_header_pos_2 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_open[2]);

  c_header_pos_3 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_open[3]);

  c_header_pos_4 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_open[0]);

  c_header_pos_5 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_open[1]);

  c_header_pos_6 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_open[2]);

  c_header_pos_7 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_open[3]);

  c_header_pos_8 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_open[0]);

  c_header_pos_9 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_open[1]);

  c_header_pos_10 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_open[2]);

  c_header_pos_11 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_open[3]);

  c_header_pos_12 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(3) && lane_open[0]);

  c_header_pos_13 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(3) && lane_open[1]);

  c_header_pos_14 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(3) && lane_open[2]);

  c_padding_pos_0 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_padding[0]);

  c_padding_pos_1 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_padding[1]);

  c_padding_pos_2 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_padding[2]);

  c_padding_pos_3 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(0) && lane_padding[3]);

  c_padding_pos_4 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_padding[0]);

  c_padding_pos_5 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_padding[1]);

  c_padding_pos_6 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_padding[2]);

  c_padding_pos_7 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(1) && lane_padding[3]);

  c_padding_pos_8 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_padding[0]);

  c_padding_pos_9 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_padding[1]);

  c_padding_pos_10 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_padding[2]);

  c_padding_pos_11 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(2) && lane_padding[3]);

  c_padding_pos_12 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(3) && lane_padding[0]);

  c_padding_pos_13 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(3) && lane_padding[1]);

  c_padding_pos_14 :
  cover property (@(posedge clk) disable iff (!rst_n) decode_beat_q == FLIT_BEAT_W'(3) && lane_padding[2]);

  c_flag_write_beat_1 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(1));

  c_flag_write_beat_2 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(2));

  c_flag_write_beat_3 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(3));

  c_flag_write_beat_4 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(4));

  c_flag_write_beat_5 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(5));

  c_flag_write_beat_6 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(6));

  c_flag_write_beat_7 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(7));

  c_flag_write_beat_8 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_write && flag_beat == SEG_LEN_W'(8));

  c_flag_read_beat_1 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(1));

  c_flag_read_beat_2 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(2));

  c_flag_read_beat_3 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(3));

  c_flag_read_beat_4 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(4));

  c_flag_read_beat_5 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(5));

  c_flag_read_beat_6 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(6));

  c_flag_read_beat_7 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(7));

  c_flag_read_beat_8 :
  cover property (@(posedge clk) disable iff (!rst_n) flag_read && flag_beat == SEG_LEN_W'(8));

endmodule

bind ptd_flit_unpacker ptd_flit_unpacker_chk u_chk (
    .clk           (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n         (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .rr_up_valid   (rr_up_valid),
    .rr_up_beat_idx(rr_up_beat_idx),
    .up_vb_write   (up_vb_write),
    .fsm_cut       (fsm_cut),
    .up_fsm_loss   (up_fsm_loss),
    .complete_count(complete_count),
    .header_bad    (header_bad),
    .in_beat_idx_q (in_beat_idx_q),
    .lane_open     (lane_open),
    .lane_header   (lane_header),
    .halt_d        (halt_d),
    .halt_q        (halt_q),
    .lane_flag     (lane_flag),
    .seg_len       (seg_q.len),
    .beats_left_q  (beats_left_q),
    .seg_vc        (seg_q.vc),
    .seg_kind      (seg_q.kind)
);

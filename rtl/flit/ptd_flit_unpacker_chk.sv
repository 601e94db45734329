module ptd_flit_unpacker_chk
  import ptd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rr_up_valid,
    input logic [FLIT_BEAT_W-1:0] rr_up_beat_idx,
    input logic [     NUM_VC-1:0] up_vb_write,
    input logic                   fsm_cut,
    input logic                   up_fsm_loss,
    input logic [            1:0] complete_count,
    input logic                   header_bad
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
    .header_bad    (header_bad)
);

module ptd_rx_vc_buffer_chk
  import ptd_pkg::*;
#(
    parameter bit STREAM = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     up_vb_write,
    input rx_entry_t                vb_br_entry,
    input logic                     vb_br_valid,
    input logic                     br_vb_ready,
    input logic                     fsm_cut,
    input logic                     vb_fsm_loss,
    input logic      [  RX_PTR_W:0] ram_count,
    input logic                     inflight_q,
    input logic      [         1:0] out_count_q,
    input logic                     issue,
    input logic                     marker,
    input logic                     ram_wr_en,
    input logic      [RX_PTR_W-1:0] wr_addr,
    input logic      [RX_PTR_W-1:0] rd_addr,
    input rx_entry_t                rd_entry
);

  function automatic logic clean(qword_code_t code);
    return code[CODE_W-1:QWORD_W] == ptd_secded_pkg::check_bits(code[QWORD_W-1:0]);
  endfunction

  function automatic logic clean_data(beat_code_t data);
    logic all_clean;
    all_clean = 1'b1;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) all_clean &= clean(data[q]);
    return all_clean;
  endfunction

  // verilator lint_off SYNCASYNCNET // disable iff samples the asynchronous reset
  logic [RX_PTR_W+1:0] held;
  assign held = (RX_PTR_W + 2)'(ram_count) + (RX_PTR_W + 2)'(inflight_q) + (RX_PTR_W + 2)'(out_count_q);

  // a stream buffer keeps its reserve entry free for the abort marker
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_vb_write |-> held < (RX_PTR_W + 2)'(STREAM ? RX_DEPTH - 1 : RX_DEPTH))
  else $error("rx buffer: write beyond the advertised space");

  marker_fits :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> ram_count < (RX_PTR_W + 1)'(RX_DEPTH))
  else $error("rx buffer: no room for the abort marker");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ram_count != '0)
  else $error("rx buffer: read of an empty buffer");

  held_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    held <= (RX_PTR_W + 2)'(RX_DEPTH) && out_count_q <= 2'd2)
  else $error("rx buffer: occupancy out of range");

  // the macros return undefined data for a word read and written in one cycle
  no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n) issue && ram_wr_en |-> rd_addr != wr_addr)
  else $error("rx buffer: read of the word written in the same cycle");

  no_write_at_cut :
  assert property (@(posedge clk) disable iff (!rst_n) !(up_vb_write && fsm_cut))
  else $error("rx buffer: write in the cut cycle");

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    vb_br_valid && !br_vb_ready && !(fsm_cut && !STREAM) |=> vb_br_valid && $stable(
      vb_br_entry
  ))
  else $error("rx buffer: entry changed or dropped while not taken");

  // words without a double error enter the output stage corrected
  logic entry_data_clean;
  logic entry_tag_clean;
  assign entry_data_clean = clean_data(rd_entry.data) && clean(rd_entry.flag);
  assign entry_tag_clean  = clean({rd_entry.tag.check, QWORD_W'(rd_entry.tag.tag)});

  stage_data_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_q && !rd_entry.data_bad |-> entry_data_clean)
  else $error("rx buffer: data or flag enters the output stage with a single error");

  stage_tag_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_q && !rd_entry.tag_bad |-> entry_tag_clean)
  else $error("rx buffer: tag enters the output stage with a single error");

  // bad entries of a memory-mapped buffer stay at the head until the cut
  no_bad_entry_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    vb_br_valid && !STREAM |-> !vb_br_entry.data_bad && !vb_br_entry.tag_bad)
  else $error("rx buffer: uncorrectable entry presented to a memory-mapped bridge");

  loss_held_to_cut :
  assert property (@(posedge clk) disable iff (!rst_n) vb_fsm_loss && !fsm_cut |=> vb_fsm_loss)
  else $error("rx buffer: loss request dropped before the cut");

  no_stream_loss :
  assert property (@(posedge clk) disable iff (!rst_n) STREAM |-> !vb_fsm_loss)
  else $error("rx buffer: loss request from a stream buffer");


  // cover points
  if (STREAM) begin : g_stream_cover
    c_stream_full_at_cut :
    cover property (@(posedge clk) disable iff (!rst_n) fsm_cut && held == (RX_PTR_W + 2)'(RX_DEPTH - 1));

    c_stream_cut_empty :
    cover property (@(posedge clk) disable iff (!rst_n) fsm_cut && held == '0);
  end else begin : g_memory_cover
    c_loss_receive_word :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(vb_fsm_loss));
  end

endmodule

bind ptd_rx_vc_buffer ptd_rx_vc_buffer_chk #(
    .STREAM(STREAM)
) u_chk (
    .clk        (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n      (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .up_vb_write(up_vb_write),
    .vb_br_entry(vb_br_entry),
    .vb_br_valid(vb_br_valid),
    .br_vb_ready(br_vb_ready),
    .fsm_cut    (fsm_cut),
    .vb_fsm_loss(vb_fsm_loss),
    .ram_count  (ram_count),
    .inflight_q (inflight_q),
    .out_count_q(out_count_q),
    .issue      (issue),
    .marker     (marker),
    .ram_wr_en  (ram_wr_en),
    .wr_addr    (wr_ptr_q[RX_PTR_W-1:0]),
    .rd_addr    (rd_ptr_q[RX_PTR_W-1:0]),
    .rd_entry   (rd_entry)
);

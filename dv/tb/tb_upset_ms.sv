module tb_upset_ms;
  localparam int Streams = 2;
  localparam bit HasAxi = 1'b1;

  `include "tb_upset_top.svh"

  `TB_UPSET_STREAM(0)
  `TB_UPSET_STREAM(1)

  for (genvar d = 0; d < 2; d++) begin : g_axi
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
    always @(upset_go) begin
      if (upset_die == d && upset_unit == UnitAxiSub)
        case (upset_index)
          0: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_aw_ptr, upset_copy, upset_bit)
          1: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_ar_ptr, upset_copy, upset_bit)
          2: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_aw_ctrl, upset_copy, upset_bit)
          3: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_ar_id, upset_copy, upset_bit)
          4: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_w_state, upset_copy, upset_bit)
          5: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_w_side, upset_copy, upset_bit)
          6: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_burst_count, upset_copy, upset_bit)
          7: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_seg_mem, upset_copy, upset_bit)
          8: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_seg_state, upset_copy, upset_bit)
          9: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_req.u_open_state, upset_copy, upset_bit)
          10: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_in_state, upset_copy, upset_bit)
          11: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_seq, upset_copy, upset_bit)
          12: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_blocked, upset_copy, upset_bit)
          13: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_r_held, upset_copy, upset_bit)
          14: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_r_port, upset_copy, upset_bit)
          15: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_b_port, upset_copy, upset_bit)
          16:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_total, upset_copy, upset_bit)
          17:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_count, upset_copy, upset_bit)
          18:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_doomed, upset_copy, upset_bit)
          19:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_slot_busy, upset_copy,
                    upset_bit)
          20:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_slot_next, upset_copy,
                    upset_bit)
          21:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_slot_info, upset_copy,
                    upset_bit)
          22: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_head, upset_copy, upset_bit)
          23: `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_read_tracker.u_tail, upset_copy, upset_bit)
          24:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_total, upset_copy, upset_bit)
          25:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_count, upset_copy, upset_bit)
          26:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_doomed, upset_copy, upset_bit)
          27:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_slot_busy, upset_copy,
                    upset_bit)
          28:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_slot_next, upset_copy,
                    upset_bit)
          29:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_slot_info, upset_copy,
                    upset_bit)
          30:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_head, upset_copy, upset_bit)
          default:
          `TB_UPSET(g_die[d].u_dut.u_axi_sub.u_rsp.u_write_tracker.u_tail, upset_copy, upset_bit)
        endcase
      else if (upset_die == d && upset_unit == UnitAxiMgr)
        case (upset_index)
          0: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_req.u_in_wr, upset_copy, upset_bit)
          1: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_req.u_in_rd, upset_copy, upset_bit)
          2: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_req.u_in_ready, upset_copy, upset_bit)
          3: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_ar_valid, upset_copy, upset_bit)
          4: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_aw_valid, upset_copy, upset_bit)
          5: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_w_port, upset_copy, upset_bit)
          6: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_w_open, upset_copy, upset_bit)
          7: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_w_left, upset_copy, upset_bit)
          8: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_filler, upset_copy, upset_bit)
          9: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_rsp_port, upset_copy, upset_bit)
          10: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_read_total, upset_copy, upset_bit)
          11: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_write_total, upset_copy, upset_bit)
          12: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_write_orphan_total, upset_copy, upset_bit)
          13: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_read_track, upset_copy, upset_bit)
          14: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_write_track, upset_copy, upset_bit)
          15: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_rsp.u_queue, upset_copy, upset_bit)
          default: `TB_UPSET(g_die[d].u_dut.u_axi_mgr.u_rsp.u_packet, upset_copy, upset_bit)
        endcase
    end
  end

endmodule

bind tb_top_ms tb_upset_ms u_upset ();

module tb_upset_ms (
    input  logic [1:0]      clk,
    output logic [1:0][3:0] link_state,
    output logic [1:0]      copies_agree
);

  `include "tb_upset_top.svh"

  `TB_UPSET_STREAM(0)
  `TB_UPSET_STREAM(1)

  for (genvar d = 0; d < 2; d++) begin : g_axi
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
    `TB_UPSET_SITE(UnitAxiSub, 0, u_axi_sub.u_req.u_aw_ptr)
    `TB_UPSET_SITE(UnitAxiSub, 1, u_axi_sub.u_req.u_ar_ptr)
    `TB_UPSET_SITE(UnitAxiSub, 2, u_axi_sub.u_req.u_aw_ctrl)
    `TB_UPSET_SITE(UnitAxiSub, 3, u_axi_sub.u_req.u_ar_id)
    `TB_UPSET_SITE(UnitAxiSub, 4, u_axi_sub.u_req.u_write_head)
    `TB_UPSET_SITE(UnitAxiSub, 5, u_axi_sub.u_req.u_read_head)
    `TB_UPSET_SITE(UnitAxiSub, 6, u_axi_sub.u_req.u_aw_queue.u_fetch)
    `TB_UPSET_SITE(UnitAxiSub, 7, u_axi_sub.u_req.u_aw_queue.u_count)
    `TB_UPSET_SITE(UnitAxiSub, 8, u_axi_sub.u_req.u_ar_queue.u_fetch)
    `TB_UPSET_SITE(UnitAxiSub, 9, u_axi_sub.u_req.u_ar_queue.u_count)
    `TB_UPSET_SITE(UnitAxiSub, 10, u_axi_sub.u_req.u_w_state)
    `TB_UPSET_SITE(UnitAxiSub, 11, u_axi_sub.u_req.u_w_side)
    `TB_UPSET_SITE(UnitAxiSub, 12, u_axi_sub.u_req.u_w_queue.u_fetch)
    `TB_UPSET_SITE(UnitAxiSub, 13, u_axi_sub.u_req.u_w_queue.u_count)
    `TB_UPSET_SITE(UnitAxiSub, 14, u_axi_sub.u_req.u_burst_count)
    `TB_UPSET_SITE(UnitAxiSub, 15, u_axi_sub.u_req.u_seg_mem)
    `TB_UPSET_SITE(UnitAxiSub, 16, u_axi_sub.u_req.u_open_state)
    `TB_UPSET_SITE(UnitAxiSub, 17, u_axi_sub.u_req.u_seg_state)

    `TB_UPSET_SITE(UnitAxiSub, 18, u_axi_sub.u_rsp.u_in_state)
    `TB_UPSET_SITE(UnitAxiSub, 19, u_axi_sub.u_rsp.u_in_meta)
    `TB_UPSET_SITE(UnitAxiSub, 20, u_axi_sub.u_rsp.u_in_queue.u_bypass)
    `TB_UPSET_SITE(UnitAxiSub, 21, u_axi_sub.u_rsp.u_write_seq)
    `TB_UPSET_SITE(UnitAxiSub, 22, u_axi_sub.u_rsp.u_write_blocked)
    `TB_UPSET_SITE(UnitAxiSub, 23, u_axi_sub.u_rsp.u_r_held)
    `TB_UPSET_SITE(UnitAxiSub, 24, u_axi_sub.u_rsp.u_r_port)
    `TB_UPSET_SITE(UnitAxiSub, 25, u_axi_sub.u_rsp.u_b_port)

    `TB_UPSET_SITE(UnitAxiSub, 26, u_axi_sub.u_rsp.u_read_tracker.u_drain)
    `TB_UPSET_SITE(UnitAxiSub, 27, u_axi_sub.u_rsp.u_read_tracker.u_count)
    `TB_UPSET_SITE(UnitAxiSub, 28, u_axi_sub.u_rsp.u_read_tracker.u_doomed)
    `TB_UPSET_SITE(UnitAxiSub, 29, u_axi_sub.u_rsp.u_read_tracker.u_total)
    `TB_UPSET_SITE(UnitAxiSub, 30, u_axi_sub.u_rsp.u_read_tracker.u_slot_busy)
    `TB_UPSET_SITE(UnitAxiSub, 31, u_axi_sub.u_rsp.u_read_tracker.u_slot_next)
    `TB_UPSET_SITE(UnitAxiSub, 32, u_axi_sub.u_rsp.u_read_tracker.u_slot_info)
    `TB_UPSET_SITE(UnitAxiSub, 33, u_axi_sub.u_rsp.u_read_tracker.u_head)
    `TB_UPSET_SITE(UnitAxiSub, 34, u_axi_sub.u_rsp.u_read_tracker.u_tail)

    `TB_UPSET_SITE(UnitAxiSub, 35, u_axi_sub.u_rsp.u_write_tracker.u_drain)
    `TB_UPSET_SITE(UnitAxiSub, 36, u_axi_sub.u_rsp.u_write_tracker.u_count)
    `TB_UPSET_SITE(UnitAxiSub, 37, u_axi_sub.u_rsp.u_write_tracker.u_doomed)
    `TB_UPSET_SITE(UnitAxiSub, 38, u_axi_sub.u_rsp.u_write_tracker.u_total)
    `TB_UPSET_SITE(UnitAxiSub, 39, u_axi_sub.u_rsp.u_write_tracker.u_slot_busy)
    `TB_UPSET_SITE(UnitAxiSub, 40, u_axi_sub.u_rsp.u_write_tracker.u_slot_next)
    `TB_UPSET_SITE(UnitAxiSub, 41, u_axi_sub.u_rsp.u_write_tracker.u_slot_info)
    `TB_UPSET_SITE(UnitAxiSub, 42, u_axi_sub.u_rsp.u_write_tracker.u_head)
    `TB_UPSET_SITE(UnitAxiSub, 43, u_axi_sub.u_rsp.u_write_tracker.u_tail)

    `TB_UPSET_SITE(UnitAxiSub, 44, u_axi_sub.u_loss)
    `TB_UPSET_SITE(UnitAxiSub, 45, u_axi_sub.u_req.u_offer)

    `TB_UPSET_SITE(UnitAxiMgr, 0, u_axi_mgr.u_req.u_in_wr)
    `TB_UPSET_SITE(UnitAxiMgr, 1, u_axi_mgr.u_req.u_in_rd)
    `TB_UPSET_SITE(UnitAxiMgr, 2, u_axi_mgr.u_req.u_in_ready)
    `TB_UPSET_SITE(UnitAxiMgr, 3, u_axi_mgr.u_req.u_in_meta)
    `TB_UPSET_SITE(UnitAxiMgr, 4, u_axi_mgr.u_req.u_in_bypass)

    `TB_UPSET_SITE(UnitAxiMgr, 5, u_axi_mgr.u_ar_valid)
    `TB_UPSET_SITE(UnitAxiMgr, 6, u_axi_mgr.u_ar_id)
    `TB_UPSET_SITE(UnitAxiMgr, 7, u_axi_mgr.u_aw_valid)
    `TB_UPSET_SITE(UnitAxiMgr, 8, u_axi_mgr.u_aw_id)
    `TB_UPSET_SITE(UnitAxiMgr, 9, u_axi_mgr.u_w_port)
    `TB_UPSET_SITE(UnitAxiMgr, 10, u_axi_mgr.u_w_open)
    `TB_UPSET_SITE(UnitAxiMgr, 11, u_axi_mgr.u_w_left)
    `TB_UPSET_SITE(UnitAxiMgr, 12, u_axi_mgr.u_filler)
    `TB_UPSET_SITE(UnitAxiMgr, 13, u_axi_mgr.u_rsp_port)

    `TB_UPSET_SITE(UnitAxiMgr, 14, u_axi_mgr.u_rsp.u_queue)
    `TB_UPSET_SITE(UnitAxiMgr, 15, u_axi_mgr.u_rsp.u_open)
    `TB_UPSET_SITE(UnitAxiMgr, 16, u_axi_mgr.u_rsp.u_meta)
    `TB_UPSET_SITE(UnitAxiMgr, 17, u_axi_mgr.u_rsp.u_fetch)
    `TB_UPSET_SITE(UnitAxiMgr, 18, u_axi_mgr.u_rsp.u_ecc)

    `TB_UPSET_SITE(UnitAxiMgr, 19, u_axi_mgr.u_read_total)
    `TB_UPSET_SITE(UnitAxiMgr, 20, u_axi_mgr.u_write_total)
    `TB_UPSET_SITE(UnitAxiMgr, 21, u_axi_mgr.u_write_orphan_total)
    `TB_UPSET_SITE(UnitAxiMgr, 22, u_axi_mgr.u_read_track)
    `TB_UPSET_SITE(UnitAxiMgr, 23, u_axi_mgr.u_write_track)
    `TB_UPSET_SITE(UnitAxiMgr, 24, u_axi_mgr.u_ecc)
    `TB_UPSET_SITE(UnitAxiMgr, 25, u_axi_mgr.u_rsp.u_offer)
    `TB_UPSET_SITE(UnitAxiMgr, 26, u_axi_mgr.u_session)
  end

endmodule

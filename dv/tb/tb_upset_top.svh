  `include "tb_upset.svh"
  `include "tb_upset_requests.svh"

  // one voted register of a die, selected by unit and index
  `define TB_UPSET_COPIES(UNIT, INDEX, PATH) \
  initial begin \
    site_count[d][UNIT]++; \
    site_index[d][UNIT][INDEX] = 1'b1; \
  end \
  always @(upset_go[d]) begin \
    if (upset_unit[d] == (UNIT) && upset_index[d] == (INDEX)) begin \
      forced[d]++; \
      `TB_UPSET(g_die[d].u_dut.PATH, upset_copy[d], upset_bit[d]) \
    end \
  end

  // the same for a ptd_tmr_reg, which its probe counts
  `define TB_UPSET_SITE(UNIT, INDEX, PATH) \
  `TB_UPSET_COPIES(UNIT, INDEX, PATH) \
  initial begin \
    voted_sites[d]++; \
    g_die[d].u_dut.PATH.u_voted_probe.sites++; \
  end

  // one RAM model of a die, selected by word kind and index
  `define TB_FLIP_SITE(KIND, INDEX, PATH) \
  always @(flip_go[d]) begin \
    if (flip_kind[d] == (KIND) && flip_index[d] == (INDEX)) begin \
      flipped[d]++; \
      g_die[d].u_dut.PATH.g_model.memory_q[flip_address[d]] = \
          g_die[d].u_dut.PATH.g_model.memory_q[flip_address[d]] ^ flip_mask[d]; \
    end \
  end

  for (genvar d = 0; d < 2; d++) begin : g_die_upset
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
    ptd_link_fsm_pkg::link_fsm_state_t fsm_copy0, fsm_copy1, fsm_copy2, fsm_vote;

    // voted link state
    assign fsm_copy0 = g_die[d].u_dut.u_link_core.u_link_fsm.copy0_q;
    assign fsm_copy1 = g_die[d].u_dut.u_link_core.u_link_fsm.copy1_q;
    assign fsm_copy2 = g_die[d].u_dut.u_link_core.u_link_fsm.copy2_q;
    assign fsm_vote = (fsm_copy0 & fsm_copy1) | (fsm_copy0 & fsm_copy2) | (fsm_copy1 & fsm_copy2);
    assign link_state[d] = 4'(fsm_vote.state);
    assign copies_agree[d] = fsm_copy0 == fsm_copy1 && fsm_copy1 == fsm_copy2;

    `TB_UPSET_COPIES(UnitReset, 0, u_reset_sync)

    `TB_UPSET_SITE(UnitLaneTx, 0, u_link_core.u_lane_tx.u_state)
    `TB_UPSET_SITE(UnitLaneTx, 1, u_link_core.u_lane_tx.u_map)

    `TB_UPSET_SITE(UnitLaneRx, 0, u_link_core.u_lane_rx.u_state)
    `TB_UPSET_SITE(UnitLaneRx, 1, u_link_core.u_lane_rx.u_test)
    `TB_UPSET_SITE(UnitLaneRx, 2, u_link_core.u_lane_rx.u_map)

    `TB_UPSET_SITE(UnitSideband, 0, u_link_core.u_sb_engine.u_answers)
    `TB_UPSET_SITE(UnitSideband, 1, u_link_core.u_sb_engine.u_request)
    `TB_UPSET_SITE(UnitSideband, 2, u_link_core.u_sb_engine.u_phy.u_tx_state)
    `TB_UPSET_SITE(UnitSideband, 3, u_link_core.u_sb_engine.u_phy.u_rx_state)

    `TB_UPSET_COPIES(UnitLinkFsm, 0, u_link_core.u_link_fsm)

    `TB_UPSET_SITE(UnitRetryTx, 0, u_link_core.u_retry_tx.u_window)
    `TB_UPSET_SITE(UnitRetryTx, 1, u_link_core.u_retry_tx.u_prefetch)
    `TB_UPSET_SITE(UnitRetryTx, 2, u_link_core.u_retry_tx.u_flit)
    `TB_UPSET_SITE(UnitRetryTx, 3, u_link_core.u_retry_tx.u_timer)
    `TB_UPSET_SITE(UnitRetryTx, 4, u_link_core.u_retry_tx.u_occupancy)
    `TB_UPSET_SITE(UnitRetryTx, 5, u_link_core.u_retry_tx.u_down)
    `TB_UPSET_SITE(UnitRetryTx, 6, u_link_core.u_retry_tx.u_events)
    `TB_UPSET_SITE(UnitRetryTx, 7, u_link_core.u_retry_tx.u_buffer.u_read)
    `TB_UPSET_SITE(UnitRetryTx, 8, u_link_core.u_retry_tx.u_buffer.u_queue)
    `TB_UPSET_SITE(UnitRetryTx, 9, u_link_core.u_retry_tx.u_buffer.u_scrubber.u_fill)
    `TB_UPSET_SITE(UnitRetryTx, 10, u_link_core.u_retry_tx.u_buffer.u_scrubber.u_timer)
    `TB_UPSET_SITE(UnitRetryTx, 11, u_link_core.u_retry_tx.u_buffer.u_scrubber.u_poison)
    `TB_UPSET_SITE(UnitRetryTx, 12, u_link_core.u_retry_tx.u_buffer.u_scrubber.u_events)

    `TB_UPSET_SITE(UnitRetryRx, 0, u_link_core.u_retry_rx.u_state)
    `TB_UPSET_SITE(UnitRetryRx, 1, u_link_core.u_retry_rx.u_assembly)
    `TB_UPSET_SITE(UnitRetryRx, 2, u_link_core.u_retry_rx.u_check)
    `TB_UPSET_SITE(UnitRetryRx, 3, u_link_core.u_retry_rx.u_nak)
    `TB_UPSET_SITE(UnitRetryRx, 4, u_link_core.u_retry_rx.u_delivery)
    `TB_UPSET_SITE(UnitRetryRx, 5, u_link_core.u_retry_rx.u_header)

    `TB_UPSET_SITE(UnitArbiter, 0, u_link_core.u_tx_arbiter.u_last_vc)
    `TB_UPSET_SITE(UnitArbiter, 1, u_link_core.u_tx_arbiter.u_consumed)
    `TB_UPSET_SITE(UnitArbiter, 2, u_link_core.u_tx_arbiter.u_reported)
    `TB_UPSET_SITE(UnitArbiter, 3, u_link_core.u_tx_arbiter.u_queue_count)
    `TB_UPSET_SITE(UnitArbiter, 4, u_link_core.u_tx_arbiter.u_queue)
    `TB_UPSET_SITE(UnitArbiter, 5, u_link_core.u_tx_arbiter.u_deficit)
    `TB_UPSET_SITE(UnitArbiter, 6, u_link_core.u_tx_arbiter.u_live)

    `TB_UPSET_SITE(UnitPacker, 0, u_link_core.u_flit_packer.u_state)

    `TB_UPSET_SITE(UnitUnpacker, 0, u_link_core.u_flit_unpacker.u_in_state)
    `TB_UPSET_SITE(UnitUnpacker, 1, u_link_core.u_flit_unpacker.u_parse)
    `TB_UPSET_SITE(UnitUnpacker, 2, u_link_core.u_flit_unpacker.u_write)
    `TB_UPSET_SITE(UnitUnpacker, 3, u_link_core.u_flit_unpacker.u_tag)
    `TB_UPSET_SITE(UnitUnpacker, 4, u_link_core.u_flit_unpacker.u_credit_report.u_state)
    `TB_UPSET_SITE(UnitUnpacker, 5, u_link_core.u_flit_unpacker.u_decode_valid)
    `TB_UPSET_SITE(UnitUnpacker, 6, u_link_core.u_flit_unpacker.u_decode_fields)

    `TB_UPSET_SITE(UnitRegs, 0, u_link_core.u_regs.u_ready_reg)
    `TB_UPSET_SITE(UnitRegs, 1, u_link_core.u_regs.u_ctrl_reg)
    `TB_UPSET_SITE(UnitRegs, 2, u_link_core.u_regs.u_retrain_reg)
    `TB_UPSET_SITE(UnitRegs, 3, u_link_core.u_regs.u_watchdog_reg)
    `TB_UPSET_SITE(UnitRegs, 4, u_link_core.u_regs.u_nak_timeout_reg)
    `TB_UPSET_SITE(UnitRegs, 5, u_link_core.u_regs.u_replay_timeout_reg)
    `TB_UPSET_SITE(UnitRegs, 6, u_link_core.u_regs.u_max_segment_reg)
    `TB_UPSET_SITE(UnitRegs, 7, u_link_core.u_regs.u_int_enable_reg)
    `TB_UPSET_SITE(UnitRegs, 8, u_link_core.u_regs.u_err_status_reg)
    `TB_UPSET_SITE(UnitRegs, 9, u_link_core.u_regs.u_irq_reg)

    for (genvar p = 0; p < 18; p++) begin : g_phy_lane
      logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
      `TB_UPSET_SITE(UnitLaneTx, LaneTxPrbs + p, u_link_core.u_lane_tx.g_prbs[p].u_prbs.u_state)
      `TB_UPSET_SITE(UnitLaneRx, LaneRxAlign + p, u_link_core.u_lane_rx.g_align[p].u_align.u_state)
      `TB_UPSET_SITE(UnitLaneRx, LaneRxTest + p, u_link_core.u_lane_rx.g_test[p].u_test.u_state)
      `TB_UPSET_SITE(UnitLaneRx, LaneRxHistory + p,
                     u_link_core.u_lane_rx.g_test[p].u_test.u_check.u_history)
      `TB_UPSET_SITE(UnitLaneRx, LaneRxCount + p,
                     u_link_core.u_lane_rx.g_test[p].u_test.u_check.u_count)
    end

    for (genvar i = 0; i < 16; i++) begin : g_data_lane
      logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
      `TB_UPSET_SITE(UnitLaneTx, LaneTxScramble + i,
                     u_link_core.u_lane_tx.g_scramble[i].u_scrambler.u_state)
      `TB_UPSET_SITE(UnitLaneRx, LaneRxDeskew + i,
                     u_link_core.u_lane_rx.g_deskew[i].u_deskew.u_state)
      `TB_UPSET_SITE(UnitLaneRx, LaneRxDescramble + i,
                     u_link_core.u_lane_rx.g_descramble[i].u_scrambler.u_state)
    end

    for (genvar v = 0; v < 4; v++) begin : g_vc
      logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
      `TB_UPSET_SITE(UnitRxBuffer, 5 * v, u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_wr_ptr)
      `TB_UPSET_SITE(UnitRxBuffer, 5 * v + 1, u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_rd_ptr)
      `TB_UPSET_SITE(UnitRxBuffer, 5 * v + 2, u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_freed)
      `TB_UPSET_SITE(UnitRxBuffer, 5 * v + 3, u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_bad)
      `TB_UPSET_SITE(UnitRxBuffer, 5 * v + 4, u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_control)

      `TB_FLIP_SITE(WordRx, v, u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram)
      assign rx_wr_en[d][v] = g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.wr_en;
      assign rx_wr_addr[d][v] =
          8'(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.wr_addr);
      initial
        rx_width[d][v] = $bits(
            g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.g_model.memory_q[0]);
    end

    for (genvar b = 0; b < ReplayBanks; b++) begin : g_bank
      logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
      `TB_UPSET_SITE(UnitRetryTx, 13 + b,
                     u_link_core.u_retry_tx.u_buffer.u_scrubber.g_bank[b].u_walk)

      `TB_FLIP_SITE(WordReplay, b, u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram)
      initial
        replay_width[d][b] = $bits(
            g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[0]);
    end
  end

  // stream bridges of channel C, their voted registers and their two ingress RAMs
  `define TB_UPSET_STREAM(C) \
  for (genvar d = 0; d < 2; d++) begin : g_stream``C \
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word; \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C, u_axis_tx``C.u_input_reg) \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C + 1, u_axis_tx``C.u_pointer_reg) \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C + 2, u_axis_tx``C.u_last_reg) \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C + 3, u_axis_tx``C.u_bytes_reg) \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C + 4, u_axis_tx``C.u_fetch_reg) \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C + 5, u_axis_tx``C.u_event_reg) \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C + 6, u_axis_tx``C.u_offer_reg) \
    `TB_UPSET_SITE(UnitStreamTx, 8 * C + 7, u_axis_tx``C.u_mid_reg) \
    `TB_UPSET_SITE(UnitStreamRx, 4 * C, u_axis_rx``C.u_packet_reg) \
    `TB_UPSET_SITE(UnitStreamRx, 4 * C + 1, u_axis_rx``C.u_valid_reg) \
    `TB_UPSET_SITE(UnitStreamRx, 4 * C + 2, u_axis_rx``C.u_out_side_reg) \
    `TB_UPSET_SITE(UnitStreamRx, 4 * C + 3, u_axis_rx``C.u_skid_side_reg) \
    for (genvar h = 0; h < 2; h++) begin : g_half \
      `TB_FLIP_SITE(WordIngress, 2 * C + h, u_axis_tx``C.g_half[h].u_ram) \
      assign ingress_wr_en[d][C][h] = g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.wr_en; \
      assign ingress_wr_addr[d][C][h] = 8'(g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.wr_addr); \
      initial \
        ingress_width[d][C][h] = $bits(g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.g_model.memory_q[0]); \
    end \
  end

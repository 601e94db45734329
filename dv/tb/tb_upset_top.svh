`include "tb_upset.svh"

  localparam int UnitReset = 0;
  localparam int UnitLaneTx = 1;
  localparam int UnitLaneRx = 2;
  localparam int UnitSideband = 3;
  localparam int UnitLinkFsm = 4;
  localparam int UnitRetryTx = 5;
  localparam int UnitRetryRx = 6;
  localparam int UnitArbiter = 7;
  localparam int UnitPacker = 8;
  localparam int UnitUnpacker = 9;
  localparam int UnitRxBuffer = 10;
  localparam int UnitRegs = 11;
  localparam int UnitStreamTx = 12;
  localparam int UnitStreamRx = 13;
  localparam int UnitAxiSub = 14;
  localparam int UnitAxiMgr = 15;
  localparam int Units = 16;

  localparam int LaneTxPrbs = 2;
  localparam int LaneTxScramble = LaneTxPrbs + 18;
  localparam int LaneRxAlign = 3;
  localparam int LaneRxTest = LaneRxAlign + 18;
  localparam int LaneRxHistory = LaneRxTest + 18;
  localparam int LaneRxCount = LaneRxHistory + 18;
  localparam int LaneRxDeskew = LaneRxCount + 18;
  localparam int LaneRxDescramble = LaneRxDeskew + 16;

  function automatic string unit_name(input int unit);
    case (unit)
      0: return "reset_sync";
      1: return "lane_tx";
      2: return "lane_rx";
      3: return "sb_engine";
      4: return "link_fsm";
      5: return "retry_tx";
      6: return "retry_rx";
      7: return "tx_arbiter";
      8: return "flit_packer";
      9: return "flit_unpacker";
      10: return "rx_vc_buffer";
      11: return "regs";
      12: return "axis_tx";
      13: return "axis_rx";
      14: return "axi_sub";
      15: return "axi_mgr";
      default: return "?";
    endcase
  endfunction

  localparam int WordRx = 0;
  localparam int WordIngress = 1;
  localparam int WordReplay = 2;

  int registers[Units] = '{
      1,
      LaneTxScramble + 16,
      LaneRxDescramble + 16,
      4,
      1,
      15,
      6,
      5,
      1,
      5,
      16,
      10,
      6 * Streams,
      3 * Streams,
      HasAxi ? 32 : 0,
      HasAxi ? 17 : 0
  };

  // one request at a time, set by the caller before the event
  event upset_go;
  int upset_die;
  int upset_unit;
  int upset_index;
  int upset_copy;
  int upset_bit;

  event flip_go;
  int flip_die;
  int flip_kind;
  int flip_index;
  int flip_address;
  int flip_bit;

  logic [1:0][3:0] rx_wr_en;
  logic [1:0][3:0][7:0] rx_wr_addr;
  int rx_width[2][4];
  logic [1:0][3:0][1:0] ingress_wr_en;
  logic [1:0][3:0][1:0][7:0] ingress_wr_addr;
  int ingress_width[2][4][2];
  int replay_width[2][4];

  task automatic hit(input int die, input int unit, input int index, input int copy,
                     input int bit_index);
    upset_die   = die;
    upset_unit  = unit;
    upset_index = index;
    upset_copy  = copy;
    upset_bit   = bit_index;
    ->upset_go;
    #2;
  endtask

  // ingress index is 2 * channel + half, replay index is the bank
  task automatic flip(input int die, input int kind, input int index, input int address,
                      input int bit_index);
    flip_die = die;
    flip_kind = kind;
    flip_index = index;
    flip_address = address;
    flip_bit = bit_index;
    ->flip_go;
    #1;
  endtask

  for (genvar d = 0; d < 2; d++) begin : g_die_upset
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;

    always @(upset_go) begin
      if (upset_die == d) begin
        case (upset_unit)
          UnitReset: `TB_UPSET(g_die[d].u_dut.u_reset_sync, upset_copy, upset_bit)
          UnitLaneTx:
          case (upset_index)
            0: `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_tx.u_state, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_tx.u_map, upset_copy, upset_bit)
            default: ;
          endcase
          UnitLaneRx:
          case (upset_index)
            0: `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.u_state, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.u_test, upset_copy, upset_bit)
            2: `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.u_map, upset_copy, upset_bit)
            default: ;
          endcase
          UnitSideband:
          case (upset_index)
            0: `TB_UPSET(g_die[d].u_dut.u_link_core.u_sb_engine.u_answers, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_sb_engine.u_request, upset_copy, upset_bit)
            2:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_sb_engine.u_phy.u_tx_state, upset_copy, upset_bit)
            default:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_sb_engine.u_phy.u_rx_state, upset_copy, upset_bit)
          endcase
          UnitLinkFsm: `TB_UPSET(g_die[d].u_dut.u_link_core.u_link_fsm, upset_copy, upset_bit)
          UnitRetryTx:
          case (upset_index)
            0: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_window, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_flit, upset_copy, upset_bit)
            2: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_prefetch, upset_copy, upset_bit)
            3: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_timer, upset_copy, upset_bit)
            4: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_events, upset_copy, upset_bit)
            5: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_read, upset_copy, upset_bit)
            6:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_queue, upset_copy, upset_bit)
            7:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.u_fill, upset_copy,
                      upset_bit)
            8:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.u_timer, upset_copy,
                      upset_bit)
            9:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.u_poison, upset_copy,
                      upset_bit)
            10:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.u_events, upset_copy,
                      upset_bit)
            11:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.g_bank[0].u_walk,
                      upset_copy, upset_bit)
            12:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.g_bank[1].u_walk,
                      upset_copy, upset_bit)
            13:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.g_bank[2].u_walk,
                      upset_copy, upset_bit)
            default:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.u_scrubber.g_bank[3].u_walk,
                      upset_copy, upset_bit)
          endcase
          UnitRetryRx:
          case (upset_index)
            0: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_rx.u_state, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_rx.u_assembly, upset_copy, upset_bit)
            2: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_rx.u_check, upset_copy, upset_bit)
            3: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_rx.u_nak, upset_copy, upset_bit)
            4: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_rx.u_delivery, upset_copy, upset_bit)
            default: `TB_UPSET(g_die[d].u_dut.u_link_core.u_retry_rx.u_header, upset_copy, upset_bit)
          endcase
          UnitArbiter:
          case (upset_index)
            0: `TB_UPSET(g_die[d].u_dut.u_link_core.u_tx_arbiter.u_last_vc, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_tx_arbiter.u_consumed, upset_copy, upset_bit)
            2: `TB_UPSET(g_die[d].u_dut.u_link_core.u_tx_arbiter.u_reported, upset_copy, upset_bit)
            3:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_tx_arbiter.u_queue_count, upset_copy, upset_bit)
            default: `TB_UPSET(g_die[d].u_dut.u_link_core.u_tx_arbiter.u_queue, upset_copy, upset_bit)
          endcase
          UnitPacker: `TB_UPSET(g_die[d].u_dut.u_link_core.u_flit_packer.u_state, upset_copy, upset_bit)
          UnitUnpacker:
          case (upset_index)
            0:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_flit_unpacker.u_in_state, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_flit_unpacker.u_parse, upset_copy, upset_bit)
            2: `TB_UPSET(g_die[d].u_dut.u_link_core.u_flit_unpacker.u_write, upset_copy, upset_bit)
            3: `TB_UPSET(g_die[d].u_dut.u_link_core.u_flit_unpacker.u_tag, upset_copy, upset_bit)
            default:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_flit_unpacker.u_credit_report.u_state, upset_copy,
                      upset_bit)
          endcase
          UnitRegs:
          case (upset_index)
            0: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_ready_reg, upset_copy, upset_bit)
            1: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_ctrl_reg, upset_copy, upset_bit)
            2: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_retrain_reg, upset_copy, upset_bit)
            3: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_watchdog_reg, upset_copy, upset_bit)
            4: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_nak_timeout_reg, upset_copy, upset_bit)
            5:
            `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_replay_timeout_reg, upset_copy, upset_bit)
            6: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_max_segment_reg, upset_copy, upset_bit)
            7: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_int_enable_reg, upset_copy, upset_bit)
            8: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_err_status_reg, upset_copy, upset_bit)
            default: `TB_UPSET(g_die[d].u_dut.u_link_core.u_regs.u_irq_reg, upset_copy, upset_bit)
          endcase
          default: ;
        endcase
      end
    end

    for (genvar p = 0; p < 18; p++) begin : g_phy_lane
      logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
      always @(upset_go) begin
        if (upset_die == d && upset_unit == UnitLaneTx && upset_index == LaneTxPrbs + p)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_tx.g_prbs[p].u_prbs.u_state, upset_copy,
                    upset_bit)
        else if (upset_die == d && upset_unit == UnitLaneRx && upset_index == LaneRxAlign + p)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.g_align[p].u_align.u_state, upset_copy,
                    upset_bit)
        else if (upset_die == d && upset_unit == UnitLaneRx && upset_index == LaneRxTest + p)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.g_test[p].u_test.u_state, upset_copy,
                    upset_bit)
        else if (upset_die == d && upset_unit == UnitLaneRx && upset_index == LaneRxHistory + p)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.g_test[p].u_test.u_check.u_history,
                    upset_copy, upset_bit)
        else if (upset_die == d && upset_unit == UnitLaneRx && upset_index == LaneRxCount + p)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.g_test[p].u_test.u_check.u_count,
                    upset_copy, upset_bit)
      end
    end

    for (genvar i = 0; i < 16; i++) begin : g_data_lane
      logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
      always @(upset_go) begin
        if (upset_die == d && upset_unit == UnitLaneTx && upset_index == LaneTxScramble + i)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_tx.g_scramble[i].u_scrambler.u_state,
                    upset_copy, upset_bit)
        else if (upset_die == d && upset_unit == UnitLaneRx && upset_index == LaneRxDeskew + i)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.g_deskew[i].u_deskew.u_state, upset_copy,
                    upset_bit)
        else if (upset_die == d && upset_unit == UnitLaneRx && upset_index == LaneRxDescramble + i)
          `TB_UPSET(g_die[d].u_dut.u_link_core.u_lane_rx.g_descramble[i].u_scrambler.u_state,
                    upset_copy, upset_bit)
      end
    end

    for (genvar v = 0; v < 4; v++) begin : g_vc
      logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
      always @(upset_go) begin
        if (upset_die == d && upset_unit == UnitRxBuffer && upset_index / 4 == v)
          case (upset_index % 4)
            0:
            `TB_UPSET(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_wr_ptr, upset_copy,
                      upset_bit)
            1:
            `TB_UPSET(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_rd_ptr, upset_copy,
                      upset_bit)
            2:
            `TB_UPSET(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_freed, upset_copy,
                      upset_bit)
            default:
            `TB_UPSET(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_control,
                      upset_copy, upset_bit)
          endcase
      end

      assign rx_wr_en[d][v] = g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.wr_en;
      assign rx_wr_addr[d][v] =
          8'(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.wr_addr);
      initial
        rx_width[d][v] = $bits(
            g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.g_model.memory_q[0]
        );

      always @(flip_go) begin
        if (flip_die == d && flip_kind == WordRx && flip_index == v)
          g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.g_model.memory_q[flip_address][flip_bit] =
              ~g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram.g_model.memory_q[flip_address][flip_bit];
      end
    end

    for (genvar b = 0; b < 4; b++) begin : g_bank
      initial
        replay_width[d][b] = $bits(
            g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[0]
        );

      always @(flip_go) begin
        if (flip_die == d && flip_kind == WordReplay && flip_index == b)
          g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[flip_address][flip_bit] =
              ~g_die[d].u_dut.u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[flip_address][flip_bit];
      end
    end
  end

  // stream bridge C of every die, its voted registers and its two ingress arrays
`define TB_UPSET_STREAM(C) \
  for (genvar d = 0; d < 2; d++) begin : g_stream``C \
    logic [`TB_UPSET_MAX_W-1:0] tb_upset_word; \
    always @(upset_go) begin \
      if (upset_die == d && upset_unit == UnitStreamTx && upset_index / 6 == C) \
        case (upset_index % 6) \
          0: `TB_UPSET(g_die[d].u_dut.u_axis_tx``C.u_input_reg, upset_copy, upset_bit) \
          1: `TB_UPSET(g_die[d].u_dut.u_axis_tx``C.u_pointer_reg, upset_copy, upset_bit) \
          2: `TB_UPSET(g_die[d].u_dut.u_axis_tx``C.u_last_reg, upset_copy, upset_bit) \
          3: `TB_UPSET(g_die[d].u_dut.u_axis_tx``C.u_fetch_reg, upset_copy, upset_bit) \
          4: `TB_UPSET(g_die[d].u_dut.u_axis_tx``C.u_event_reg, upset_copy, upset_bit) \
          default: `TB_UPSET(g_die[d].u_dut.u_axis_tx``C.u_offer_reg, upset_copy, upset_bit) \
        endcase \
      else if (upset_die == d && upset_unit == UnitStreamRx && upset_index / 3 == C) \
        case (upset_index % 3) \
          0: `TB_UPSET(g_die[d].u_dut.u_axis_rx``C.u_valid_reg, upset_copy, upset_bit) \
          1: `TB_UPSET(g_die[d].u_dut.u_axis_rx``C.u_out_side_reg, upset_copy, upset_bit) \
          default: `TB_UPSET(g_die[d].u_dut.u_axis_rx``C.u_skid_side_reg, upset_copy, upset_bit) \
        endcase \
    end \
    for (genvar h = 0; h < 2; h++) begin : g_half \
      assign ingress_wr_en[d][C][h] = g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.wr_en; \
      assign ingress_wr_addr[d][C][h] = 8'(g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.wr_addr); \
      initial \
        ingress_width[d][C][h] = $bits(g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.g_model.memory_q[0]); \
      always @(flip_go) begin \
        if (flip_die == d && flip_kind == WordIngress && flip_index == 2 * C + h) \
          g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.g_model.memory_q[flip_address][flip_bit] = \
              ~g_die[d].u_dut.u_axis_tx``C.g_half[h].u_ram.g_model.memory_q[flip_address][flip_bit]; \
      end \
    end \
  end

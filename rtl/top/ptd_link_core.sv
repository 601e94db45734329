module ptd_link_core
  import ptd_pkg::*;
#(
    parameter bit BUILD_S4 = 1'b0
) (
    input  logic                                                 clk,
    input  ptd_pkg::rst_tree_t                                   rst_n,
    // phy and sideband
    output logic               [   PHY_LANES-1:0][   LANE_W-1:0] phy_tx_data,
    output logic                                                 phy_tx_valid,
    output logic                                                 sb_tx_clk,
    output logic                                                 sb_tx_data,
    input  logic               [   PHY_LANES-1:0][   LANE_W-1:0] phy_rx_data,
    input  logic                                                 phy_rx_valid,
    input  logic                                                 sb_rx_clk,
    input  logic                                                 sb_rx_data,
    // apb and interrupt
    input  logic                                                 apb_psel,
    input  logic                                                 apb_penable,
    input  logic                                                 apb_pwrite,
    input  logic               [  APB_ADDR_W-1:0]                apb_paddr,
    input  logic               [  APB_DATA_W-1:0]                apb_pwdata,
    input  logic               [APB_DATA_W/8-1:0]                apb_pstrb,
    output logic               [  APB_DATA_W-1:0]                apb_prdata,
    output logic                                                 apb_pready,
    output logic                                                 apb_pslverr,
    output logic                                                 irq,
    // transmit channel ports
    input  txc_offer_t         [      NUM_VC-1:0]                br_ta_offer,
    input  txc_beat_t          [      NUM_VC-1:0]                br_pk_beat,
    output logic               [      NUM_VC-1:0]                ta_br_grant,
    output logic               [      NUM_VC-1:0][SEG_LEN_W-1:0] ta_br_grant_len,
    output logic               [      NUM_VC-1:0]                pk_br_pop,
    // receive channel ports
    output rx_entry_t          [      NUM_VC-1:0]                vb_br_entry,
    output logic               [      NUM_VC-1:0]                vb_br_valid,
    input  logic               [      NUM_VC-1:0]                br_vb_ready,
    // session state for the bridges
    output logic                                                 fsm_cut,
    output logic                                                 fsm_rx_restart,
    output logic                                                 fsm_link_up,
    output logic                                                 fsm_failed,
    input  logic                                                 br_reg_keep_error,
    input  logic               [    2*NUM_VC-1:0]                br_reg_corrected,
    input  logic               [    2*NUM_VC-1:0]                br_reg_uncorrectable,
    input  logic                                                 br_reg_mismatch,
    input  logic               [      NUM_VC-1:0]                br_reg_loss,
    input  logic                                                 br_fsm_loss
);

  // lane adapter
  lane_tx_mode_e                                  fsm_lt_mode;
  lane_tx_mode_e                                  lt_fsm_mode;
  logic          [   PHY_LANES-1:0]               fsm_lt_lane_mask;
  lane_rx_mode_e                                  fsm_lr_mode;
  logic          [   PHY_LANES-1:0]               fsm_lr_lane_mask;
  logic                                           lr_fsm_test_done;
  logic          [   PHY_LANES-1:0]               lr_fsm_good_mask;
  logic                                           lr_fsm_deskew_done;
  logic          [      BEAT_W-1:0]               rt_lt_beat;
  logic                                           rt_lt_last;
  logic                                           lt_rt_ready;
  logic          [      BEAT_W-1:0]               lr_rr_beat;
  logic                                           lr_rr_valid;
  logic          [ FLIT_BEAT_W-1:0]               lr_rr_beat_idx;

  // retry units
  logic                                           rr_rt_ack_valid;
  logic          [       SEQ_W-1:0]               rr_rt_ack;
  logic                                           rr_rt_nak;
  logic          [       SEQ_W-1:0]               rr_rt_tx_ack;
  logic                                           rr_rt_tx_nak;
  logic                                           rt_rr_nak_sent;
  logic                                           rr_ta_credit_valid;
  logic          [        VC_W-1:0]               rr_ta_credit_vc;
  logic          [    CREDIT_W-1:0]               rr_ta_credit_count;
  beat_code_t                                     rr_up_payload;
  logic                                           rr_up_valid;
  logic          [ FLIT_BEAT_W-1:0]               rr_up_beat_idx;
  logic                                           rr_fsm_good_flit;
  logic                                           rr_fsm_crc_error;
  logic                                           rt_fsm_outstanding;
  logic                                           rt_fsm_ack_advance;
  logic                                           rt_fsm_loss;
  logic                                           fsm_rt_data_en;
  logic                                           fsm_rt_resume;
  logic                                           fsm_rr_accept_en;

  // arbiter, packer, unpacker
  seg_desc_t                                      ta_pk_desc;
  logic                                           ta_pk_valid;
  logic                                           pk_ta_ready;
  logic                                           pk_rt_avail;
  logic                                           rt_pk_take;
  logic          [ FLIT_BEAT_W-1:0]               rt_pk_beat_idx;
  beat_code_t                                     pk_rt_payload;
  logic          [        VC_W-1:0]               cr_rt_vc;
  logic          [    CREDIT_W-1:0]               cr_rt_count;
  logic                                           rt_cr_sent;
  logic          [      NUM_VC-1:0]               up_vb_write;
  rx_entry_t                                      up_vb_entry;
  logic          [      NUM_VC-1:0][CREDIT_W-1:0] vb_up_freed;
  logic          [      NUM_VC-1:0]               vb_reg_corrected;
  logic          [      NUM_VC-1:0]               vb_reg_uncorrectable;

  // registers
  logic                                           reg_enable;
  logic                                           reg_retrain;
  logic                                           reg_scrub_en;
  logic          [     TIMER_W-1:0]               reg_watchdog;
  logic          [     TIMER_W-1:0]               reg_nak_timeout;
  logic          [     TIMER_W-1:0]               reg_replay_timeout;
  logic          [   SEG_LEN_W-1:0]               reg_max_seg;
  link_state_e                                    fsm_reg_state;
  logic                                           fsm_reg_session;
  logic          [   PHY_LANES-1:0]               fsm_reg_tx_mask;
  logic          [   PHY_LANES-1:0]               fsm_reg_rx_mask;
  logic          [   ATTEMPT_W-1:0]               fsm_reg_attempt;
  logic                                           fsm_reg_retrain;
  logic                                           fsm_reg_lane_repair;
  logic                                           fsm_reg_train_attempt;
  logic          [             2:0]               fsm_reg_tmr_mismatch;
  logic                                           fsm_reg_sb_error;
  logic                                           fsm_reg_loss;
  logic                                           fsm_reg_link_failed;
  logic                                           fsm_reg_link_up;
  logic                                           rt_reg_replay;
  logic                                           rt_reg_nak_received;
  logic                                           rt_reg_scrub_correct;
  logic                                           rt_reg_uncorrectable;
  logic                                           rt_reg_replay_correct;
  logic                                           rt_reg_flit_sent;
  logic                                           rr_reg_crc_error;
  logic                                           rr_reg_nak_sent;
  logic                                           rr_reg_flit_received;
  logic          [NUM_COUNTERS-1:0]               ev_reg_count;
  logic          [     NUM_ERR-1:0]               ev_reg_err;
  logic          [      NUM_VC-1:0]               loss_vc;
  logic                                           any_corrected;
  logic          [COUNT_STEP_W-1:0]               corrected_count_q;
  logic          [COUNT_STEP_W-1:0]               uncorrectable_count_q;
  logic                                           any_uncorrectable;
  logic                                           lt_reg_mismatch;
  logic                                           lr_reg_mismatch;
  logic                                           sb_reg_mismatch;
  logic                                           rt_reg_mismatch;
  logic                                           rr_reg_mismatch;
  logic                                           ta_reg_mismatch;
  logic                                           pk_reg_mismatch;
  logic                                           up_reg_mismatch;
  logic                                           up_reg_corrected;
  logic                                           up_fsm_loss;
  logic                                           up_loss_q;
  logic                                           up_uncorrectable;
  logic          [      NUM_VC-1:0]               vb_reg_mismatch;
  logic                                           any_mismatch;
  logic          [      NUM_VC-1:0]               vb_held;
  logic          [      NUM_VC-1:0]               vb_fsm_loss;
  logic                                           any_fsm_loss;

  // sideband messages
  logic                                           lf_sb_req_valid;
  sb_msg_t                                        lf_sb_req_msg;
  logic                                           lf_sb_ans_valid;
  sb_msg_t                                        lf_sb_ans_msg;
  logic                                           sb_lf_rx_valid;
  sb_msg_t                                        sb_lf_rx_msg;
  logic                                           sb_lf_crc_error;

  ptd_lane_tx u_lane_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsm_lt_mode     (fsm_lt_mode),
      .fsm_lt_lane_mask(fsm_lt_lane_mask),
      .lt_fsm_mode     (lt_fsm_mode),
      .rt_lt_beat      (rt_lt_beat),
      .rt_lt_last      (rt_lt_last),
      .lt_rt_ready     (lt_rt_ready),
      .phy_tx_data     (phy_tx_data),
      .phy_tx_valid    (phy_tx_valid),
      .lt_reg_mismatch (lt_reg_mismatch)
  );

  ptd_lane_rx u_lane_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .phy_rx_data       (phy_rx_data),
      .phy_rx_valid      (phy_rx_valid),
      .fsm_lr_mode       (fsm_lr_mode),
      .fsm_lr_lane_mask  (fsm_lr_lane_mask),
      .lr_fsm_test_done  (lr_fsm_test_done),
      .lr_fsm_good_mask  (lr_fsm_good_mask),
      .lr_fsm_deskew_done(lr_fsm_deskew_done),
      .lr_rr_beat        (lr_rr_beat),
      .lr_rr_valid       (lr_rr_valid),
      .lr_rr_beat_idx    (lr_rr_beat_idx),
      .lr_reg_mismatch   (lr_reg_mismatch)
  );

  ptd_sb_engine u_sb_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx_clk      (sb_tx_clk),
      .sb_tx_data     (sb_tx_data),
      .sb_rx_clk      (sb_rx_clk),
      .sb_rx_data     (sb_rx_data),
      .lf_sb_req_valid(lf_sb_req_valid),
      .lf_sb_req_msg  (lf_sb_req_msg),
      .lf_sb_ans_valid(lf_sb_ans_valid),
      .lf_sb_ans_msg  (lf_sb_ans_msg),
      .sb_lf_rx_valid (sb_lf_rx_valid),
      .sb_lf_rx_msg   (sb_lf_rx_msg),
      .sb_lf_crc_error(sb_lf_crc_error),
      .sb_reg_mismatch(sb_reg_mismatch)
  );

  ptd_link_fsm u_link_fsm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fsm_lt_mode          (fsm_lt_mode),
      .fsm_lt_lane_mask     (fsm_lt_lane_mask),
      .lt_fsm_mode          (lt_fsm_mode),
      .fsm_lr_mode          (fsm_lr_mode),
      .fsm_lr_lane_mask     (fsm_lr_lane_mask),
      .lr_fsm_test_done     (lr_fsm_test_done),
      .lr_fsm_good_mask     (lr_fsm_good_mask),
      .lr_fsm_deskew_done   (lr_fsm_deskew_done),
      .rr_fsm_good_flit     (rr_fsm_good_flit),
      .rr_fsm_crc_error     (rr_fsm_crc_error),
      .rt_fsm_outstanding   (rt_fsm_outstanding),
      .rt_fsm_ack_advance   (rt_fsm_ack_advance),
      .rt_fsm_loss          (any_fsm_loss),
      .fsm_rt_data_en       (fsm_rt_data_en),
      .fsm_rt_resume        (fsm_rt_resume),
      .fsm_rr_accept_en     (fsm_rr_accept_en),
      .fsm_cut              (fsm_cut),
      .fsm_rx_restart       (fsm_rx_restart),
      .fsm_link_up          (fsm_link_up),
      .fsm_failed           (fsm_failed),
      .lf_sb_req_valid      (lf_sb_req_valid),
      .lf_sb_req_msg        (lf_sb_req_msg),
      .lf_sb_ans_valid      (lf_sb_ans_valid),
      .lf_sb_ans_msg        (lf_sb_ans_msg),
      .sb_lf_rx_valid       (sb_lf_rx_valid),
      .sb_lf_rx_msg         (sb_lf_rx_msg),
      .sb_lf_crc_error      (sb_lf_crc_error),
      .reg_enable           (reg_enable),
      .reg_retrain          (reg_retrain),
      .reg_watchdog         (reg_watchdog),
      .fsm_reg_state        (fsm_reg_state),
      .fsm_reg_session      (fsm_reg_session),
      .fsm_reg_tx_mask      (fsm_reg_tx_mask),
      .fsm_reg_rx_mask      (fsm_reg_rx_mask),
      .fsm_reg_attempt      (fsm_reg_attempt),
      .fsm_reg_retrain      (fsm_reg_retrain),
      .fsm_reg_lane_repair  (fsm_reg_lane_repair),
      .fsm_reg_train_attempt(fsm_reg_train_attempt),
      .fsm_reg_tmr_mismatch (fsm_reg_tmr_mismatch),
      .fsm_reg_sb_error     (fsm_reg_sb_error),
      .fsm_reg_loss         (fsm_reg_loss),
      .fsm_reg_link_failed  (fsm_reg_link_failed),
      .fsm_reg_link_up      (fsm_reg_link_up)
  );

  ptd_retry_tx u_retry_tx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pk_rt_avail          (pk_rt_avail),
      .rt_pk_take           (rt_pk_take),
      .rt_pk_beat_idx       (rt_pk_beat_idx),
      .pk_rt_payload        (pk_rt_payload),
      .rt_lt_beat           (rt_lt_beat),
      .rt_lt_last           (rt_lt_last),
      .lt_rt_ready          (lt_rt_ready),
      .rr_rt_ack_valid      (rr_rt_ack_valid),
      .rr_rt_ack            (rr_rt_ack),
      .rr_rt_nak            (rr_rt_nak),
      .rr_rt_tx_ack         (rr_rt_tx_ack),
      .rr_rt_tx_nak         (rr_rt_tx_nak),
      .rt_rr_nak_sent       (rt_rr_nak_sent),
      .cr_rt_vc             (cr_rt_vc),
      .cr_rt_count          (cr_rt_count),
      .rt_cr_sent           (rt_cr_sent),
      .fsm_rt_data_en       (fsm_rt_data_en),
      .fsm_rt_resume        (fsm_rt_resume),
      .fsm_cut              (fsm_cut),
      .rt_fsm_outstanding   (rt_fsm_outstanding),
      .rt_fsm_ack_advance   (rt_fsm_ack_advance),
      .rt_fsm_loss          (rt_fsm_loss),
      .reg_rt_replay_timeout(reg_replay_timeout),
      .reg_rt_scrub_en      (reg_scrub_en),
      .rt_reg_replay        (rt_reg_replay),
      .rt_reg_nak_received  (rt_reg_nak_received),
      .rt_reg_scrub_correct (rt_reg_scrub_correct),
      .rt_reg_uncorrectable (rt_reg_uncorrectable),
      .rt_reg_replay_correct(rt_reg_replay_correct),
      .rt_reg_flit_sent     (rt_reg_flit_sent),
      .rt_reg_mismatch      (rt_reg_mismatch)
  );

  ptd_retry_rx u_retry_rx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lr_rr_beat          (lr_rr_beat),
      .lr_rr_valid         (lr_rr_valid),
      .lr_rr_beat_idx      (lr_rr_beat_idx),
      .rr_up_payload       (rr_up_payload),
      .rr_up_valid         (rr_up_valid),
      .rr_up_beat_idx      (rr_up_beat_idx),
      .rr_rt_ack_valid     (rr_rt_ack_valid),
      .rr_rt_ack           (rr_rt_ack),
      .rr_rt_nak           (rr_rt_nak),
      .rr_rt_tx_ack        (rr_rt_tx_ack),
      .rr_rt_tx_nak        (rr_rt_tx_nak),
      .rt_rr_nak_sent      (rt_rr_nak_sent),
      .rr_ta_credit_valid  (rr_ta_credit_valid),
      .rr_ta_credit_vc     (rr_ta_credit_vc),
      .rr_ta_credit_count  (rr_ta_credit_count),
      .fsm_rr_accept_en    (fsm_rr_accept_en),
      .fsm_cut             (fsm_rx_restart),
      .rr_fsm_good_flit    (rr_fsm_good_flit),
      .rr_fsm_crc_error    (rr_fsm_crc_error),
      .reg_rr_nak_timeout  (reg_nak_timeout),
      .rr_reg_crc_error    (rr_reg_crc_error),
      .rr_reg_nak_sent     (rr_reg_nak_sent),
      .rr_reg_flit_received(rr_reg_flit_received),
      .rr_reg_mismatch     (rr_reg_mismatch)
  );

  ptd_tx_arbiter u_tx_arbiter (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .reg_ta_max_seg    (reg_max_seg),
      .ta_reg_mismatch   (ta_reg_mismatch)
  );

  ptd_flit_packer u_flit_packer (
      .clk            (clk),
      .rst_n          (rst_n),
      .ta_pk_desc     (ta_pk_desc),
      .ta_pk_valid    (ta_pk_valid),
      .pk_ta_ready    (pk_ta_ready),
      .br_pk_beat     (br_pk_beat),
      .pk_br_pop      (pk_br_pop),
      .pk_rt_avail    (pk_rt_avail),
      .rt_pk_take     (rt_pk_take),
      .rt_pk_beat_idx (rt_pk_beat_idx),
      .pk_rt_payload  (pk_rt_payload),
      .fsm_cut        (fsm_cut),
      .pk_reg_mismatch(pk_reg_mismatch)
  );

  ptd_flit_unpacker u_flit_unpacker (
      .clk             (clk),
      .rst_n           (rst_n),
      .rr_up_payload   (rr_up_payload),
      .rr_up_valid     (rr_up_valid),
      .rr_up_beat_idx  (rr_up_beat_idx),
      .up_vb_write     (up_vb_write),
      .up_vb_entry     (up_vb_entry),
      .vb_up_freed     (vb_up_freed),
      .cr_rt_vc        (cr_rt_vc),
      .cr_rt_count     (cr_rt_count),
      .rt_cr_sent      (rt_cr_sent),
      .fsm_cut         (fsm_rx_restart),
      .fsm_link_up     (fsm_link_up),
      .up_reg_corrected(up_reg_corrected),
      .up_fsm_loss     (up_fsm_loss),
      .up_reg_mismatch (up_reg_mismatch)
  );

  // receive buffers, the memory-mapped channels of MS discard at a cut
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc_buffer
    localparam bit Stream = BUILD_S4 || (vc != VC_MS_REQ && vc != VC_MS_RSP);

    ptd_rx_vc_buffer #(
        .STREAM(Stream)
    ) u_rx_vc_buffer (
        .clk                 (clk),
        .rst_n               (rst_n),
        .up_vb_write         (up_vb_write[vc]),
        .up_vb_entry         (up_vb_entry),
        .vb_up_freed         (vb_up_freed[vc]),
        .vb_br_entry         (vb_br_entry[vc]),
        .vb_br_valid         (vb_br_valid[vc]),
        .br_vb_ready         (br_vb_ready[vc]),
        .fsm_cut             (fsm_rx_restart),
        .vb_held             (vb_held[vc]),
        .vb_reg_corrected    (vb_reg_corrected[vc]),
        .vb_reg_uncorrectable(vb_reg_uncorrectable[vc]),
        .vb_reg_mismatch     (vb_reg_mismatch[vc]),
        .vb_fsm_loss         (vb_fsm_loss[vc])
    );

    // a channel counts a loss when the cut finds data of it in either direction, and for every bad stream entry
    assign loss_vc[vc] = (fsm_cut && (br_ta_offer[vc].held != '0 || vb_held[vc] || vb_fsm_loss[vc]))
        || br_reg_loss[vc];
  end

  // events
  assign any_corrected = rt_reg_scrub_correct || rt_reg_replay_correct || (|vb_reg_corrected)
      || up_reg_corrected || (|br_reg_corrected);
  assign any_uncorrectable = rt_reg_uncorrectable || (|vb_reg_uncorrectable) || up_fsm_loss
      || (|br_reg_uncorrectable);

  // the unpacker holds its loss request until the cut, so its header counts once, at the rise
  assign up_uncorrectable = up_fsm_loss && !up_loss_q;

  // decoder events of a cycle, summed a cycle before the counters add them
  // every bridge side is a decoder of its own
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      up_loss_q             <= 1'b0;
      corrected_count_q     <= '0;
      uncorrectable_count_q <= '0;
    end else begin
      up_loss_q <= up_fsm_loss;
      corrected_count_q <= COUNT_STEP_W'($countones(
          {vb_reg_corrected, up_reg_corrected, br_reg_corrected}
      ));
      uncorrectable_count_q <= COUNT_STEP_W'($countones(
          {rt_reg_uncorrectable, vb_reg_uncorrectable, up_uncorrectable, br_reg_uncorrectable}
      ));
    end
  end

  // an uncorrectable word outside the stream receive buffers cuts the session like a bad replay
  assign any_fsm_loss = rt_fsm_loss || (|vb_fsm_loss) || up_fsm_loss || br_fsm_loss;

  // upsets in voted registers outside the link state machine
  assign any_mismatch = lt_reg_mismatch || lr_reg_mismatch || sb_reg_mismatch || rt_reg_mismatch
      || rr_reg_mismatch || ta_reg_mismatch || pk_reg_mismatch || up_reg_mismatch
      || (|vb_reg_mismatch) || br_reg_mismatch;

  always_comb begin
    ev_reg_count                     = '0;
    ev_reg_count[CNT_CRC_ERROR]      = rr_reg_crc_error;
    ev_reg_count[CNT_NAK_SENT]       = rr_reg_nak_sent;
    ev_reg_count[CNT_NAK_RECEIVED]   = rt_reg_nak_received;
    ev_reg_count[CNT_REPLAY]         = rt_reg_replay;
    ev_reg_count[CNT_RETRAIN]        = fsm_reg_retrain;
    ev_reg_count[CNT_LANE_REPAIR]    = fsm_reg_lane_repair;
    ev_reg_count[CNT_SCRUB_CORRECT]  = rt_reg_scrub_correct;
    ev_reg_count[CNT_TMR_MISMATCH0]  = fsm_reg_tmr_mismatch[0];
    ev_reg_count[CNT_TMR_MISMATCH1]  = fsm_reg_tmr_mismatch[1];
    ev_reg_count[CNT_TMR_MISMATCH2]  = fsm_reg_tmr_mismatch[2];
    ev_reg_count[CNT_SB_ERROR]       = fsm_reg_sb_error;
    ev_reg_count[CNT_LOSS_VC0]       = loss_vc[0];
    ev_reg_count[CNT_LOSS_VC1]       = loss_vc[1];
    ev_reg_count[CNT_LOSS_VC2]       = loss_vc[2];
    ev_reg_count[CNT_LOSS_VC3]       = loss_vc[3];
    ev_reg_count[CNT_REPLAY_CORRECT] = rt_reg_replay_correct;
    ev_reg_count[CNT_TRAIN_ATTEMPT]  = fsm_reg_train_attempt;
    ev_reg_count[CNT_FLIT_SENT]      = rt_reg_flit_sent;
    ev_reg_count[CNT_FLIT_RECEIVED]  = rr_reg_flit_received;
    ev_reg_count[CNT_UPSET]          = any_mismatch;
  end

  always_comb begin
    ev_reg_err                    = '0;
    ev_reg_err[ERR_LOSS]          = fsm_reg_loss || (|br_reg_loss);
    ev_reg_err[ERR_LINK_FAILED]   = fsm_reg_link_failed;
    ev_reg_err[ERR_UNCORRECTABLE] = any_uncorrectable;
    ev_reg_err[ERR_CRC]           = rr_reg_crc_error;
    ev_reg_err[ERR_TMR]           = |fsm_reg_tmr_mismatch;
    ev_reg_err[ERR_SIDEBAND]      = fsm_reg_sb_error;
    ev_reg_err[ERR_KEEP]          = br_reg_keep_error;
    ev_reg_err[ERR_LINK_UP]       = fsm_reg_link_up;
    ev_reg_err[ERR_RETRAIN]       = fsm_reg_retrain;
    ev_reg_err[ERR_CORRECTED]     = any_corrected;
    ev_reg_err[ERR_UPSET]         = any_mismatch;
  end

  ptd_regs #(
      .BUILD_S4(BUILD_S4)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .reg_enable        (reg_enable),
      .reg_retrain       (reg_retrain),
      .reg_scrub_en      (reg_scrub_en),
      .reg_watchdog      (reg_watchdog),
      .reg_nak_timeout   (reg_nak_timeout),
      .reg_replay_timeout(reg_replay_timeout),
      .reg_max_seg       (reg_max_seg),
      .fsm_reg_state     (fsm_reg_state),
      .fsm_reg_session   (fsm_reg_session),
      .fsm_reg_tx_mask   (fsm_reg_tx_mask),
      .fsm_reg_rx_mask   (fsm_reg_rx_mask),
      .fsm_reg_attempt   (fsm_reg_attempt),
      .ev_reg_count      (ev_reg_count),
      .ev_reg_corrections(corrected_count_q),
      .ev_reg_uncorrected(uncorrectable_count_q),
      .ev_reg_err        (ev_reg_err),
      .irq               (irq)
  );

endmodule

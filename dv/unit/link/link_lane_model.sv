module link_lane_model
  import ptd_pkg::*;
#(
    parameter int unsigned TEST_WORDS   = 530,
    parameter int unsigned DESKEW_WORDS = 40
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  lane_tx_mode_e                 fsm_lt_mode,
    output lane_tx_mode_e                 lt_fsm_mode,
    input  lane_rx_mode_e                 fsm_lr_mode,
    input  lane_tx_mode_e                 peer_tx_mode,
    input  logic          [PHY_LANES-1:0] good_mask,
    input  logic                          block_flits,
    output logic                          lr_fsm_test_done,
    output logic          [PHY_LANES-1:0] lr_fsm_good_mask,
    output logic                          lr_fsm_deskew_done,
    output logic                          rr_fsm_good_flit
);

  logic [1:0] beat_q;
  int unsigned test_count_q;
  int unsigned deskew_count_q;

  // the transmitter changes mode on a flit boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      lt_fsm_mode <= LANE_TX_OFF;
    end else begin
      beat_q <= beat_q + 1'b1;
      if (beat_q == 2'd3) begin
        lt_fsm_mode <= fsm_lt_mode;
      end
    end
  end

  // lane test runs once the peer sends prbs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_count_q <= 0;
      lr_fsm_test_done <= 1'b0;
      lr_fsm_good_mask <= '0;
    end else if (fsm_lr_mode != LANE_RX_TEST) begin
      test_count_q <= 0;
      lr_fsm_test_done <= 1'b0;
    end else if (!lr_fsm_test_done) begin
      if (test_count_q != 0 || peer_tx_mode == LANE_TX_PRBS) begin
        test_count_q <= test_count_q + 1;
      end
      if (test_count_q == TEST_WORDS) begin
        lr_fsm_test_done <= 1'b1;
        lr_fsm_good_mask <= good_mask;
      end
    end
  end

  // deskew after the lead and marker, then a good flit every fourth cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deskew_count_q <= 0;
      lr_fsm_deskew_done <= 1'b0;
      rr_fsm_good_flit <= 1'b0;
    end else begin
      rr_fsm_good_flit <= 1'b0;
      if (fsm_lr_mode != LANE_RX_LINK || peer_tx_mode != LANE_TX_LINK) begin
        deskew_count_q <= 0;
        lr_fsm_deskew_done <= 1'b0;
      end else if (!lr_fsm_deskew_done) begin
        deskew_count_q <= deskew_count_q + 1;
        lr_fsm_deskew_done <= deskew_count_q == DESKEW_WORDS;
      end else begin
        rr_fsm_good_flit <= beat_q == 2'd0 && !block_flits;
      end
    end
  end

endmodule

module ptd_regs
  import ptd_pkg::*;
#(
    parameter bit BUILD_S4 = 1'b0
) (
    input  logic                                  clk,
    input  ptd_pkg::rst_tree_t                    rst_n,
    // apb
    input  logic                                  apb_psel,
    input  logic                                  apb_penable,
    input  logic                                  apb_pwrite,
    input  logic               [  APB_ADDR_W-1:0] apb_paddr,
    // verilator lint_off UNUSEDSIGNAL // no register has writable bits above bit 15
    input  logic               [  APB_DATA_W-1:0] apb_pwdata,
    input  logic               [APB_DATA_W/8-1:0] apb_pstrb,
    // verilator lint_on UNUSEDSIGNAL
    output logic               [  APB_DATA_W-1:0] apb_prdata,
    output logic                                  apb_pready,
    output logic                                  apb_pslverr,
    // control
    output logic                                  reg_enable,
    output logic                                  reg_retrain,
    output logic                                  reg_scrub_en,
    output logic               [     TIMER_W-1:0] reg_watchdog,
    output logic               [     TIMER_W-1:0] reg_nak_timeout,
    output logic               [     TIMER_W-1:0] reg_replay_timeout,
    output logic               [   SEG_LEN_W-1:0] reg_max_seg,
    // status
    input  link_state_e                           fsm_reg_state,
    input  logic                                  fsm_reg_session,
    input  logic               [   PHY_LANES-1:0] fsm_reg_tx_mask,
    input  logic               [   PHY_LANES-1:0] fsm_reg_rx_mask,
    input  logic               [   ATTEMPT_W-1:0] fsm_reg_attempt,
    // events
    input  logic               [NUM_COUNTERS-1:0] ev_reg_count,
    input  logic               [COUNT_STEP_W-1:0] ev_reg_corrections,
    input  logic               [COUNT_STEP_W-1:0] ev_reg_uncorrected,
    input  logic               [     NUM_ERR-1:0] ev_reg_err,
    output logic                                  irq
);

  localparam int unsigned WRITE_W = 16;
  localparam int unsigned COUNT_IDX_W = $clog2(NUM_COUNTERS);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [SEG_LEN_W-1:0] SEG_MAX = SEG_LEN_W'(MAX_SEG_BEATS);

  typedef logic [APB_DATA_W-1:0] word_t;

  // apb phases
  logic                     ready_q;
  logic                     access;
  logic                     write_en;
  logic                     read_en;
  logic  [     WRITE_W-1:0] strobe_mask;

  // address decode
  logic                     hit_id;
  logic                     hit_version;
  logic                     hit_ctrl;
  logic                     hit_watchdog;
  logic                     hit_nak_timeout;
  logic                     hit_replay_timeout;
  logic                     hit_max_segment;
  logic                     hit_status;
  logic                     hit_tx_lanes;
  logic                     hit_rx_lanes;
  logic                     hit_err_status;
  logic                     hit_int_enable;
  logic                     hit_count;
  logic  [ COUNT_IDX_W-1:0] count_index;
  logic                     mapped;

  // registers
  logic                     enable_q;
  logic                     scrub_en_q;
  logic                     retrain_q;
  logic  [     TIMER_W-1:0] watchdog_q;
  logic  [     TIMER_W-1:0] nak_timeout_q;
  logic  [     TIMER_W-1:0] replay_timeout_q;
  logic  [   SEG_LEN_W-1:0] max_segment_q;
  logic  [     NUM_ERR-1:0] err_status_q;
  logic  [     NUM_ERR-1:0] int_enable_q;
  logic  [     COUNT_W-1:0] count_q                 [NUM_COUNTERS];
  logic                     irq_q;
  logic  [             2:0] ctrl_next;
  logic  [     TIMER_W-1:0] watchdog_next;
  logic  [     TIMER_W-1:0] nak_timeout_next;
  logic  [     TIMER_W-1:0] replay_timeout_next;
  logic  [   SEG_LEN_W-1:0] max_segment_next;
  logic  [     NUM_ERR-1:0] int_enable_next;
  logic  [     NUM_ERR-1:0] err_status_next;

  // events with the own upsets merged
  logic  [NUM_COUNTERS-1:0] count_event;
  logic  [COUNT_STEP_W-1:0] count_step              [NUM_COUNTERS];
  logic  [       COUNT_W:0] count_sum               [NUM_COUNTERS];
  logic  [     NUM_ERR-1:0] err_event;

  // voter mismatches
  logic  [             2:0] ready_mismatch;
  logic  [             2:0] ctrl_mismatch;
  logic  [             2:0] retrain_mismatch;
  logic  [             2:0] watchdog_mismatch;
  logic  [             2:0] nak_timeout_mismatch;
  logic  [             2:0] replay_timeout_mismatch;
  logic  [             2:0] max_segment_mismatch;
  logic  [             2:0] int_enable_mismatch;
  logic  [             2:0] err_status_mismatch;
  logic  [             2:0] irq_mismatch;
  logic                     regs_upset;

  word_t                    read_data;
  logic  [     COUNT_W-1:0] count_read;

  // zero wait states once out of reset
  ptd_tmr_reg #(
      .WIDTH(1)
  ) u_ready_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (1'b1),
      .q       (ready_q),
      .mismatch(ready_mismatch)
  );

  assign access   = apb_psel && apb_penable && ready_q;
  assign write_en = access && apb_pwrite && mapped;
  assign read_en  = access && !apb_pwrite && mapped;

  always_comb begin
    for (int b = 0; b < WRITE_W / 8; b++) begin
      strobe_mask[b*8+:8] = {8{apb_pstrb[b]}};
    end
  end

  // address decode
  assign hit_id = apb_paddr == REG_ID;
  assign hit_version = apb_paddr == REG_VERSION;
  assign hit_ctrl = apb_paddr == REG_CTRL;
  assign hit_watchdog = apb_paddr == REG_WATCHDOG;
  assign hit_nak_timeout = apb_paddr == REG_NAK_TIMEOUT;
  assign hit_replay_timeout = apb_paddr == REG_REPLAY_TIMEOUT;
  assign hit_max_segment = apb_paddr == REG_MAX_SEGMENT;
  assign hit_status = apb_paddr == REG_STATUS;
  assign hit_tx_lanes = apb_paddr == REG_TX_LANES;
  assign hit_rx_lanes = apb_paddr == REG_RX_LANES;
  assign hit_err_status = apb_paddr == REG_ERR_STATUS;
  assign hit_int_enable = apb_paddr == REG_INT_ENABLE;

  assign count_index = COUNT_IDX_W'(apb_paddr[APB_ADDR_W-1:2] - REG_COUNT_BASE[APB_ADDR_W-1:2]);
  assign hit_count = (apb_paddr >= REG_COUNT_BASE) && (apb_paddr[1:0] == 2'b00) &&
      (apb_paddr < REG_COUNT_BASE + APB_ADDR_W'(4 * NUM_COUNTERS));

  assign mapped = hit_id || hit_version || hit_ctrl || hit_watchdog || hit_nak_timeout ||
      hit_replay_timeout || hit_max_segment || hit_status || hit_tx_lanes || hit_rx_lanes ||
      hit_err_status || hit_int_enable || hit_count;

  // byte-lane merge of writable fields
  assign ctrl_next = ({scrub_en_q, 1'b0, enable_q} & ~strobe_mask[2:0]) |
      (apb_pwdata[2:0] & strobe_mask[2:0]);
  assign watchdog_next = (watchdog_q & ~strobe_mask[TIMER_W-1:0]) |
      (apb_pwdata[TIMER_W-1:0] & strobe_mask[TIMER_W-1:0]);
  assign nak_timeout_next = (nak_timeout_q & ~strobe_mask[TIMER_W-1:0]) |
      (apb_pwdata[TIMER_W-1:0] & strobe_mask[TIMER_W-1:0]);
  assign replay_timeout_next = (replay_timeout_q & ~strobe_mask[TIMER_W-1:0]) |
      (apb_pwdata[TIMER_W-1:0] & strobe_mask[TIMER_W-1:0]);
  assign max_segment_next = (max_segment_q & ~strobe_mask[SEG_LEN_W-1:0]) |
      (apb_pwdata[SEG_LEN_W-1:0] & strobe_mask[SEG_LEN_W-1:0]);
  assign int_enable_next = (int_enable_q & ~strobe_mask[NUM_ERR-1:0]) |
      (apb_pwdata[NUM_ERR-1:0] & strobe_mask[NUM_ERR-1:0]);

  // control registers
  ptd_tmr_reg #(
      .WIDTH(2),
      .RESET(2'b11)
  ) u_ctrl_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_en && hit_ctrl),
      .d       ({ctrl_next[2], ctrl_next[0]}),
      .q       ({scrub_en_q, enable_q}),
      .mismatch(ctrl_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(1)
  ) u_retrain_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (write_en && hit_ctrl && ctrl_next[1]),
      .q       (retrain_q),
      .mismatch(retrain_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(TIMER_W),
      .RESET(TIMER_W'(WATCHDOG_DEFAULT))
  ) u_watchdog_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_en && hit_watchdog),
      .d       (watchdog_next),
      .q       (watchdog_q),
      .mismatch(watchdog_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(TIMER_W),
      .RESET(TIMER_W'(NAK_TIMEOUT_DEFAULT))
  ) u_nak_timeout_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_en && hit_nak_timeout),
      .d       (nak_timeout_next),
      .q       (nak_timeout_q),
      .mismatch(nak_timeout_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(TIMER_W),
      .RESET(TIMER_W'(REPLAY_TIMEOUT_DEFAULT))
  ) u_replay_timeout_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_en && hit_replay_timeout),
      .d       (replay_timeout_next),
      .q       (replay_timeout_q),
      .mismatch(replay_timeout_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(SEG_LEN_W),
      .RESET(SEG_MAX)
  ) u_max_segment_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_en && hit_max_segment),
      .d       (max_segment_next),
      .q       (max_segment_q),
      .mismatch(max_segment_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(NUM_ERR)
  ) u_int_enable_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_en && hit_int_enable),
      .d       (int_enable_next),
      .q       (int_enable_q),
      .mismatch(int_enable_mismatch)
  );

  // own upsets, counted with those of the other units
  assign regs_upset = |{ready_mismatch, ctrl_mismatch, retrain_mismatch, watchdog_mismatch,
      nak_timeout_mismatch, replay_timeout_mismatch, max_segment_mismatch, int_enable_mismatch,
      err_status_mismatch, irq_mismatch};

  always_comb begin
    count_event = ev_reg_count;
    err_event = ev_reg_err;
    count_event[CNT_UPSET] = ev_reg_count[CNT_UPSET] || regs_upset;
    err_event[ERR_UPSET] = ev_reg_err[ERR_UPSET] || regs_upset;
  end

  // sticky errors, a new event wins over its clear
  always_comb begin
    if (write_en && hit_err_status) begin
      err_status_next = (err_status_q & ~(apb_pwdata[NUM_ERR-1:0] & strobe_mask[NUM_ERR-1:0])) |
          err_event;
    end else begin
      err_status_next = err_status_q | err_event;
    end
  end

  ptd_tmr_reg #(
      .WIDTH(NUM_ERR)
  ) u_err_status_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (err_status_next),
      .q       (err_status_q),
      .mismatch(err_status_mismatch)
  );

  // the decoder counters add the registered number of events of a cycle
  // Only these two take a sum, and it comes from a register. The other counters keep their late event
  // on the enable, so it never enters an adder.
  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count_step[i] = '0;
    end
    count_step[CNT_BUFFER_CORRECT] = ev_reg_corrections;
    count_step[CNT_UNCORRECTABLE]  = ev_reg_uncorrected;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count_sum[i] = {1'b0, count_q[i]} + (COUNT_W + 1)'(count_step[i]);
    end
  end

  // counters, a write of any value clears and an event in that cycle counts
  always_ff @(posedge clk or negedge rst_n.voted_n) begin
    if (!rst_n.voted_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (i == int'(CNT_BUFFER_CORRECT) || i == int'(CNT_UNCORRECTABLE)) begin
          if (write_en && hit_count && count_index == COUNT_IDX_W'(i)) begin
            count_q[i] <= COUNT_W'(count_step[i]);
          end else if (count_step[i] != '0) begin
            count_q[i] <= count_sum[i][COUNT_W] ? COUNT_MAX : count_sum[i][COUNT_W-1:0];
          end
        end else if (write_en && hit_count && count_index == COUNT_IDX_W'(i)) begin
          count_q[i] <= COUNT_W'(count_event[i]);
        end else if (count_event[i] && count_q[i] != COUNT_MAX) begin
          count_q[i] <= count_q[i] + 1'b1;
        end
      end
    end
  end

  ptd_tmr_reg #(
      .WIDTH(1)
  ) u_irq_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (|(err_status_q & int_enable_q)),
      .q       (irq_q),
      .mismatch(irq_mismatch)
  );

  // counter select
  always_comb begin
    count_read = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (count_index == COUNT_IDX_W'(i)) begin
        count_read = count_q[i];
      end
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    unique case (1'b1)
      hit_id: read_data = ID_VALUE;
      hit_version: read_data = word_t'({BUILD_S4, VERSION_VALUE});
      hit_ctrl: read_data = word_t'({scrub_en_q, 1'b0, enable_q});
      hit_watchdog: read_data = word_t'(watchdog_q);
      hit_nak_timeout: read_data = word_t'(nak_timeout_q);
      hit_replay_timeout: read_data = word_t'(replay_timeout_q);
      hit_max_segment: read_data = word_t'(max_segment_q);
      hit_status: read_data = word_t'({fsm_reg_attempt, 3'b000, fsm_reg_session, fsm_reg_state});
      hit_tx_lanes: read_data = word_t'(fsm_reg_tx_mask);
      hit_rx_lanes: read_data = word_t'(fsm_reg_rx_mask);
      hit_err_status: read_data = word_t'(err_status_q);
      hit_int_enable: read_data = word_t'(int_enable_q);
      hit_count: read_data = count_read;
      default: read_data = '0;
    endcase
  end

  assign apb_prdata = read_en ? read_data : '0;
  assign apb_pready = ready_q;
  assign apb_pslverr = access && !mapped;

  // outputs
  assign reg_enable = enable_q;
  assign reg_retrain = retrain_q;
  assign reg_scrub_en = scrub_en_q;
  assign reg_watchdog = watchdog_q;
  assign reg_nak_timeout = nak_timeout_q;
  assign reg_replay_timeout = replay_timeout_q;
  assign reg_max_seg        = (max_segment_q == '0) ? SEG_LEN_W'(1) :
      (max_segment_q > SEG_MAX) ? SEG_MAX : max_segment_q;
  assign irq = irq_q;

endmodule

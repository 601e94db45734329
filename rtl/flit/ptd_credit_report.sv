module ptd_credit_report
  import ptd_pkg::*;
(
    input  logic                                            clk,
    input  ptd_pkg::rst_tree_t                              rst_n,
    input  logic               [  NUM_VC-1:0][CREDIT_W-1:0] vb_up_freed,
    output logic               [    VC_W-1:0]               cr_rt_vc,
    output logic               [CREDIT_W-1:0]               cr_rt_count,
    input  logic                                            rt_cr_sent,
    input  logic                                            fsm_cut,
    input  logic                                            fsm_link_up,
    output logic                                            cr_reg_mismatch
);

  localparam int unsigned PERIOD_W = $clog2(CREDIT_FORCE_PERIOD);
  localparam logic [PERIOD_W-1:0] FORCED_HEADER = PERIOD_W'(CREDIT_FORCE_PERIOD - 1);

  typedef struct packed {
    logic [NUM_VC-1:0][CREDIT_W-1:0] reported;
    logic [NUM_VC-1:0]               force_report;
    logic [PERIOD_W-1:0]             header_count;
    logic [VC_W-1:0]                 rotation;
    logic [VC_W-1:0]                 last_vc;
    logic [VC_W-1:0]                 turn_vc;
    logic [VC_W-1:0]                 present_vc;
    logic                            present_forced;
    logic                            link_up;
  } report_state_t;

  localparam report_state_t RESET_STATE = '{
      reported: '0,
      force_report: '1,
      header_count: '0,
      rotation: '0,
      last_vc: '0,
      turn_vc: '0,
      present_vc: '0,
      present_forced: 1'b0,
      link_up: 1'b0
  };

  report_state_t                              state_q;
  report_state_t                              state_d;
  logic          [  NUM_VC-1:0][CREDIT_W-1:0] reported_q;
  logic          [  NUM_VC-1:0][CREDIT_W-1:0] reported_d;
  logic          [  NUM_VC-1:0]               force_q;
  logic          [  NUM_VC-1:0]               force_d;
  logic          [  NUM_VC-1:0]               dirty;
  logic          [PERIOD_W-1:0]               header_count_q;
  logic          [PERIOD_W-1:0]               header_count_d;
  logic          [    VC_W-1:0]               rotation_q;
  logic          [    VC_W-1:0]               rotation_d;
  logic          [    VC_W-1:0]               last_vc_q;
  logic          [    VC_W-1:0]               last_vc_d;
  logic          [    VC_W-1:0]               turn_vc_q;
  logic          [    VC_W-1:0]               turn_vc_d;
  logic                                       any_dirty;
  logic          [    VC_W-1:0]               next_dirty_vc;
  logic          [    VC_W-1:0]               select_vc;
  logic                                       select_forced;
  logic          [    VC_W-1:0]               present_vc_q;
  logic                                       present_forced_q;
  logic                                       link_up_q;
  logic                                       training_done;
  logic          [         2:0]               state_mismatch;

  assign reported_q       = state_q.reported;
  assign force_q          = state_q.force_report;
  assign header_count_q   = state_q.header_count;
  assign rotation_q       = state_q.rotation;
  assign last_vc_q        = state_q.last_vc;
  assign turn_vc_q        = state_q.turn_vc;
  assign present_vc_q     = state_q.present_vc;
  assign present_forced_q = state_q.present_forced;
  assign link_up_q        = state_q.link_up;

  assign training_done    = fsm_link_up && !link_up_q;

  // state once this cycle's header has gone
  always_comb begin
    reported_d     = reported_q;
    force_d        = force_q;
    header_count_d = header_count_q;
    rotation_d     = rotation_q;
    last_vc_d      = last_vc_q;
    turn_vc_d      = turn_vc_q;
    if (rt_cr_sent) begin
      reported_d[present_vc_q] = cr_rt_count;
      force_d[present_vc_q]    = 1'b0;
      header_count_d           = header_count_q + PERIOD_W'(1);
      last_vc_d                = present_vc_q;
      if (present_forced_q) begin
        rotation_d = rotation_q + VC_W'(1);
      end else begin
        turn_vc_d = present_vc_q;
      end
    end
    if (training_done) begin
      force_d = '1;
    end
    if (fsm_cut) begin
      header_count_d = '0;
      rotation_d     = '0;
    end
  end

  // a forced header leaves the round-robin turn alone, because moving the turn back behind a dirty channel
  // would delay that channel by up to three more headers
  always_comb begin
    logic [VC_W-1:0] candidate;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      dirty[vc] = force_d[vc] || vb_up_freed[vc] != reported_d[vc];
    end
    any_dirty     = 1'b0;
    next_dirty_vc = turn_vc_d;
    for (int step = 1; step <= NUM_VC; step++) begin
      candidate = turn_vc_d + VC_W'(step);
      if (!any_dirty && dirty[candidate]) begin
        any_dirty     = 1'b1;
        next_dirty_vc = candidate;
      end
    end
    select_forced = header_count_d == FORCED_HEADER;
    if (select_forced) begin
      select_vc = rotation_d;
    end else if (any_dirty) begin
      select_vc = next_dirty_vc;
    end else begin
      select_vc = last_vc_d;
    end
  end

  always_comb begin
    state_d.reported       = reported_d;
    state_d.force_report   = force_d;
    state_d.header_count   = header_count_d;
    state_d.rotation       = rotation_d;
    state_d.last_vc        = last_vc_d;
    state_d.turn_vc        = turn_vc_d;
    state_d.present_vc     = select_vc;
    state_d.present_forced = select_forced;
    state_d.link_up        = fsm_link_up;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(report_state_t)),
      .RESET(RESET_STATE)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  assign cr_rt_vc    = present_vc_q;
  assign cr_rt_count = vb_up_freed[present_vc_q];

  assign cr_reg_mismatch = |state_mismatch;

endmodule

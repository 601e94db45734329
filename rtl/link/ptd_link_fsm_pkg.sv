package ptd_link_fsm_pkg;
  import ptd_pkg::*;

  // cause codes carried in RETRAIN and LOSS
  localparam logic [3:0] CAUSE_NONE = 4'd0;
  localparam logic [3:0] CAUSE_WATCHDOG = 4'd1;
  localparam logic [3:0] CAUSE_REGISTER = 4'd2;
  localparam logic [3:0] CAUSE_UNCORRECTABLE = 4'd3;
  localparam logic [3:0] CAUSE_LINK_FAILED = 4'd4;

  // order of the sideband steps, also the message type numbers
  localparam logic [2:0] STEP_NONE = 3'd0;
  localparam logic [2:0] STEP_HELLO = 3'd1;
  localparam logic [2:0] STEP_REPORT = 3'd2;
  localparam logic [2:0] STEP_DESKEW = 3'd3;
  localparam logic [2:0] STEP_LINK_UP = 3'd4;
  localparam logic [2:0] STEP_ACTIVE = 3'd5;

  localparam int unsigned LANE_COUNT_W = $clog2(PHY_LANES + 1);

  // complete state of one copy
  typedef struct packed {
    link_state_e          state;
    logic [TIMER_W-1:0]   step_timer;
    logic [TIMER_W-1:0]   ack_timer;
    logic [TIMER_W-1:0]   rx_timer;
    logic [ATTEMPT_W-1:0] attempt;
    logic [PHY_LANES-1:0] tx_mask;
    logic [PHY_LANES-1:0] rx_mask;
    logic                 session;
    logic                 notice;
    sb_type_e             notice_type;
    logic [3:0]           cause;
    logic                 own_done;
    logic                 peer_hello;
    logic                 peer_report;
    logic                 peer_deskew;
    logic                 peer_link_up;
    logic                 test_armed;
    logic                 deskew_armed;
    logic                 deskewed;
    logic                 rx_flit_ok;
    logic                 repair_counted;
    logic                 req_valid;
    sb_type_e             req_type;
    logic                 ans_valid;
    sb_type_e             ans_type;
    lane_tx_mode_e        tx_mode;
    lane_rx_mode_e        rx_mode;
    logic                 cut;
    logic                 rx_restart;
    logic                 resume;
    logic                 link_up;
    logic                 retrain;
    logic                 lane_repair;
    logic                 train_attempt;
    logic                 sb_error;
    logic                 link_failed;
  } link_fsm_state_t;

  localparam int unsigned LINK_FSM_STATE_W = $bits(link_fsm_state_t);

  function automatic logic [TIMER_W-1:0] step_limit(input link_state_e state);
    unique case (state)
      LINK_HELLO:       return TIMER_W'(HELLO_TIMEOUT);
      LINK_LANE_TEST:   return TIMER_W'(LANE_TEST_TIMEOUT);
      LINK_LANE_REPORT: return TIMER_W'(LANE_REPORT_TIMEOUT);
      LINK_DESKEW:      return TIMER_W'(DESKEW_TIMEOUT);
      LINK_LINK_UP:     return TIMER_W'(LINK_UP_TIMEOUT);
      LINK_BACKOFF:     return TIMER_W'(BACKOFF_CYCLES);
      default:          return '1;
    endcase
  endfunction

  function automatic logic [2:0] step_of(input link_state_e state);
    unique case (state)
      LINK_HELLO:       return STEP_HELLO;
      LINK_LANE_TEST:   return STEP_REPORT;
      LINK_LANE_REPORT: return STEP_REPORT;
      LINK_DESKEW:      return STEP_DESKEW;
      LINK_LINK_UP:     return STEP_LINK_UP;
      LINK_ACTIVE:      return STEP_ACTIVE;
      default:          return STEP_NONE;
    endcase
  endfunction

  function automatic logic [LANE_COUNT_W-1:0] lane_count(input logic [PHY_LANES-1:0] mask);
    logic [LANE_COUNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < PHY_LANES; i++) begin
      count = count + LANE_COUNT_W'(mask[i]);
    end
    return count;
  endfunction

  function automatic logic mask_usable(input logic [PHY_LANES-1:0] mask);
    return lane_count(mask) >= LANE_COUNT_W'(DATA_LANES);
  endfunction

  // a spare is in use when one of lanes 0..15 is missing
  function automatic logic mask_repaired(input logic [DATA_LANES-1:0] low_lanes);
    return low_lanes != '1;
  endfunction

endpackage

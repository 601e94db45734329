package ptd_pkg;

  // phy boundary
  localparam int unsigned PHY_LANES = 18;
  localparam int unsigned DATA_LANES = 16;
  localparam int unsigned SPARE_LANES = PHY_LANES - DATA_LANES;
  localparam int unsigned LANE_W = 16;
  localparam int unsigned LANE_IDX_W = $clog2(PHY_LANES);

  // beats, qwords and flits
  localparam int unsigned BEAT_W = DATA_LANES * LANE_W;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BYTE_CNT_W = $clog2(BEAT_BYTES);
  localparam int unsigned QWORD_W = 64;
  localparam int unsigned QWORDS_PER_BEAT = BEAT_W / QWORD_W;
  localparam int unsigned BEATS_PER_FLIT = 4;
  localparam int unsigned FLIT_BEAT_W = $clog2(BEATS_PER_FLIT);
  localparam int unsigned FLIT_BYTES = BEATS_PER_FLIT * BEAT_BYTES;
  localparam int unsigned PAYLOAD_QWORDS = 15;
  localparam int unsigned PAYLOAD_BYTES = PAYLOAD_QWORDS * 8;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned HDR_W = 32;

  // sequence numbers and replay
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned REPLAY_SLOTS = 32;
  localparam int unsigned SLOT_W = $clog2(REPLAY_SLOTS);
  localparam int unsigned REPLAY_BANKS = 4;
  localparam int unsigned REPLAY_ROWS = 128;
  localparam int unsigned REPLAY_ROW_W = $clog2(REPLAY_ROWS);
  localparam int unsigned ECC_W = 8;
  localparam int unsigned CODE_W = QWORD_W + ECC_W;

  // virtual channels and credits
  localparam int unsigned NUM_VC = 4;
  localparam int unsigned VC_W = $clog2(NUM_VC);
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned RX_DEPTH = 128;
  localparam int unsigned RX_PTR_W = $clog2(RX_DEPTH);
  localparam int unsigned MAX_SEG_BEATS = 8;
  localparam int unsigned SEG_LEN_W = 4;
  localparam int unsigned INGRESS_DEPTH = 2 * MAX_SEG_BEATS;
  localparam int unsigned CREDIT_FORCE_PERIOD = 8;

  // axi
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = BEAT_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_OUTSTANDING = 32;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // lane patterns
  localparam logic [LANE_W-1:0] ALIGN_WORD = 16'hF628;
  localparam logic [LANE_W-1:0] MARKER_WORD = 16'hE41B;
  localparam int unsigned PRBS_W = 15;
  localparam int unsigned SCRAMBLE_W = 23;
  localparam int unsigned ALIGN_LOCK_WORDS = 8;
  localparam int unsigned PRBS_WINDOW_WORDS = 512;
  localparam int unsigned PRBS_ERR_MAX = 8;
  localparam int unsigned DESKEW_LEAD_WORDS = 32;
  localparam int unsigned DESKEW_DEPTH = 8;

  // training and timeouts, in cycles of clk
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned HELLO_TIMEOUT = 1536;
  localparam int unsigned LANE_TEST_TIMEOUT = 1280;
  localparam int unsigned LANE_REPORT_TIMEOUT = 1536;
  localparam int unsigned DESKEW_TIMEOUT = 1536;
  localparam int unsigned LINK_UP_TIMEOUT = 1536;
  localparam int unsigned BACKOFF_CYCLES = 512;
  localparam int unsigned MAX_ATTEMPTS = 8;
  localparam int unsigned ATTEMPT_W = 4;
  localparam int unsigned WATCHDOG_DEFAULT = 1024;
  localparam int unsigned NAK_TIMEOUT_DEFAULT = 256;
  localparam int unsigned REPLAY_TIMEOUT_DEFAULT = 384;
  localparam int unsigned SCRUB_PASS_LIMIT = 8192;

  // sideband
  localparam int unsigned SB_MSG_W = 64;
  localparam int unsigned SB_CRC_W = 8;
  localparam logic [SB_CRC_W-1:0] SB_CRC_POLY = 8'h07;
  localparam logic [SB_CRC_W-1:0] SB_CRC_INIT = 8'hFF;
  localparam int unsigned SB_CLK_DIV = 4;
  localparam int unsigned SB_GAP_CYCLES = 32;
  localparam int unsigned SB_REPEAT_CYCLES = 384;

  // counters
  localparam int unsigned COUNT_W = 32;

  // reset nets, copy_n[k] clears copy k of every voted register, voted_n the plain counters
  typedef struct packed {
    logic       voted_n;
    logic [2:0] copy_n;
  } rst_tree_t;

  // flit header
  typedef enum logic [1:0] {
    FLIT_IDLE  = 2'd0,
    FLIT_DATA  = 2'd1,
    FLIT_RSVD2 = 2'd2,
    FLIT_RSVD3 = 2'd3
  } flit_type_e;

  typedef struct packed {
    logic [2:0]          reserved;
    logic [CREDIT_W-1:0] credit_count;
    logic [VC_W-1:0]     credit_vc;
    logic [SEQ_W-1:0]    ack;
    logic [SEQ_W-1:0]    seq;
    logic                nak;
    flit_type_e          ftype;
  } flit_hdr_t;

  // segment header qword, never zero because valid is set
  typedef struct packed {
    logic [41:0]           reserved;
    logic [AXI_ID_W-1:0]   id;
    logic                  kind;
    logic                  flags;
    logic [BYTE_CNT_W-1:0] last_bytes;
    logic [SEG_LEN_W-1:0]  len;
    logic                  eop;
    logic                  sop;
    logic [VC_W-1:0]       vc;
    logic                  valid;
  } seg_hdr_t;

  // flag qword after a memory-mapped beat
  typedef struct packed {
    logic [28:0]           reserved;
    logic                  last;
    logic [1:0]            resp;
    logic [AXI_STRB_W-1:0] strb;
  } flag_qword_t;

  // header beat of a memory-mapped packet (AW, AR or B)
  typedef struct packed {
    logic [BEAT_W-102:0]   reserved;
    logic [1:0]            resp;
    logic [AXI_ID_W-1:0]   id;
    logic [3:0]            region;
    logic [3:0]            qos;
    logic [2:0]            prot;
    logic [3:0]            cache;
    logic                  lock;
    logic [1:0]            burst;
    logic [2:0]            size;
    logic [7:0]            len;
    logic [AXI_ADDR_W-1:0] addr;
  } mm_hdr_t;

  // packet kinds carried in the segment header
  localparam logic KIND_WRITE = 1'b0;
  localparam logic KIND_READ = 1'b1;

  // axi responses and bursts
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // channel assignment of the two builds
  localparam int unsigned VC_MS_REQ = 0;
  localparam int unsigned VC_MS_RSP = 1;
  localparam int unsigned VC_MS_STREAM0 = 2;
  localparam int unsigned VC_MS_STREAM1 = 3;

  // payload code words, check bits above the data
  localparam int unsigned BEAT_CODE_W = QWORDS_PER_BEAT * CODE_W;
  typedef logic [CODE_W-1:0] qword_code_t;
  typedef qword_code_t [QWORDS_PER_BEAT-1:0] beat_code_t;

  // transmit channel port, bridge to link core
  typedef struct packed {
    logic [SEG_LEN_W-1:0]     held;
    logic                     eop_held;
    logic                     sop;
    logic [MAX_SEG_BEATS-1:0] flag_mask;
    logic [AXI_ID_W-1:0]      id;
    logic                     kind;
    logic [BYTE_CNT_W-1:0]    last_bytes;
  } txc_offer_t;

  typedef struct packed {
    beat_code_t  data;
    qword_code_t flag;
  } txc_beat_t;

  // transmit channel port, link core to bridge
  typedef struct packed {
    logic                 grant;
    logic [SEG_LEN_W-1:0] grant_len;
    logic                 pop;
  } txc_ctrl_t;

  // side fields of a receive buffer entry
  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic [BYTE_CNT_W-1:0] last_bytes;
    logic                  kind;
    logic [AXI_ID_W-1:0]   id;
    logic                  abort;
  } rx_tag_t;

  // check bits are those of the qword code over the zero-extended tag
  typedef struct packed {
    logic [ECC_W-1:0] check;
    rx_tag_t          tag;
  } rx_tag_code_t;

  // receive buffer entry, link core to bridge
  typedef struct packed {
    beat_code_t   data;
    qword_code_t  flag;
    rx_tag_code_t tag;
    logic         data_bad;
    logic         tag_bad;
  } rx_entry_t;

  // the code words of an entry alone, as a buffer's output stage holds them
  typedef struct packed {
    beat_code_t   data;
    qword_code_t  flag;
    rx_tag_code_t tag;
  } rx_code_entry_t;

  // segment chosen by the arbiter, handed to the packer
  typedef struct packed {
    logic [VC_W-1:0]       vc;
    logic [SEG_LEN_W-1:0]  len;
    logic                  sop;
    logic                  eop;
    logic                  flags;
    logic [BYTE_CNT_W-1:0] last_bytes;
    logic                  kind;
    logic [AXI_ID_W-1:0]   id;
  } seg_desc_t;

  // lane modes
  typedef enum logic [1:0] {
    LANE_TX_OFF   = 2'd0,
    LANE_TX_ALIGN = 2'd1,
    LANE_TX_PRBS  = 2'd2,
    LANE_TX_LINK  = 2'd3
  } lane_tx_mode_e;

  typedef enum logic [1:0] {
    LANE_RX_OFF   = 2'd0,
    LANE_RX_ALIGN = 2'd1,
    LANE_RX_TEST  = 2'd2,
    LANE_RX_LINK  = 2'd3
  } lane_rx_mode_e;

  // link state as seen in the status register
  typedef enum logic [3:0] {
    LINK_DISABLED    = 4'd0,
    LINK_HELLO       = 4'd1,
    LINK_LANE_TEST   = 4'd2,
    LINK_LANE_REPORT = 4'd3,
    LINK_DESKEW      = 4'd4,
    LINK_LINK_UP     = 4'd5,
    LINK_ACTIVE      = 4'd6,
    LINK_BACKOFF     = 4'd7,
    LINK_FAILED      = 4'd8
  } link_state_e;

  // sideband messages
  typedef enum logic [3:0] {
    SB_NONE        = 4'd0,
    SB_HELLO       = 4'd1,
    SB_LANE_REPORT = 4'd2,
    SB_DESKEW_DONE = 4'd3,
    SB_LINK_UP     = 4'd4,
    SB_RETRAIN     = 4'd5,
    SB_LOSS        = 4'd6
  } sb_type_e;

  typedef struct packed {
    logic [SB_CRC_W-1:0]  crc;
    logic [23:0]          reserved;
    logic [ATTEMPT_W-1:0] attempt;
    logic [3:0]           cause;
    logic [PHY_LANES-1:0] lane_mask;
    logic                 session;
    logic                 answer;
    sb_type_e             mtype;
  } sb_msg_t;

  // apb register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_WATCHDOG = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_NAK_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_REPLAY_TIMEOUT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_MAX_SEGMENT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_TX_LANES = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RX_LANES = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_BASE = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h5054_4432;
  localparam logic [7:0] VERSION_VALUE = 8'h01;

  // counters, index into the counter block at REG_COUNT_BASE + 4 * index
  typedef enum logic [4:0] {
    CNT_CRC_ERROR      = 5'd0,
    CNT_NAK_SENT       = 5'd1,
    CNT_NAK_RECEIVED   = 5'd2,
    CNT_REPLAY         = 5'd3,
    CNT_RETRAIN        = 5'd4,
    CNT_LANE_REPAIR    = 5'd5,
    CNT_SCRUB_CORRECT  = 5'd6,
    CNT_UNCORRECTABLE  = 5'd7,
    CNT_TMR_MISMATCH0  = 5'd8,
    CNT_TMR_MISMATCH1  = 5'd9,
    CNT_TMR_MISMATCH2  = 5'd10,
    CNT_SB_ERROR       = 5'd11,
    CNT_LOSS_VC0       = 5'd12,
    CNT_LOSS_VC1       = 5'd13,
    CNT_LOSS_VC2       = 5'd14,
    CNT_LOSS_VC3       = 5'd15,
    CNT_REPLAY_CORRECT = 5'd16,
    CNT_TRAIN_ATTEMPT  = 5'd17,
    CNT_FLIT_SENT      = 5'd18,
    CNT_FLIT_RECEIVED  = 5'd19,
    CNT_BUFFER_CORRECT = 5'd20,
    CNT_UPSET          = 5'd21
  } count_e;

  localparam int unsigned NUM_COUNTERS = 22;

  // sticky error bits, W1C, also the interrupt sources
  localparam int unsigned ERR_LOSS = 0;
  localparam int unsigned ERR_LINK_FAILED = 1;
  localparam int unsigned ERR_UNCORRECTABLE = 2;
  localparam int unsigned ERR_CRC = 3;
  localparam int unsigned ERR_TMR = 4;
  localparam int unsigned ERR_SIDEBAND = 5;
  localparam int unsigned ERR_KEEP = 6;
  localparam int unsigned ERR_LINK_UP = 7;
  localparam int unsigned ERR_RETRAIN = 8;
  localparam int unsigned ERR_CORRECTED = 9;
  localparam int unsigned ERR_UPSET = 10;
  localparam int unsigned NUM_ERR = 11;

  // per-lane lfsr seeds
  function automatic logic [PRBS_W-1:0] prbs_seed(input int unsigned lane);
    return 15'h7FFF ^ PRBS_W'(lane << 3);
  endfunction

  function automatic logic [SCRAMBLE_W-1:0] scramble_seed(input int unsigned lane);
    return 23'h7F_FFFF ^ SCRAMBLE_W'(lane << 4);
  endfunction

endpackage

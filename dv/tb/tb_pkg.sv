`timescale 1ns / 1ps

package tb_pkg;

  // link
  localparam int Dies = 2;
  localparam int MaxStreams = 4;
  localparam int PhyLanes = 18;
  localparam int LogicalLanes = 16;
  localparam int LaneWidth = 16;
  localparam int BeatBytes = 32;
  localparam int BeatWidth = 256;
  localparam logic [15:0] AlignWord = 16'hF628;
  localparam logic [15:0] MarkerWord = 16'hE41B;
  localparam realtime ClockPeriod = 15.625ns;

  // axi
  localparam int IdWidth = 6;
  localparam int AddrWidth = 64;
  localparam logic [1:0] BurstFixed = 2'd0;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam logic [1:0] BurstWrap = 2'd2;
  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlverr = 2'd2;

  // registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegWatchdog = 12'h00C;
  localparam logic [11:0] RegMaxSegment = 12'h018;
  localparam logic [11:0] RegStatus = 12'h020;
  localparam logic [11:0] RegTxLanes = 12'h024;
  localparam logic [11:0] RegRxLanes = 12'h028;
  localparam logic [11:0] RegErrStatus = 12'h030;
  localparam logic [11:0] RegIntEnable = 12'h034;
  localparam logic [11:0] RegCount = 12'h100;
  localparam logic [31:0] IdValue = 32'h5054_4432;
  localparam logic [3:0] StateHello = 4'd1;
  localparam logic [3:0] StateLaneTest = 4'd2;
  localparam logic [3:0] StateLaneReport = 4'd3;
  localparam logic [3:0] StateDeskew = 4'd4;
  localparam logic [3:0] StateLinkUp = 4'd5;
  localparam logic [3:0] StateActive = 4'd6;
  localparam logic [3:0] StateBackoff = 4'd7;
  localparam logic [3:0] StateFailed = 4'd8;
  localparam int TrainLimit = 7936;
  localparam int ErrSessionLost = 0;
  localparam int ErrLinkFailed = 1;
  localparam int ErrUncorrectable = 2;
  localparam int ErrTmr = 4;
  localparam int ErrCorrected = 9;
  localparam int ErrUpset = 10;
  localparam int CountCrcErrors = 0;
  localparam int CountReplays = 3;
  localparam int CountRetrains = 4;
  localparam int CountRepairs = 5;
  localparam int CountScrubCorrect = 6;
  localparam int CountUncorrectable = 7;
  localparam int CountTmrMismatch0 = 8;
  localparam int CountLoss0 = 12;
  localparam int CountReplayCorrect = 16;
  localparam int CountAttempts = 17;
  localparam int CountGoodFlits = 19;
  localparam int CountBufferCorrect = 20;
  localparam int CountUpset = 21;

  // units of the upset injector, in the order of its register table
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
  localparam int UpsetUnits = 16;

  // ptd_tmr_reg instances seen by their bound probes, and those with no upset site or more than one
  int voted_registers = 0;
  string voted_unmatched[$];

  // stored words of the upset injector
  localparam int WordRx = 0;
  localparam int WordIngress = 1;
  localparam int WordReplay = 2;
  localparam int WordWidthMax = 512;
  localparam int ReplayBanks = 4;
  localparam int ReplaySlots = 32;
  localparam int SlotQwords = 15;

  // stream source and sink control
  typedef struct packed {
    logic [31:0] packets;
    logic [12:0] min_bytes;
    logic [12:0] max_bytes;
    logic [6:0]  valid_percent;
    logic        pause;
    logic [31:0] stop_beat;
  } axis_source_cfg_t;

  typedef struct packed {
    logic [6:0] ready_percent;
    logic       external;
  } axis_sink_cfg_t;

  typedef struct packed {
    logic [31:0] packets;
    logic [31:0] beats;
    logic        mid_packet;
  } axis_source_stat_t;

  typedef struct packed {
    logic [63:0] bytes;
    logic [31:0] packets;
    logic [31:0] errors;
  } axis_sink_stat_t;

  // manager and memory control
  typedef struct packed {
    logic [31:0] transactions;
    logic [5:0]  id_range;
    logic [6:0]  valid_percent;
    logic [6:0]  ready_percent;
    logic [6:0]  partial_percent;
    logic [4:0]  max_length_log;
    logic        write_only;
    logic        read_only;
    logic        incr_only;
    logic [7:0]  incr_len;
    logic [2:0]  incr_size;
    logic [5:0]  open_limit;
    logic [31:0] w_stop;
  } axi_manager_cfg_t;

  typedef struct packed {
    logic [31:0] issued;
    logic [31:0] completed;
    logic [31:0] errors;
    logic [31:0] b_responses;
    logic [7:0]  most_reads;
    logic [7:0]  most_writes;
    logic [31:0] w_leads;
  } axi_manager_stat_t;

  typedef struct packed {
    logic [6:0] ready_percent;
    logic [6:0] valid_percent;
    logic [7:0] max_delay;
    logic       whole_bursts;
  } axi_memory_cfg_t;

  // reference model
  import "DPI-C" function void tbm_init();
  import "DPI-C" function void tbm_loss_begin();
  import "DPI-C" function void tbm_loss_end();
  import "DPI-C" function void tbm_cut(
    input int die,
    input longint now,
    input longint slack
  );
  import "DPI-C" function void tbm_die_reset(
    input int die,
    input longint now,
    input longint slack
  );
  import "DPI-C" function void tbm_axi_failed(
    input int die,
    input int on,
    input longint now
  );
  import "DPI-C" function void tbm_axi_wlast(
    input int die,
    input longint now
  );
  import "DPI-C" function void tbm_axi_accept(
    input int die,
    input int is_read,
    input longint now
  );
  import "DPI-C" function void tbm_axis_abandon(
    input int die,
    input int ch
  );
  import "DPI-C" function void tbm_axis_sent(
    input int die,
    input int ch,
    input bit [255:0] data,
    input int keep,
    input int last,
    input longint now
  );
  import "DPI-C" function int tbm_axis_recv(
    input int die,
    input int ch,
    input bit [255:0] data,
    input int keep,
    input int last,
    input int user
  );
  import "DPI-C" function int tbm_axis_beat_bytes(
    input int die,
    input int ch,
    input longint beat
  );
  import "DPI-C" function int tbm_axis_damage(
    input int die,
    input int ch,
    input longint beat,
    input int kind,
    input int qword
  );
  import "DPI-C" function int tbm_axis_pending(
    input int die,
    input int ch
  );
  import "DPI-C" function int tbm_lanes(
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int beat
  );
  import "DPI-C" function int tbm_mem_resp(input longint addr);
  import "DPI-C" function int tbm_axi_conflict(
    input int die,
    input int is_write,
    input longint addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function void tbm_axi_write(
    input int die,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int attr
  );
  import "DPI-C" function void tbm_axi_wbeat(
    input int die,
    input bit [255:0] data,
    input int strb,
    input int last
  );
  import "DPI-C" function void tbm_axi_read(
    input int die,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int attr
  );
  import "DPI-C" function int tbm_axi_b(
    input int die,
    input int id,
    input int resp,
    input longint started
  );
  import "DPI-C" function int tbm_axi_r(
    input int die,
    input int id,
    input bit [255:0] data,
    input int resp,
    input int last,
    input longint started
  );
  import "DPI-C" function int tbm_axi_outstanding(input int die);
  import "DPI-C" function int tbm_mem_aw(
    input int die,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int attr
  );
  import "DPI-C" function int tbm_mem_ar(
    input int die,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int attr
  );
  import "DPI-C" function int tbm_mem_w(
    input int die,
    input bit [255:0] data,
    input int strb,
    input int last
  );
  import "DPI-C" function void tbm_mem_write(
    input int die,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int beat,
    input bit [255:0] data,
    input int strb
  );
  import "DPI-C" function void tbm_mem_read(
    input int die,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int beat,
    output bit [255:0] data
  );
  import "DPI-C" function longint tbm_stream_count(
    input int die,
    input int ch,
    input int what
  );
  import "DPI-C" function longint tbm_mm_count(
    input int die,
    input int what
  );
  import "DPI-C" function int tbm_final();

  // wire checker
  import "DPI-C" function void tbw_init();
  import "DPI-C" function void tbw_word(
    input int dir,
    input int valid,
    input bit [287:0] data
  );
  import "DPI-C" function longint tbw_stat(
    input int dir,
    input int what
  );
  import "DPI-C" function void tbw_report(input int dir);
  import "DPI-C" function void tbw_tx_word(
    input int dir,
    input bit [287:0] data,
    output bit [287:0] flip
  );
  import "DPI-C" function void tbw_cut(input int dir);
  import "DPI-C" function void tbw_target(
    input int dir,
    input int kind,
    input int seq,
    input int index
  );
  import "DPI-C" function longint tbw_tx_stat(
    input int dir,
    input int what
  );
  import "DPI-C" function longint tbw_tx_slot(
    input int dir,
    input int slot
  );
  import "DPI-C" function void tbw_tx_report(input int dir);
  localparam int WireGood = 0;
  localparam int WireBad = 1;
  localparam int WireInverted = 2;
  localparam int WireIdle = 3;
  localparam int WireData = 4;
  localparam int WireNew = 5;
  localparam int WireReplayed = 6;
  localparam int WireNak = 7;
  localparam int WireProtocol = 8;
  localparam int WireTrainings = 9;
  localparam int WireNakAck = 17;
  localparam int WireLastAck = 18;

  // transmit side of the wire checker
  localparam int TxFlits = 0;
  localparam int TxData = 1;
  localparam int TxNew = 2;
  localparam int TxReplayed = 3;
  localparam int TxReplays = 4;
  localparam int TxRestarts = 5;
  localparam int TxInverted = 6;
  localparam int TxBad = 7;
  localparam int TxSeqErrors = 8;
  localparam int TxCorrupted = 9;
  localparam int TxNewest = 10;
  localparam int TxTrainings = 11;
  localparam int TxSessions = 12;
  localparam int TxFirstSeq = 13;
  localparam int TxReplayStart = 14;
  localparam int TargetNew = 1;
  localparam int TargetReplayed = 2;
  localparam int TargetNak = 3;

  // every unit draws from its own generator, seeded from +seed and its place in the bench, because the
  // simulators need not give two instances of one module different $urandom streams.
  class random_source;
    longint unsigned state;

    function new(input int unit, input int index);
      int seed;
      seed = 1;
      void'($value$plusargs("seed=%d", seed));
      state = (longint'(seed) + 64'd1) * 64'h9E37_79B9_7F4A_7C15 ^ (longint'(unit) << 40) ^
          (longint'(index) << 20);
      if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
      for (int k = 0; k < 8; k++) void'(draw());
    endfunction

    function int unsigned draw();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function bit chance(input int percent);
      return (draw() % 100) < percent;
    endfunction
  endclass

endpackage

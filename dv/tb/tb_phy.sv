`timescale 1ns / 1ps

module tb_phy #(
    parameter int Direction = 0
) (
    input  logic                                                      tx_clk,
    input  logic        [tb_pkg::PhyLanes-1:0][tb_pkg::LaneWidth-1:0] tx_data,
    input  logic                                                      tx_valid,
    input  logic                                                      rx_clk,
    output logic        [tb_pkg::PhyLanes-1:0][tb_pkg::LaneWidth-1:0] rx_data,
    output logic                                                      rx_valid,
    input  logic        [tb_pkg::PhyLanes-1:0]                        stuck_zero,
    input  logic        [tb_pkg::PhyLanes-1:0]                        stuck_one,
    input  int unsigned                                               error_ppm,
    input  logic                                                      sb_tx_clk,
    input  logic                                                      sb_tx_data,
    output logic                                                      sb_rx_clk,
    output logic                                                      sb_rx_data
);
  import tb_pkg::*;

  random_source rng;
  random_source rng_rx;

  typedef logic [PhyLanes-1:0][LaneWidth-1:0] lanes_t;

  localparam int HistoryWords = 16;
  localparam int SidebandBits = 64;
  localparam int SidebandTypeBits = 4;
  localparam int SidebandCorruptBit = 58;
  localparam int SidebandIdleCycles = 12;

  int slip[PhyLanes];
  int skew[PhyLanes];
  int latency = 2;
  int gap_ppm = 0;
  int unsigned static_ppm = 0;
  logic [PhyLanes-1:0] static_zero = '0;
  logic [PhyLanes-1:0] static_one = '0;
  logic [LaneWidth-1:0] history[PhyLanes][HistoryWords];
  logic [LaneWidth-1:0] previous[PhyLanes];
  lanes_t words[$];
  realtime stamps[$];
  int max_depth = 0;
  longint errors_injected = 0;
  longint gaps_injected = 0;

  // faults set by the tests at run time
  bit hold_valid = 1'b0;
  int extra_skew[PhyLanes] = '{default: 0};
  logic [15:0] sideband_drop_types = '0;
  logic [15:0] sideband_corrupt_types = '0;
  logic [31:0] sideband_hold_kinds = '0;
  logic [63:0] sideband_inject_message = '0;
  int sideband_inject_wanted = 0;
  longint words_lost = 0;

  // knobs
  initial begin
    int slip_arg, skew_arg;
    rng = new(1, Direction);
    rng_rx = new(1, 10 + Direction);
    slip_arg = 0;
    skew_arg = 0;

    void'($value$plusargs("phy_slip=%d", slip_arg));
    void'($value$plusargs("phy_skew=%d", skew_arg));
    void'($value$plusargs("phy_latency=%d", latency));
    void'($value$plusargs("phy_gap_ppm=%d", gap_ppm));
    sideband_log = $test$plusargs("sideband_log");
    void'($value$plusargs("phy_error_ppm=%d", static_ppm));
    void'($value$plusargs($sformatf("phy%0d_stuck_zero=%%h", Direction), static_zero));
    void'($value$plusargs($sformatf("phy%0d_stuck_one=%%h", Direction), static_one));
    for (int p = 0; p < PhyLanes; p++) begin
      slip[p] = slip_arg < 0 ? int'(rng.draw() % 16) : slip_arg;
      skew[p] = skew_arg > 0 ? int'(rng.draw() % (skew_arg + 1)) : 0;
      previous[p] = '0;
      for (int k = 0; k < HistoryWords; k++) history[p][k] = '0;
    end
    $write("phy %0d: latency %0d, stuck %05h %05h, slip", Direction, latency, static_zero,
           static_one);
    for (int p = 0; p < PhyLanes; p++) $write(" %0d", slip[p]);
    $write(", skew");
    for (int p = 0; p < PhyLanes; p++) $write(" %0d", skew[p]);
    $display("");
  end

  // transmit side
  always @(posedge tx_clk) begin
    if (tx_valid === 1'b1 && hold_valid) begin
      bit [PhyLanes*LaneWidth-1:0] flip;
      tbw_tx_word(Direction, tx_data, flip);
      words_lost++;
    end else if (tx_valid === 1'b1) begin
      lanes_t out;
      bit [PhyLanes*LaneWidth-1:0] flip;
      // a flit chosen by the test is corrupted before the lane faults
      tbw_tx_word(Direction, tx_data, flip);
      for (int p = 0; p < PhyLanes; p++) begin
        logic [LaneWidth-1:0] word, delayed;
        logic [2*LaneWidth-1:0] pair;
        int lag;
        word = tx_data[p] ^ flip[LaneWidth*p+:LaneWidth];
        lag  = skew[p] + extra_skew[p];
        if (lag >= HistoryWords) lag = HistoryWords;
        delayed = lag == 0 ? word : history[p][lag-1];
        for (int k = HistoryWords - 1; k > 0; k--) history[p][k] = history[p][k-1];
        history[p][0] = word;
        pair = {delayed, previous[p]} >> (LaneWidth - slip[p]);
        previous[p] = delayed;
        out[p] = pair[LaneWidth-1:0];
        if (stuck_zero[p] || static_zero[p]) out[p] = '0;
        else if (stuck_one[p] || static_one[p]) out[p] = '1;
      end
      if ((error_ppm != 0 || static_ppm != 0) &&
          (rng.draw() % 1000000) < (error_ppm > static_ppm ? error_ppm : static_ppm)) begin
        int lane, bit_index;
        lane = int'(rng.draw() % PhyLanes);
        bit_index = int'(rng.draw() % LaneWidth);
        out[lane][bit_index] = ~out[lane][bit_index];
        errors_injected++;
      end
      words.push_back(out);
      stamps.push_back($realtime);
      if (words.size() > max_depth) max_depth = words.size();
    end
  end

  // receive side
  initial begin
    rx_valid = 1'b0;
    rx_data  = '0;
  end

  always @(posedge rx_clk) begin
    logic take;
    take = words.size() > 0 && $realtime - stamps[0] >= (latency - 0.5) * ClockPeriod;
    if (take && gap_ppm != 0 && (rng_rx.draw() % 1000000) < gap_ppm) begin
      take = 1'b0;
      gaps_injected++;
    end
    if (take) begin
      rx_data  <= words[0];
      rx_valid <= 1'b1;
      tbw_word(Direction, 1, words[0]);
      void'(words.pop_front());
      void'(stamps.pop_front());
    end else begin
      rx_valid <= 1'b0;
    end
  end

  // sideband
  // The wire passes through unchanged unless a test drops or corrupts the messages of chosen types. A drop
  // holds the clock low from the first bit after the type, so the receiver sees a short message and restarts.
  // A hold drops the messages of chosen kinds, a kind being the type and the answer bit (requests of type t at
  // bit t, answers at bit 16 + t), from the first bit after the answer bit. The controls change only while the
  // clock is low.
  logic sideband_clock_last = 1'b0;
  logic sideband_gate = 1'b0;
  logic sideband_flip = 1'b0;
  logic [SidebandBits-1:0] sideband_message = '0;
  logic [SidebandBits-1:0] sideband_last[16];
  int sideband_bits = 0;
  int sideband_idle = 0;
  bit sideband_drop = 1'b0;
  bit sideband_corrupt = 1'b0;
  localparam int SidebandAnswerBit = 4;
  bit sideband_log = 1'b0;
  int sideband_sent[16] = '{default: 0};
  int sideband_requests[16] = '{default: 0};
  logic [SidebandBits-1:0] sideband_request_last[16];
  int sideband_dropped = 0;
  int sideband_corrupted = 0;
  int sideband_held = 0;
  logic inject_owner = 1'b0;
  logic inject_clk = 1'b0;
  logic inject_data = 1'b0;
  bit inject_busy = 1'b0;
  logic [SidebandBits-1:0] inject_delayed[$];

  assign sb_rx_clk  = inject_owner ? inject_clk : sb_tx_clk & ~sideband_gate;
  assign sb_rx_data = inject_owner ? inject_data : sb_tx_data ^ sideband_flip;

  always @(posedge tx_clk) begin
    if (sb_tx_clk === 1'b1 && sideband_clock_last !== 1'b1) begin
      if (sideband_bits < SidebandBits) sideband_message[sideband_bits] = sb_tx_data;
      sideband_bits++;
      sideband_idle = 0;
      if (sideband_bits == SidebandTypeBits) begin
        int kind;
        kind = int'(sideband_message[SidebandTypeBits-1:0]);
        sideband_drop = sideband_drop_types[kind];
        sideband_corrupt = !sideband_drop && sideband_corrupt_types[kind];
        if (sideband_drop) sideband_dropped++;
        if (sideband_corrupt) sideband_corrupted++;
      end
      if (sideband_bits == SidebandAnswerBit + 1 && !sideband_drop && !sideband_corrupt &&
          sideband_hold_kinds[sideband_message[SidebandAnswerBit:0]]) begin
        sideband_drop = 1'b1;
        sideband_held++;
      end
      if (sideband_bits == SidebandBits) begin
        int kind;
        kind = int'(sideband_message[SidebandTypeBits-1:0]);
        sideband_sent[kind]++;
        sideband_last[kind] = sideband_message;
        if (inject_busy && !sideband_drop) begin
          inject_delayed.push_back(
              sideband_message ^ (SidebandBits'(sideband_corrupt) << SidebandCorruptBit));
        end
        if (!sideband_message[SidebandAnswerBit]) begin
          sideband_requests[kind]++;
          sideband_request_last[kind] = sideband_message;
        end
        if (sideband_log)
          $display(
              "sideband %0d: message 0x%016h at %0t%s",
              Direction,
              sideband_message,
              $time,
              sideband_drop ? ", dropped" : sideband_corrupt ? ", corrupted" : ""
          );
      end
    end else if (sb_tx_clk !== 1'b1) begin
      if (sideband_idle < SidebandIdleCycles) sideband_idle++;
      if (sideband_idle == SidebandIdleCycles) begin
        sideband_bits = 0;
        sideband_drop = 1'b0;
        sideband_corrupt = 1'b0;
      end
      sideband_gate = sideband_drop && sideband_bits >= SidebandTypeBits;
      sideband_flip = sideband_corrupt && sideband_bits == SidebandCorruptBit;
    end
    sideband_clock_last = sb_tx_clk;
  end

  // injected messages
  // A message that a test asks for takes the wire once it has been quiet for a message gap. The messages that
  // the sender sends meanwhile are held whole and passed on after it, each after a gap, and the wire returns to
  // the sender once it is between messages.
  localparam int SidebandGapCycles = 32;
  localparam int SidebandRestartCycles = 16;
  logic [SidebandBits-1:0] inject_bits = '0;
  bit inject_own = 1'b0;
  int inject_step = 0;
  int inject_started = 0;
  int sideband_quiet = 0;
  int sideband_injected = 0;

  function automatic bit inject_pending();
    return sideband_inject_wanted > inject_started || inject_delayed.size() > 0;
  endfunction

  function automatic void inject_next();
    inject_step = 0;
    inject_own  = sideband_inject_wanted > inject_started;
    if (inject_own) begin
      inject_bits = sideband_inject_message;
      inject_started++;
    end else begin
      inject_bits = inject_delayed.pop_front();
    end
  endfunction

  always @(posedge tx_clk) begin
    if (sb_tx_clk === 1'b1) sideband_quiet = 0;
    else if (sideband_quiet < SidebandGapCycles) sideband_quiet++;
    if (!inject_busy && inject_pending() && sideband_quiet >= SidebandGapCycles) begin
      inject_busy = 1'b1;
      inject_next();
    end
    if (inject_busy) begin
      if (inject_step < 4 * SidebandBits) begin
        inject_clk  <= inject_step % 4 >= 2;
        inject_data <= inject_bits[inject_step/4];
      end else begin
        inject_clk <= 1'b0;
      end
      inject_step++;
      if (inject_step == 4 * SidebandBits + SidebandGapCycles) begin
        if (inject_own) sideband_injected++;
        if (sideband_log)
          $display(
              "sideband %0d: message 0x%016h %s at %0t",
              Direction,
              inject_bits,
              inject_own ? "injected" : "passed on late",
              $time
          );
      end
      if (inject_step >= 4 * SidebandBits + SidebandGapCycles) begin
        if (inject_pending()) inject_next();
        else if (sideband_quiet >= SidebandRestartCycles) inject_busy = 1'b0;
      end
    end
    inject_owner <= inject_busy;
  end

  final
    $display(
        "phy %0d: %0d bit errors injected, %0d gaps, %0d words lost, deepest queue %0d, %0d sideband messages dropped, %0d corrupted",
        Direction,
        errors_injected,
        gaps_injected,
        words_lost,
        max_depth,
        sideband_dropped,
        sideband_corrupted
    );

endmodule

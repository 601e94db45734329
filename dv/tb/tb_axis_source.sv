`timescale 1ns / 1ps

module tb_axis_source #(
    parameter int Die = 0,
    parameter int Channel = 0
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  tb_pkg::axis_source_cfg_t                          cfg,
    output tb_pkg::axis_source_stat_t                         stat,
    output logic                      [tb_pkg::BeatWidth-1:0] tdata,
    output logic                      [tb_pkg::BeatBytes-1:0] tkeep,
    output logic                                              tlast,
    output logic                                              tvalid,
    input  logic                                              tready
);
  import tb_pkg::*;

  random_source rng;

  logic offer;
  int remaining;
  int started;
  int offered;
  bit opened;

  // the beat is prepared during reset too, so it is offered from the cycle reset ends
  assign tvalid = offer & rst_n;

  initial begin
    rng = new(2, Die * 4 + Channel);
    offer = 1'b0;
    remaining = 0;
    started = 0;
    offered = 0;
    opened = 1'b0;
    stat = '0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
  end

  always @(posedge clk) begin
    logic accepted, dropped;
    accepted = tvalid === 1'b1 && tready === 1'b1;
    dropped  = 1'b0;
    if (accepted) begin
      tbm_axis_sent(Die, Channel, tdata, int'(tkeep), int'(tlast), longint'($time));
      stat.beats <= stat.beats + 1;
      if (tlast) stat.packets <= stat.packets + 1;
      opened = !tlast;
    end

    // a reset of the die in mid-packet leaves the packet unfinished, and the next one starts after reset
    if (rst_n !== 1'b1 && opened) begin
      tbm_axis_abandon(Die, Channel);
      stat.packets <= stat.packets + 1;
      remaining = 0;
      opened = 1'b0;
      dropped = 1'b1;
    end

    if (!offer || accepted || dropped) begin
      offer <= 1'b0;
      // a nonzero stop beat holds the source before that beat of the run, also in mid-packet
      if (!cfg.pause && (cfg.stop_beat == 0 || offered < int'(cfg.stop_beat)) &&
          (remaining != 0 || started < int'(cfg.packets)) && rng.chance(
              int'(cfg.valid_percent)
          )) begin
        logic [BeatWidth-1:0] data;
        if (remaining == 0) begin
          int span;
          span = int'(cfg.max_bytes) - int'(cfg.min_bytes) + 1;
          remaining = int'(cfg.min_bytes) + (span > 1 ? int'(rng.draw() % span) : 0);
          if (remaining < 1) remaining = 1;
          started++;
        end
        for (int k = 0; k < BeatWidth / 32; k++) data[32*k+:32] = rng.draw();
        tdata <= data;
        tlast <= remaining <= BeatBytes;
        tkeep <= keep_of(remaining);
        remaining = remaining > BeatBytes ? remaining - BeatBytes : 0;
        offer <= 1'b1;
        offered++;
      end
    end
    stat.mid_packet <= remaining != 0;
  end

  function automatic logic [BeatBytes-1:0] keep_of(input int bytes);
    logic [BeatBytes-1:0] keep;
    for (int k = 0; k < BeatBytes; k++) keep[k] = k < bytes;
    return keep;
  endfunction

endmodule

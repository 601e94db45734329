`timescale 1ns / 1ps

module tb_axis_sink #(
    parameter int Die = 0,
    parameter int Channel = 0
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  tb_pkg::axis_sink_cfg_t                          cfg,
    input  logic                                            shared_ready,
    output tb_pkg::axis_sink_stat_t                         stat,
    input  logic                    [tb_pkg::BeatWidth-1:0] tdata,
    input  logic                    [tb_pkg::BeatBytes-1:0] tkeep,
    input  logic                                            tlast,
    input  logic                                            tuser,
    input  logic                                            tvalid,
    output logic                                            tready
);
  import tb_pkg::*;

  random_source rng;

  logic random_ready;
  logic external;

  // the mode is taken on a clock edge, so a change by the test never races the design's sampling of TREADY
  assign tready = external ? shared_ready : random_ready;

  initial begin
    rng = new(3, Die * 4 + Channel);
    random_ready = 1'b0;
    external = 1'b0;
    stat = '0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && tvalid === 1'b1 && tready === 1'b1) begin
      if (tbm_axis_recv(Die, Channel, tdata, int'(tkeep), int'(tlast), int'(tuser)) != 0) begin
        stat.errors <= stat.errors + 1;
        $display("Error: stream %0d to die %0d: delivered beat differs from the model", Channel,
                 Die);
      end
      stat.bytes <= stat.bytes + 64'($countones(tkeep));
      if (tlast) stat.packets <= stat.packets + 1;
    end
    random_ready <= rng.chance(int'(cfg.ready_percent));
    external <= cfg.external;
  end

endmodule

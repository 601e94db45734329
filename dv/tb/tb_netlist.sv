`timescale 1ns / 1ps

// A netlist keeps no inner hierarchy, so the probes and injectors of the RTL testbench are replaced by
// these. Every injection ends the run with an error, so a test that needs one cannot pass on a netlist.
module tb_netlist_ecc;
  localparam int Rams = 15;
  localparam int MaxWords = 128;
  localparam int MaxWidth = 512;

  int word_width[2][Rams] = '{default: 0};
  longint serial[2][Rams][MaxWords] = '{default: 0};
  int reads[2][Rams][MaxWords] = '{default: 0};
  longint writes[2][Rams] = '{default: 0};

  function automatic int newest_pending(input int die, input int ram);
    $fatal(1, "die %0d: stored words of ram %0d are not tracked in a netlist", die, ram);
    return -1;
  endfunction

  function automatic int pending_words(input int die, input int ram);
    $fatal(1, "die %0d: stored words of ram %0d are not tracked in a netlist", die, ram);
    return 0;
  endfunction

  task automatic flip(input int die, input int ram, input int address,
                      input logic [MaxWidth-1:0] mask);
    $fatal(1, "die %0d: no stored word of ram %0d can be flipped in a netlist", die, ram);
  endtask
endmodule

module tb_netlist_payload;
  localparam int Sites = 1;
  localparam int MaxSites = 32;
  localparam int SiteStream = 0;
  localparam int StreamRxOut = 0;

  logic [1:0][MaxSites-1:0] live = '0;
  int paired_corrections[2] = '{0, 0};

  function automatic string site_name(input int site);
    return $sformatf("site %0d", site);
  endfunction

  function automatic int site_counter(input int site);
    return 0;
  endfunction

  task automatic flip(input int die, input int site, input int unsigned pick,
                      input int unsigned draw);
    $fatal(1, "die %0d: no payload word can be flipped in a netlist", die);
  endtask

  localparam int PairSubordinate = 0;
  localparam int PairManager = 1;
  localparam int PairCalibrate = 2;

  task automatic pair(input int die, input int bridge, input int unsigned draw, output bit ok,
                      output bit aligned, output string text);
    $fatal(1, "die %0d: no payload word can be flipped in a netlist", die);
  endtask
endmodule

// every control output is known from the first falling edge in reset to the end of the run
module tb_netlist_known #(
    parameter int Die   = 0,
    parameter int Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Width-1:0] outputs
);

  bit reset_seen = 1'b0;
  int checked = 0;
  int errors = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b0) reset_seen = 1'b1;
    if (reset_seen) begin
      checked++;
      if ($isunknown(outputs)) begin
        errors++;
        if (errors <= 5)
          $error("die %0d: control outputs %b unknown after reset (%0t)", Die, outputs, $time);
      end
    end
  end

  final begin
    $display("die %0d: control outputs known in %0d of %0d cycles from reset", Die,
             checked - errors, checked);
    if (checked < 100) $error("die %0d: control outputs checked in %0d cycles only", Die, checked);
  end

endmodule

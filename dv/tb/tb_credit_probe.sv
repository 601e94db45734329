`timescale 1ns / 1ps

// credit round trip of channel 0, from the grant of an entry to the report that returns its credit
module tb_credit_probe
  import ptd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fsm_cut,
    input logic [NUM_VC-1:0][CREDIT_W-1:0] consumed_q,
    input logic [NUM_VC-1:0][CREDIT_W-1:0] reported_q
);

  localparam int unsigned StreamAdvertised = RX_DEPTH - 1;
  localparam int unsigned BudgetCycles = StreamAdvertised - MAX_SEG_BEATS;

  longint unsigned cycle = 0;
  longint unsigned consumed_total = 0;
  longint unsigned reported_total = 0;
  longint unsigned grant_cycle[$];
  longint unsigned samples = 0;
  longint unsigned sum = 0;
  longint unsigned worst = 0;
  logic [CREDIT_W-1:0] consumed_last = '0;
  logic [CREDIT_W-1:0] reported_last = '0;

  always @(posedge clk) begin
    longint unsigned latency;
    if (rst_n !== 1'b1 || fsm_cut === 1'b1) begin
      consumed_total = 0;
      reported_total = 0;
      consumed_last  = '0;
      reported_last  = '0;
      grant_cycle.delete();
    end else begin
      for (int unsigned k = 0; k < CREDIT_W'(consumed_q[0] - consumed_last); k++)
      grant_cycle.push_back(cycle);
      consumed_total += CREDIT_W'(consumed_q[0] - consumed_last);
      reported_total += CREDIT_W'(reported_q[0] - reported_last);
      consumed_last = consumed_q[0];
      reported_last = reported_q[0];

      // entry j of the session returns once the reports pass j + 1 plus the advertised start
      while (grant_cycle.size() > 0 &&
             reported_total >= consumed_total - grant_cycle.size() + 1 + StreamAdvertised) begin
        latency = cycle - grant_cycle.pop_front();
        samples++;
        sum += latency;
        if (latency > worst) worst = latency;
      end
    end
    cycle++;
  end

  final begin
    if (samples > 0) begin
      $display("credit round trip of channel 0: %0d entries, mean %0.1f cycles, worst %0d cycles",
               samples, real'(sum) / real'(samples), worst);
      if (worst > BudgetCycles)
        $error(
            "credit round trip of %0d cycles leaves less than one segment of the %0d advertised entries",
            worst,
            StreamAdvertised
        );
    end else begin
      $error("credit round trip: no entry returned");
    end
  end

endmodule

bind ptd_tx_arbiter tb_credit_probe u_tb_credit_probe (
    .clk       (clk),
    .rst_n     (rst_n.voted_n),
    .fsm_cut   (fsm_cut),
    .consumed_q(consumed_q),
    .reported_q(reported_q)
);

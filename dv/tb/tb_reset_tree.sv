`timescale 1ns / 1ps

// holds one reset tree net of one die low for exactly one clock period, when the test asks for it
module tb_reset_tree;
  import tb_pkg::*;

  ptd_pkg::rst_tree_t tree_value[2];

  initial u_test.tree_present = 1'b1;

  for (genvar d = 0; d < 2; d++) begin : g_tree
    // next edge loads the chosen beat of a flit of the chosen kind
    function automatic bit load_due();
      if (u_test.tree_beat < 0) return 1'b1;
      return g_die[d].u_dut.u_link_core.u_retry_tx.advance === 1'b1 &&
          g_die[d].u_dut.u_link_core.u_retry_tx.load_beat === 2'(u_test.tree_beat) &&
          g_die[d].u_dut.u_link_core.u_retry_tx.kind_now === 2'(u_test.tree_kind);
    endfunction

    initial begin
      forever begin
        int waited;
        wait (u_test.tree_die == d);
        @(posedge g_die[d].u_dut.clk);
        #(u_test.tree_offset_ps * 1ps);

        // the retry transmitter settles well before the offset
        waited = 0;
        while (!load_due() && waited < u_test.tree_wait_limit) begin
          @(posedge g_die[d].u_dut.clk);
          #(u_test.tree_offset_ps * 1ps);
          waited++;
        end

        if (!load_due()) begin
          u_test.tree_missed++;
        end else begin
          tree_value[d] = '1;
          if (u_test.tree_voted) tree_value[d].voted_n = 1'b0;
          else tree_value[d].copy_n[u_test.tree_copy] = 1'b0;
          force g_die[d].u_dut.rst_tree_n = tree_value[d];
          #1;
          if (g_die[d].u_dut.rst_tree_n !== tree_value[d]) u_test.tree_missed++;
          #(ClockPeriod - 1ns);
          release g_die[d].u_dut.rst_tree_n;
        end
        u_test.tree_die = -1;
        u_test.tree_pulses++;
      end
    end
  end

endmodule

`timescale 1ns / 1ps

// holds one reset tree copy of one die low for exactly one clock period, when the test asks for it
module tb_reset_tree;
  import tb_pkg::*;

  ptd_pkg::rst_tree_t tree_value[2];

  initial u_test.tree_present = 1'b1;

  for (genvar d = 0; d < 2; d++) begin : g_tree
    initial begin
      forever begin
        wait (u_test.tree_die == d);
        @(posedge g_die[d].u_dut.clk);
        #(u_test.tree_offset_ps * 1ps);
        tree_value[d] = '1;
        tree_value[d].copy_n[u_test.tree_copy] = 1'b0;
        force g_die[d].u_dut.rst_tree_n = tree_value[d];
        #1;
        if (g_die[d].u_dut.rst_tree_n !== tree_value[d]) u_test.tree_missed++;
        #(ClockPeriod - 1ns);
        release g_die[d].u_dut.rst_tree_n;
        u_test.tree_die = -1;
        u_test.tree_pulses++;
      end
    end
  end

endmodule

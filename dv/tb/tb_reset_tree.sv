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

  // Sideband messages on the transmit pins of each die, sampled on the falling clock edge, where the pins are
  // stable. A bit is the data at a rising edge of the sideband clock, and 16 cycles without one end a message.
  logic [1:0] sb_clock_last = '0;
  int sb_idle[2] = '{1000, 1000};
  int sb_gap[2];
  int sb_count[2] = '{0, 0};
  logic [63:0] sb_shift[2];
  longint sb_start[2];
  logic [1:0] sb_clock_pin;
  logic [1:0] sb_data_pin;

  for (genvar d = 0; d < 2; d++) begin : g_sideband
    assign sb_clock_pin[d] = g_die[d].u_dut.sb_tx_clk;
    assign sb_data_pin[d]  = g_die[d].u_dut.sb_tx_data;

    always @(negedge g_die[d].u_dut.clk) begin
      if (g_die[d].u_dut.sb_tx_clk === 1'b1 && sb_clock_last[d] !== 1'b1) begin
        if (sb_count[d] == 0) begin
          sb_start[d] = u_test.cycle;
          sb_gap[d]   = sb_idle[d];
        end
        sb_shift[d][sb_count[d]] = g_die[d].u_dut.sb_tx_data;
        sb_count[d]++;
        sb_idle[d] = 0;
        if (sb_count[d] == 64) begin
          u_test.sb_record(d, sb_shift[d], 64, sb_start[d], sb_gap[d]);
          sb_count[d] = 0;
        end
      end else begin
        sb_idle[d]++;
        if (sb_idle[d] >= 16 && sb_count[d] != 0) begin
          u_test.sb_record(d, sb_shift[d], sb_count[d], sb_start[d], sb_gap[d]);
          sb_count[d] = 0;
        end
      end
      sb_clock_last[d] = g_die[d].u_dut.sb_tx_clk;
    end
  end

  // next edge pulses voted_n of die d at the chosen point of a message of the watched sender
  for (genvar d = 0; d < 2; d++) begin : g_sb_aim
    int low_run = 0;
    int high_run = 0;

    function automatic bit sb_aim_due(input int sender);
      logic [55:0] head;
      int bits;
      bits = sb_count[sender];
      if (u_test.sb_aim_high)
        return high_run == 1 && bits == u_test.sb_aim_bit && !u_test.sb_aim_lethal;
      if (low_run < 2) return 1'b0;
      if (u_test.sb_aim_lethal) begin
        // the bits sent so far and zeros after them give a zero crc, which zeros in the crc field match
        if (bits < u_test.sb_aim_bit || bits > 56 || sb_data_pin[sender] !== 1'b0) return 1'b0;
        head = '0;
        for (int k = 0; k < bits; k++) head[k] = sb_shift[sender][k];
        return u_test.sb_crc(head) == 8'h00;
      end
      return bits == u_test.sb_aim_bit;
    endfunction

    initial begin
      forever begin
        int waited, sender;
        wait (u_test.sb_aim_die == d);
        sender   = u_test.sb_aim_receive ? 1 - d : d;
        waited   = 0;
        low_run  = 0;
        high_run = 0;
        forever begin
          @(posedge g_die[d].u_dut.clk);
          #(u_test.tree_offset_ps * 1ps);
          low_run  = sb_clock_pin[sender] === 1'b0 && sb_count[sender] != 0 ? low_run + 1 : 0;
          high_run = sb_clock_pin[sender] === 1'b1 && sb_count[sender] != 0 ? high_run + 1 : 0;
          if (sb_aim_due(sender) || waited >= u_test.sb_aim_limit) break;
          waited++;
        end
        if (waited >= u_test.sb_aim_limit) begin
          u_test.sb_aim_missed++;
        end else begin
          u_test.sb_hit_sender = sender;
          u_test.sb_hit_message = u_test.sb_messages[sender];
          u_test.sb_hit_bit = sb_count[sender];
          u_test.sb_log_pulsed[sender][u_test.sb_messages[sender]%u_test.SidebandLog] = !u_test.sb_aim_receive;
          tree_value[d] = '1;
          tree_value[d].voted_n = 1'b0;
          force g_die[d].u_dut.rst_tree_n = tree_value[d];
          #1;
          if (g_die[d].u_dut.rst_tree_n !== tree_value[d]) u_test.sb_aim_missed++;
          #(ClockPeriod - 1ns);
          release g_die[d].u_dut.rst_tree_n;
        end
        u_test.sb_aim_die = -1;
        u_test.sb_aim_pulses++;
      end
    end
  end

endmodule

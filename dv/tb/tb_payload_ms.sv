module tb_payload_ms;
  localparam int Streams = 2;
  localparam bit HasAxi = 1'b1;

  `include "tb_payload_top.svh"

  `TB_PAYLOAD_STREAM(0)
  `TB_PAYLOAD_STREAM(1)

  for (genvar d = 0; d < 2; d++) begin : g_axi
    qword_code_t flag_word;
    logic [2*CodeBits-1:0] address_word;
    logic [QWORDS_PER_BEAT*CodeBits+FlagBits+CheckBits-1:0] write_word;
    stage_word_t stage_word;
    beat_code_t read_word;
    int qword;

    assign live[d][SiteEntryFlag] = g_die[d].u_dut.u_link_core.u_flit_unpacker.write_q[1:0] != 0;
    assign live[d][SiteArCode] = g_die[d].u_dut.u_axi_mgr.m_axi_arvalid;
    assign live[d][SiteAwCode] = g_die[d].u_dut.u_axi_mgr.m_axi_awvalid;
    assign live[d][SiteWCode] = g_die[d].u_dut.u_axi_mgr.m_axi_wvalid;
    assign live[d][SiteStageHead] = g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.stage_count != 0;
    assign live[d][SiteStageTail] = g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.stage_count == 2;
    assign live[d][SiteRCode] = g_die[d].u_dut.u_axi_sub.u_rsp.axi_r_valid_q;

    initial begin
      if ($bits(
              g_die[d].u_dut.u_axi_mgr.ar_code_q
          ) != $bits(
              address_word
          ) || $bits(
              g_die[d].u_dut.u_axi_mgr.aw_code_q
          ) != $bits(
              address_word
          ) || $bits(
              g_die[d].u_dut.u_axi_mgr.w_code_q
          ) != $bits(
              write_word
          ))
        $error("manager code registers are not the widths that the injector expects");
    end

    // entry flag of a request or response entry, in its stored bits
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteEntryFlag) begin
        taken[d]++;
        flag_word = g_die[d].u_dut.u_link_core.u_flit_unpacker.entry_flag_q;
        flag_word[code_bit(flip_bit[d], 1'b1)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_flit_unpacker.entry_flag_q, flag_word)
      end
    end

    // manager output registers, qwords 0 and 1 of the header beat
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteArCode) begin
        taken[d]++;
        address_word = g_die[d].u_dut.u_axi_mgr.ar_code_q;
        address_word[CodeBits*(flip_pick[d]%2)+flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.ar_code_q, address_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteAwCode) begin
        taken[d]++;
        address_word = g_die[d].u_dut.u_axi_mgr.aw_code_q;
        address_word[CodeBits*(flip_pick[d]%2)+flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.aw_code_q, address_word)
      end
    end

    // four data codes and the flag code, kept as its 35 used bits and its check bits
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteWCode) begin
        taken[d]++;
        qword = int'(flip_pick[d] % (QWORDS_PER_BEAT + 1));
        write_word = g_die[d].u_dut.u_axi_mgr.w_code_q;
        if (qword < QWORDS_PER_BEAT) write_word[CodeBits*qword+flip_bit[d]%CodeBits] ^= 1'b1;
        else write_word[CodeBits*qword+flip_bit[d]%(FlagBits+CheckBits)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.w_code_q, write_word)
      end
    end

    // The flag code of a response stage entry is sent only in a segment with flags, so only the data
    // codes are flipped.
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteStageHead) begin
        taken[d]++;
        stage_word = g_die[d].u_dut.u_axi_mgr.u_rsp.stage_head_q;
        stage_word.data[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.u_rsp.stage_head_q, stage_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteStageTail) begin
        taken[d]++;
        stage_word = g_die[d].u_dut.u_axi_mgr.u_rsp.stage_tail_q;
        stage_word.data[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.u_rsp.stage_tail_q, stage_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteRCode) begin
        taken[d]++;
        read_word = g_die[d].u_dut.u_axi_sub.u_rsp.r_code_q;
        read_word[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_sub.u_rsp.r_code_q, read_word)
      end
    end
  end

  // Both sides of one AXI4 bridge correct a word in the same cycle. In the subordinate, an R beat with a
  // flipped code is held at the port until a request word is fetched into its output stage, the fetched word
  // is flipped in that cycle and RREADY is raised for the same cycle. In the manager, an AR, AW or W beat with
  // a flipped code is held at the port, a response word is flipped in the RAM before it is read, and the port
  // ready is raised for the cycle in which that word is read into the output stage. That cycle is measured
  // first, with the response word alone and with the port beat alone, from the corrected pulses of the bridge.
  localparam int PairSubordinate = 0;
  localparam int PairManager = 1;
  localparam int PairCalibrate = 2;
  localparam int PairLimit = 20000;

  event pair_go[2];
  int pair_bridge[2];
  int unsigned pair_draw[2];
  bit pair_done[2];
  bit pair_ok[2];
  bit pair_aligned[2];
  string pair_text[2];

  // cycles from the read of a response word, or from a port handshake, to the corrected pulse
  int pair_read_delay[2] = '{-1, -1};
  int pair_port_delay[2] = '{-1, -1};

  task automatic pair(input int die, input int bridge, input int unsigned draw, output bit ok,
                      output bit aligned, output string text);
    pair_bridge[die] = bridge;
    pair_draw[die]   = draw;
    pair_done[die]   = 1'b0;
    ->pair_go[die];
    wait (pair_done[die]);
    ok = pair_ok[die];
    aligned = pair_aligned[die];
    text = pair_text[die];
  endtask

  // One fetched word waiting in a RAM read register is flipped, in a cycle in which it moves into the output
  // stage of its queue and no other queue moves a word.
  `define TB_PAIR_ELIGIBLE(QUEUE, INDEX) \
  eligible[INDEX] = g_die[d].u_dut.u_axi_sub.u_req.QUEUE.move === 1'b1;

  `define TB_PAIR_FETCH(QUEUE, INDEX) \
  if (eligible == 3'(1 << INDEX)) begin \
    flipped[INDEX] = 1'b1; \
    fetch_word = '0; \
    fetch_word = g_die[d].u_dut.u_axi_sub.u_req.QUEUE.u_ram.g_model.rd_data_q; \
    clean[INDEX] = fetch_word; \
    fetch_word[pair_draw[d] % (2 * CodeBits)] ^= 1'b1; \
    `TB_PAYLOAD_FORCE(u_axi_sub.u_req.QUEUE.u_ram.g_model.rd_data_q, \
                      $bits(g_die[d].u_dut.u_axi_sub.u_req.QUEUE.u_ram.g_model.rd_data_q)'(fetch_word)) \
  end

  // the corrected word is in one of the two stage entries after the edge
  `define TB_PAIR_STAGED(QUEUE, INDEX) \
  if (flipped[INDEX]) begin \
    loaded++; \
    staged = '0; \
    staged = g_die[d].u_dut.u_axi_sub.u_req.QUEUE.head_code_q; \
    tail = '0; \
    tail = g_die[d].u_dut.u_axi_sub.u_req.QUEUE.stage_tail_q; \
    if (staged != clean[INDEX] && tail != clean[INDEX]) wrong++; \
  end

  for (genvar d = 0; d < 2; d++) begin : g_pair_sides
    logic [2*CodeBits-1:0] header_word;
    logic [511:0] fetch_word, staged, tail;
    logic [511:0] clean[3];
    logic [2:0] flipped, eligible;
    int loaded, wrong;
    logic [$bits(g_die[d].u_dut.u_axi_mgr.w_code_q)-1:0] port_word;
    logic [$bits(
g_die[d].u_dut.u_axi_mgr.u_rsp.g_half[0].u_ram.g_model.memory_q[0]
    )-1:0] response_word;
    beat_code_t read_word;
    int waited;

    function automatic bit corrected_now();
      return |g_die[d].u_dut.u_axi_mgr.br_reg_corrected === 1'b1;
    endfunction

    task automatic rising(input int count = 1);
      repeat (count) @(posedge g_die[d].u_dut.clk);
      #1;
    endtask

    // cycles from now to the next corrected pulse of the manager, or -1
    task automatic next_pulse(output int delay);
      delay = 0;
      while (!corrected_now() && delay < 200) begin
        rising();
        delay++;
      end
      if (!corrected_now()) delay = -1;
    endtask

    // an AR, AW or W beat held at the manager's port, with one bit of its code flipped
    task automatic hold_port_beat(output int port);
      force g_die[d].u_memory.arready = 1'b0;
      force g_die[d].u_memory.awready = 1'b0;
      force g_die[d].u_memory.wready = 1'b0;
      port   = -1;
      waited = 0;
      while (port < 0 && waited < PairLimit) begin
        @(negedge g_die[d].u_dut.clk);
        waited++;
        if (g_die[d].u_dut.m_axi_arvalid === 1'b1) begin
          port = 0;
          header_word = g_die[d].u_dut.u_axi_mgr.ar_code_q;
          header_word[pair_draw[d]%(2*CodeBits)] ^= 1'b1;
          `TB_PAYLOAD_FORCE(u_axi_mgr.ar_code_q, header_word)
        end else if (g_die[d].u_dut.m_axi_awvalid === 1'b1) begin
          port = 1;
          header_word = g_die[d].u_dut.u_axi_mgr.aw_code_q;
          header_word[pair_draw[d]%(2*CodeBits)] ^= 1'b1;
          `TB_PAYLOAD_FORCE(u_axi_mgr.aw_code_q, header_word)
        end else if (g_die[d].u_dut.m_axi_wvalid === 1'b1) begin
          port = 2;
          port_word = g_die[d].u_dut.u_axi_mgr.w_code_q;
          port_word[pair_draw[d]%(QWORDS_PER_BEAT*CodeBits)] ^= 1'b1;
          `TB_PAYLOAD_FORCE(u_axi_mgr.w_code_q, port_word)
        end
      end

      // the other channels run on, so responses keep arriving
      if (port != 0) release g_die[d].u_memory.arready;
      if (port != 1) release g_die[d].u_memory.awready;
      if (port != 2) release g_die[d].u_memory.wready;
    endtask

    task automatic take_port_beat(input int port);
      case (port)
        0: force g_die[d].u_memory.arready = 1'b1;
        1: force g_die[d].u_memory.awready = 1'b1;
        default: force g_die[d].u_memory.wready = 1'b1;
      endcase
    endtask

    task automatic free_port();
      release g_die[d].u_memory.arready;
      release g_die[d].u_memory.awready;
      release g_die[d].u_memory.wready;
    endtask

    // A response word written and not yet read gets a flipped bit in qword 1, which R data and the B
    // header both use. Returns the cycle count at the edge where the fetch pointer passes it.
    task automatic flip_response(output int address, output bit passed);
      int unsigned fetch;
      address = -1;
      passed  = 1'b0;
      waited  = 0;
      while (address < 0 && waited < PairLimit) begin
        @(negedge g_die[d].u_dut.clk);
        waited++;
        fetch = 32'(g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.fetch);
        if (g_die[d].u_dut.u_axi_mgr.u_rsp.queue_q.wr != g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.fetch) begin
          address = int'(fetch % 16);
          response_word = g_die[d].u_dut.u_axi_mgr.u_rsp.g_half[0].u_ram.g_model.memory_q[address];
          response_word[CodeBits+pair_draw[d]%CodeBits] ^= 1'b1;
          g_die[d].u_dut.u_axi_mgr.u_rsp.g_half[0].u_ram.g_model.memory_q[address] = response_word;
        end
      end
      if (address < 0) return;
      waited = 0;
      while (int'(g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.fetch % 16) == address && waited < PairLimit) begin
        rising();
        waited++;
      end
      passed = int'(g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.fetch % 16) != address;
    endtask

    always @(pair_go[d]) begin
      pair_ok[d] = 1'b0;
      pair_aligned[d] = 1'b0;
      pair_text[d] = "";
      if (pair_bridge[d] == PairSubordinate) begin
        // R beat held with a flipped code
        force g_die[d].u_manager.rready = 1'b0;
        waited = 0;
        do begin
          @(negedge g_die[d].u_dut.clk);
          waited++;
        end while (g_die[d].u_dut.s_axi_rvalid !== 1'b1 && waited < PairLimit);
        if (g_die[d].u_dut.s_axi_rvalid !== 1'b1) begin
          pair_text[d] = "no R beat reached the subordinate's port";
        end else begin
          read_word = g_die[d].u_dut.u_axi_sub.u_rsp.r_code_q;
          read_word[pair_draw[d]%QWORDS_PER_BEAT][(pair_draw[d]/4)%CodeBits] ^= 1'b1;
          `TB_PAYLOAD_FORCE(u_axi_sub.u_rsp.r_code_q, read_word)

          // a request word on its way into an output stage, and RREADY in the
          // same cycle
          flipped = '0;
          waited  = 0;
          while (flipped == 0 && waited < PairLimit) begin
            rising();
            waited++;
            `TB_PAIR_ELIGIBLE(u_ar_queue, 0)
            `TB_PAIR_ELIGIBLE(u_aw_queue, 1)
            `TB_PAIR_ELIGIBLE(u_w_queue, 2)
            `TB_PAIR_FETCH(u_ar_queue, 0)
            `TB_PAIR_FETCH(u_aw_queue, 1)
            `TB_PAIR_FETCH(u_w_queue, 2)
          end
          if (flipped == 0) begin
            pair_text[d] = "no request word moved into an output stage alone";
          end else begin
            force g_die[d].u_manager.rready = 1'b1;
            rising();
            loaded = 0;
            wrong  = 0;
            `TB_PAIR_STAGED(u_ar_queue, 0)
            `TB_PAIR_STAGED(u_aw_queue, 1)
            `TB_PAIR_STAGED(u_w_queue, 2)
            pair_ok[d] = wrong == 0;
            pair_aligned[d] = loaded != 0;

            // a word that stayed behind enters its stage later, whether its flip was read again or not
            release g_die[d].u_manager.rready;
            waited = 0;
            while (loaded == 0 && waited < PairLimit) begin
              rising();
              waited++;
              `TB_PAIR_STAGED(u_ar_queue, 0)
              `TB_PAIR_STAGED(u_aw_queue, 1)
              `TB_PAIR_STAGED(u_w_queue, 2)
            end
            pair_ok[d] = pair_ok[d] && loaded != 0 && wrong == 0;
            pair_text[d] = $sformatf(
                "%0d request words flipped, %0d entered their stage at the edge that took the R beat, %0d of them wrong",
                $countones(
                    flipped
                ),
                loaded,
                wrong
            );
          end
        end
        release g_die[d].u_manager.rready;
      end else if (pair_bridge[d] == PairCalibrate) begin
        int port, address;
        bit passed;
        pair_read_delay[d] = -1;
        pair_port_delay[d] = -1;

        // the read of a response word alone
        flip_response(address, passed);
        if (passed) next_pulse(pair_read_delay[d]);
        rising(8);

        // a port beat alone, taken at the edge after the flip
        hold_port_beat(port);
        if (port >= 0) begin
          take_port_beat(port);
          rising();
          free_port();
          next_pulse(pair_port_delay[d]);
        end
        free_port();
        rising(8);

        pair_ok[d] = pair_read_delay[d] >= 0 && pair_port_delay[d] >= 0;
        pair_text[d] = $sformatf(
            "corrected pulse %0d cycles after a response fetch, %0d after a port handshake",
            pair_read_delay[d],
            pair_port_delay[d]
        );
      end else begin
        int port, address;
        bit passed;

        // The port beat must be taken at the edge that ends the cycle of the response correction, so
        // its ready is raised one cycle before that edge.
        if (pair_read_delay[d] < 0 || pair_port_delay[d] < 0) begin
          pair_text[d] = $sformatf(
              "no corrected pulse measured (response read %0d, port beat %0d)",
              pair_read_delay[d],
              pair_port_delay[d]
          );
        end else if (pair_read_delay[d] < pair_port_delay[d] + 1) begin
          pair_text[d] = $sformatf(
              "a response read pulses %0d cycles after its fetch, a port beat %0d after its edge",
              pair_read_delay[d],
              pair_port_delay[d]
          );
        end else begin
          hold_port_beat(port);
          if (port < 0) begin
            pair_text[d] = "no AR, AW or W beat reached the manager's port";
          end else begin
            int pulses;
            flip_response(address, passed);
            if (passed) begin
              rising(pair_read_delay[d] - pair_port_delay[d] - 1);
              take_port_beat(port);
              rising();
              free_port();
            end
            free_port();
            pulses = 0;
            for (int k = 0; k < 40; k++) begin
              if (corrected_now()) pulses++;
              rising();
            end
            pair_ok[d] = passed;
            pair_aligned[d] = passed && pulses == 1;
            pair_text[d] = $sformatf(
                "%s beat taken %0d cycles after the response word was fetched, %0d corrected pulses",
                port == 0 ? "AR" : port == 1 ? "AW" : "W",
                pair_read_delay[d] - pair_port_delay[d],
                pulses
            );
          end
          free_port();
        end
      end
      pair_done[d] = 1'b1;
    end
  end

endmodule

bind tb_top_ms tb_payload_ms u_payload ();

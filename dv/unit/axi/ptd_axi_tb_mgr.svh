`include "tb_upset.svh"

  // lockstep copy of the manager bridge, never upset
  logic [AXI_ID_W-1:0] shadow_awid, shadow_arid;
  logic [AXI_ADDR_W-1:0] shadow_awaddr, shadow_araddr;
  logic [7:0] shadow_awlen, shadow_arlen;
  logic [2:0] shadow_awsize, shadow_arsize, shadow_awprot, shadow_arprot;
  logic [1:0] shadow_awburst, shadow_arburst;
  logic shadow_awlock, shadow_arlock;
  logic [3:0] shadow_awcache, shadow_arcache, shadow_awqos, shadow_arqos;
  logic [3:0] shadow_awregion, shadow_arregion;
  logic shadow_awvalid, shadow_wvalid, shadow_wlast, shadow_bready, shadow_arvalid, shadow_rready;
  logic [AXI_DATA_W-1:0] shadow_wdata;
  logic [AXI_STRB_W-1:0] shadow_wstrb;
  txc_offer_t shadow_offer;
  txc_beat_t shadow_beat;
  logic shadow_entry_ready, shadow_mismatch, mgr_mismatch;
  logic [1:0] shadow_corrected, shadow_uncorrectable;
  logic shadow_loss;

  ptd_axi_mgr u_mgr_shadow (
      .clk            (clk),
      .rst_n          ({4{rst_n}}),
      .m_axi_awid     (shadow_awid),
      .m_axi_awaddr   (shadow_awaddr),
      .m_axi_awlen    (shadow_awlen),
      .m_axi_awsize   (shadow_awsize),
      .m_axi_awburst  (shadow_awburst),
      .m_axi_awlock   (shadow_awlock),
      .m_axi_awcache  (shadow_awcache),
      .m_axi_awprot   (shadow_awprot),
      .m_axi_awqos    (shadow_awqos),
      .m_axi_awregion (shadow_awregion),
      .m_axi_awvalid  (shadow_awvalid),
      .m_axi_awready  (m_awready),
      .m_axi_wdata    (shadow_wdata),
      .m_axi_wstrb    (shadow_wstrb),
      .m_axi_wlast    (shadow_wlast),
      .m_axi_wvalid   (shadow_wvalid),
      .m_axi_wready   (m_wready),
      .m_axi_bid      (m_bid),
      .m_axi_bresp    (m_bresp),
      .m_axi_bvalid   (m_bvalid),
      .m_axi_bready   (shadow_bready),
      .m_axi_arid     (shadow_arid),
      .m_axi_araddr   (shadow_araddr),
      .m_axi_arlen    (shadow_arlen),
      .m_axi_arsize   (shadow_arsize),
      .m_axi_arburst  (shadow_arburst),
      .m_axi_arlock   (shadow_arlock),
      .m_axi_arcache  (shadow_arcache),
      .m_axi_arprot   (shadow_arprot),
      .m_axi_arqos    (shadow_arqos),
      .m_axi_arregion (shadow_arregion),
      .m_axi_arvalid  (shadow_arvalid),
      .m_axi_arready  (m_arready),
      .m_axi_rid      (m_rid),
      .m_axi_rdata    (m_rdata),
      .m_axi_rresp    (m_rresp),
      .m_axi_rlast    (m_rlast),
      .m_axi_rvalid   (m_rvalid),
      .m_axi_rready   (shadow_rready),
      .br_ta_offer    (shadow_offer),
      .br_pk_beat     (shadow_beat),
      .ta_br_grant    (rsp_grant),
      .ta_br_grant_len(rsp_grant_len),
      .pk_br_pop      (rsp_pop),
      .vb_br_entry    (req_entry),
      .vb_br_valid    (req_entry_valid),
      .br_vb_ready    (shadow_entry_ready),
      .fsm_cut        (fsm_cut),
      .fsm_rx_restart (fsm_rx_restart),
      .fsm_link_up    (fsm_link_up),
      .fsm_failed          (fsm_failed),
      .br_reg_corrected    (shadow_corrected),
      .br_reg_uncorrectable(shadow_uncorrectable),
      .br_fsm_loss         (shadow_loss),
      .br_reg_mismatch     (shadow_mismatch)
  );

  assign mgr_mismatch = u_mgr.br_reg_mismatch;

  // every output against the lockstep copy
  longint unsigned lockstep_checks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // the payload registers have no reset, so a channel's fields are compared only while it is valid
      if (m_awvalid !== shadow_awvalid || (m_awvalid &&
          {m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awlock, m_awcache, m_awprot, m_awqos,
           m_awregion} !== {shadow_awid, shadow_awaddr, shadow_awlen, shadow_awsize,
           shadow_awburst, shadow_awlock, shadow_awcache, shadow_awprot, shadow_awqos,
           shadow_awregion}))
        fail($sformatf("manager AW differs from its lockstep copy at cycle %0d", cycle));
      if (m_arvalid !== shadow_arvalid || (m_arvalid &&
          {m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arlock, m_arcache, m_arprot, m_arqos,
           m_arregion} !== {shadow_arid, shadow_araddr, shadow_arlen, shadow_arsize,
           shadow_arburst, shadow_arlock, shadow_arcache, shadow_arprot, shadow_arqos,
           shadow_arregion}))
        fail($sformatf("manager AR differs from its lockstep copy at cycle %0d", cycle));
      if ({m_wvalid, m_bready, m_rready} !== {shadow_wvalid, shadow_bready, shadow_rready} ||
          (m_wvalid && {m_wdata, m_wstrb, m_wlast} !== {shadow_wdata, shadow_wstrb, shadow_wlast}))
        fail($sformatf("manager W or a ready differs from its lockstep copy at cycle %0d", cycle));
      if ({rsp_offer, req_entry_ready} !== {shadow_offer, shadow_entry_ready} ||
          (rsp_pop && rsp_beat !== shadow_beat))
        fail($sformatf("manager channel port differs from its lockstep copy at cycle %0d", cycle));
      if ({mgr_corrected, mgr_uncorrectable, mgr_loss} !==
          {shadow_corrected, shadow_uncorrectable, shadow_loss})
        fail($sformatf("manager ecc events differ from its lockstep copy at cycle %0d", cycle));
      if (shadow_mismatch !== 1'b0) fail("lockstep copy reports an upset");
      lockstep_checks++;
    end
  end

  // response packets offered by the manager, against the runs the fabric model sent
  // A packet is open from its sop to its eop, per id. An eop must fall on the end of a run, which
  // is RLAST or the last beat before the fabric switched to another id, and the segment that holds
  // RLAST must end with it and carry eop. A run end that no eop marks leaves the packet open, and
  // the next segment of that id continues it.
  bit run_open[IDS];
  int unsigned run_pos[IDS];
  int unsigned run_last_pos[IDS];
  int unsigned run_ends[IDS][$];
  int unsigned run_beats = 0;
  int unsigned rsp_packets = 0, rsp_segments = 0, run_packets = 0;
  int unsigned run_late_ends = 0, run_held_breaks = 0, run_eighth_last = 0;

  always @(posedge clk) begin
    if (fsm_cut) begin
      for (int i = 0; i < IDS; i++) begin
        run_open[i] = 1'b0;
        run_pos[i] = 0;
        run_last_pos[i] = 0;
        run_ends[i].delete();
      end
    end else if (rst_n && rsp_grant && rsp_offer.kind == KIND_READ) begin
      bit eop, at_end;
      int unsigned id, after;
      id = rsp_offer.id;
      eop = rsp_offer.eop_held && rsp_grant_len == rsp_offer.held;
      if (rsp_offer.sop == run_open[id])
        fail($sformatf(
             "R segment of id %0d has sop %0d while its packet is %s",
             id,
             rsp_offer.sop,
             run_open[id] ? "open" : "closed"
             ));
      after = run_pos[id] + rsp_grant_len;
      at_end = 1'b0;
      foreach (run_ends[id][k]) if (run_ends[id][k] == after) at_end = 1'b1;
      if (run_beats != 0) begin
        if (run_last_pos[id] != 0 && after >= run_last_pos[id] &&
            (after != run_last_pos[id] || !eop))
          fail($sformatf(
               "R segment of id %0d ends at beat %0d with eop %0d, RLAST is beat %0d",
               id,
               after,
               eop,
               run_last_pos[id]
               ));
        if (eop && after != run_last_pos[id] && !at_end)
          fail($sformatf("R packet of id %0d ends at beat %0d, inside a run", id, after));
        if (at_end && !eop) run_late_ends++;
        if (at_end && eop) run_held_breaks++;
        if (eop && after == run_last_pos[id] && rsp_grant_len == SEG_LEN_W'(MAX_SEG_BEATS))
          run_eighth_last++;
      end
      run_open[id] = !eop;
      if (run_beats != 0) run_pos[id] = after;
      rsp_segments++;
      if (eop) begin
        rsp_packets++;
        if (run_beats != 0) run_packets++;
      end
      if (run_last_pos[id] != 0 && after == run_last_pos[id]) begin
        run_pos[id] = 0;
        run_last_pos[id] = 0;
        run_ends[id].delete();
      end
    end
  end

  // read data in runs of run_beats, alternating ids, at full rate
  int unsigned run_id = 0, run_count = 0, run_stops = 0;
  logic run_valid = 1'b0, run_last = 1'b0;
  logic [AXI_ID_W-1:0] run_rid = '0;
  logic [AXI_DATA_W-1:0] run_data = '0;
  logic [1:0] run_resp = '0;
  bit run_measure = 1'b0;
  longint unsigned run_first_pop = 0, run_last_pop = 0;
  int unsigned run_pops = 0;

  longint unsigned run_first_r = 0;

  always @(posedge clk) begin
    if (run_beats != 0 && m_rvalid && m_rready) run_count++;
    if (run_measure && m_rvalid && m_rready && run_first_r == 0) run_first_r = cycle;
    if (run_measure && rsp_pop) begin
      if (run_pops == 0) run_first_pop = cycle;
      run_last_pop = cycle;
      run_pops++;
    end
  end

  function automatic bit run_ready(int unsigned id);
    return mem_r[id].size() > 0 && mem_r[id][0].due <= cycle;
  endfunction

  always @(negedge clk) begin
    if (run_beats != 0) begin
      if (run_count >= run_beats || !run_ready(run_id)) begin
        int unsigned other;
        bit found;
        found = 1'b0;
        for (int k = 1; k < id_count && !found; k++) begin
          other = (run_id + k) % IDS;
          found = run_ready(other);
        end
        if (found) begin
          if (mem_r[run_id].size() > 0 && mem_r[run_id][0].beat != 0) begin
            run_stops++;
            run_ends[run_id].push_back(mem_r[run_id][0].beat);
          end
          run_id = other;
          run_count = 0;
        end else if (run_ready(run_id) && mem_r[run_id][0].beat == 0) begin
          run_count = 0;
        end
      end
      run_valid = run_ready(run_id) && run_count < run_beats;
      if (run_valid) begin
        mem_txn_c r;
        r = mem_r[run_id][0];
        run_rid = AXI_ID_W'(run_id);
        run_data = r.data[r.beat];
        run_resp = page_resp(r.page, 1'b0, r.beat);
        run_last = r.beat == r.shape.len;
        if (run_last) run_last_pos[run_id] = r.shape.len + 1;
      end
    end
  end

  function automatic txn_c make_run_read(int unsigned id, int unsigned page, int unsigned beats);
    txn_c t;
    t = make_txn(1'b0, page, 256);
    t.id = AXI_ID_W'(id);
    t.burst = BURST_INCR;
    t.size = 5;
    t.len = beats - 1;
    t.addr = page_base(page);
    t.data = new[beats];
    t.strb = new[beats];
    t.resp = new[beats];
    for (int i = 0; i < beats; i++) begin
      t.strb[i] = '1;
      t.resp[i] = page_resp(page, 1'b0, i);
      for (int b = 0; b < byte_count; b++) t.data[i][8*b+:8] = ref_byte(t.addr + 64'(32 * i + b));
    end
    return t;
  endfunction

  // two bursts of beats_each, sent in runs of run_length that alternate between their ids
  task automatic run_pair(int unsigned run_length, int unsigned beats_each, int unsigned page);
    int unsigned runs, packets_before, stops_before;
    runs = (beats_each + run_length - 1) / run_length;
    for (int i = 0; i < IDS; i++) begin
      run_pos[i] = 0;
      run_last_pos[i] = 0;
      run_ends[i].delete();
    end
    run_beats = run_length;
    run_id = 0;
    run_count = 0;
    packets_before = run_packets;
    stops_before = run_stops;
    issue(make_run_read(1, page, beats_each));
    issue(make_run_read(2, page + 1, beats_each));
    wait_quiet();
    if (run_stops - stops_before != 2 * runs - 2 || run_packets - packets_before < 2 ||
        run_packets - packets_before > 2 * runs) begin
      fail($sformatf(
           "runs of %0d: %0d packets and %0d stops, expected 2 to %0d packets and %0d stops",
           run_length,
           run_packets - packets_before,
           run_stops - stops_before,
           2 * runs,
           2 * runs - 2
           ));
    end
  endtask

  task automatic run_force_fabric();
    grant_rate = 100;
    pop_rate   = 100;
    force m_rvalid = run_valid;
    force m_rid = run_rid;
    force m_rdata = run_data;
    force m_rresp = run_resp;
    force m_rlast = run_last;
  endtask

  task automatic run_release_fabric();
    run_beats = 0;
    release m_rvalid;
    release m_rid;
    release m_rdata;
    release m_rresp;
    release m_rlast;
    grant_rate = 70;
    pop_rate   = 80;
  endtask

  // R runs that stop after a multiple of the segment
  task automatic run_mgr_runs();
    int unsigned lengths[6] = '{8, 16, 24, 32, 40, 64};
    run_force_fabric();
    foreach (lengths[k]) begin
      run_pair(lengths[k], (128 / lengths[k] < 3 ? 128 / lengths[k] : 3) * lengths[k], 5);
    end

    // one burst at full rate leaves the bridge without a gap
    run_beats = 64;
    run_pops = 0;
    run_measure = 1'b1;
    run_first_r = 0;
    issue(make_run_read(3, 7, 64));
    wait_quiet();
    run_measure = 1'b0;
    $display("64-beat burst: first R beat at cycle %0d, pops from %0d to %0d", run_first_r,
             run_first_pop, run_last_pop);
    if (run_pops != 64 || run_last_pop - run_first_pop != 63) begin
      fail($sformatf(
           "64 beats popped as %0d in %0d cycles", run_pops, run_last_pop - run_first_pop + 1));
    end
    run_release_fabric();
    $display("run case done at cycle %0d, %0d run packets, %0d stops", cycle, run_packets,
             run_stops);
  endtask

  // Ingress runs: ends that arrive after the last beat of their run was granted, runs broken by
  // the other id while their beats are still held, and RLAST on the eighth beat of a segment.
  // Every held beat can be granted, so eight beats gather in one segment mostly at the low rate.
  task automatic run_mgr_ingress();
    int unsigned lengths[8] = '{8, 5, 16, 3, 12, 1, 9, 24};
    int unsigned rates[3] = '{100, 40, 10};
    foreach (rates[r]) begin
      run_force_fabric();
      grant_rate = rates[r];
      foreach (lengths[k]) run_pair(lengths[k], 48, 8);
      run_release_fabric();
    end
    $display("ingress case done at cycle %0d: %0d late run ends, %0d breaks closed while held, ",
             cycle, run_late_ends, run_held_breaks, "%0d RLAST on an eighth beat, %0d packets",
             run_eighth_last, run_packets);
    if (run_late_ends == 0) fail("no run ended after its last beat was granted");
    if (run_held_breaks == 0) fail("no run broken by another id was closed while held");
    if (run_eighth_last == 0) fail("no segment of eight beats ended at RLAST");
  endtask

  // upsets of the manager's voted registers
  localparam int unsigned MGR_VOTED = 26;

  logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;
  bit mgr_upset_enable = 1'b0, mgr_upset_now = 1'b0;
  int unsigned mgr_upsets = 0, mgr_upsets_seen = 0, mgr_mismatch_cycles = 0;
  int unsigned mgr_upset_hits[MGR_VOTED][3];
  int unsigned rng_mgr_upset;

  task automatic upset_mgr(int unsigned index, int unsigned copy, int unsigned bit_index);
    case (index)
      0: `TB_UPSET(u_mgr.u_req.u_in_wr, copy, bit_index)
      1: `TB_UPSET(u_mgr.u_req.u_in_rd, copy, bit_index)
      2: `TB_UPSET(u_mgr.u_req.u_in_ready, copy, bit_index)
      3: `TB_UPSET(u_mgr.u_ar_valid, copy, bit_index)
      4: `TB_UPSET(u_mgr.u_aw_valid, copy, bit_index)
      5: `TB_UPSET(u_mgr.u_w_port, copy, bit_index)
      6: `TB_UPSET(u_mgr.u_w_open, copy, bit_index)
      7: `TB_UPSET(u_mgr.u_w_left, copy, bit_index)
      8: `TB_UPSET(u_mgr.u_filler, copy, bit_index)
      9: `TB_UPSET(u_mgr.u_rsp_port, copy, bit_index)
      10: `TB_UPSET(u_mgr.u_read_total, copy, bit_index)
      11: `TB_UPSET(u_mgr.u_write_total, copy, bit_index)
      12: `TB_UPSET(u_mgr.u_write_orphan_total, copy, bit_index)
      13: `TB_UPSET(u_mgr.u_read_track, copy, bit_index)
      14: `TB_UPSET(u_mgr.u_write_track, copy, bit_index)
      15: `TB_UPSET(u_mgr.u_rsp.u_queue, copy, bit_index)
      16: `TB_UPSET(u_mgr.u_rsp.u_open, copy, bit_index)
      17: `TB_UPSET(u_mgr.u_req.u_in_meta, copy, bit_index)
      18: `TB_UPSET(u_mgr.u_req.u_in_bypass, copy, bit_index)
      19: `TB_UPSET(u_mgr.u_ar_id, copy, bit_index)
      20: `TB_UPSET(u_mgr.u_aw_id, copy, bit_index)
      21: `TB_UPSET(u_mgr.u_ecc, copy, bit_index)
      22: `TB_UPSET(u_mgr.u_rsp.u_meta, copy, bit_index)
      23: `TB_UPSET(u_mgr.u_rsp.u_fetch, copy, bit_index)
      24: `TB_UPSET(u_mgr.u_rsp.u_offer, copy, bit_index)
      default: `TB_UPSET(u_mgr.u_rsp.u_ecc, copy, bit_index)
    endcase
  endtask

  always @(posedge clk) begin
    if (mgr_mismatch === 1'b1) begin
      mgr_mismatch_cycles++;
      if (!mgr_upset_now) fail($sformatf("br_reg_mismatch without an upset at cycle %0d", cycle));
    end
    mgr_upset_now = 1'b0;
  end

  // one upset at most per cycle, between the falling and the rising edge
  initial begin
    int unsigned gap;
    rng_mgr_upset = 32'h5851_F42D ^ (seed * 32'h2C1B_3C6D);
    gap = 0;
    forever begin
      @(negedge clk);
      if (mgr_upset_enable && rst_n) begin
        if (gap != 0) begin
          gap--;
        end else begin
          int unsigned index, copy;
          index = pick(rng_mgr_upset, MGR_VOTED);
          copy  = pick(rng_mgr_upset, 3);
          #1 upset_mgr(index, copy, xorshift(rng_mgr_upset));
          if (mgr_mismatch === 1'b1) mgr_upsets_seen++;
          mgr_upset_now = 1'b1;
          mgr_upset_hits[index][copy]++;
          mgr_upsets++;
          gap = pick(rng_mgr_upset, 6);
        end
      end
    end
  end

  task automatic run_mgr_upset();
    int unsigned upsets_before, seen_before, cycles_before;
    longint unsigned checks_before;
    for (int i = 0; i < MGR_VOTED; i++) for (int c = 0; c < 3; c++) mgr_upset_hits[i][c] = 0;
    upsets_before = mgr_upsets;
    seen_before   = mgr_upsets_seen;
    cycles_before = mgr_mismatch_cycles;
    checks_before = lockstep_checks;
    @(negedge clk);
    mgr_upset_enable = 1'b1;
    run_random(300);
    run_cut();
    run_random(100);
    @(negedge clk);
    mgr_upset_enable = 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < MGR_VOTED; i++) begin
      for (int c = 0; c < 3; c++) begin
        if (mgr_upset_hits[i][c] == 0)
          fail($sformatf("voted register %0d copy %0d never upset", i, c));
      end
    end
    if (mgr_upsets == upsets_before || lockstep_checks == checks_before)
      fail("no upset was checked");
    if (mgr_upsets_seen - seen_before != mgr_upsets - upsets_before ||
        mgr_mismatch_cycles - cycles_before != mgr_upsets - upsets_before) begin
      fail($sformatf(
           "%0d upsets, %0d seen at once, %0d cycles with br_reg_mismatch",
           mgr_upsets - upsets_before,
           mgr_upsets_seen - seen_before,
           mgr_mismatch_cycles - cycles_before
           ));
    end
    $display("upset case done at cycle %0d, %0d upsets, %0d lockstep checks", cycle,
             mgr_upsets - upsets_before, lockstep_checks - checks_before);
  endtask

  // bench encoder from the Hsiao columns: weight-3 patterns in order, then rotations of 8'h1F
  bit [7:0] bench_columns[64];

  initial begin
    int unsigned n;
    n = 0;
    for (int a = 0; a < 8; a++)
    for (int b = a + 1; b < 8; b++)
    for (int c = b + 1; c < 8; c++) begin
      bench_columns[n] = 8'(1 << a) | 8'(1 << b) | 8'(1 << c);
      n++;
    end
    for (int r = 0; r < 8; r++) bench_columns[56+r] = 8'({8'h1F, 8'h1F} >> (8 - r));
  end

  function automatic bit [7:0] bench_check(bit [63:0] data);
    bit [7:0] check;
    check = '0;
    for (int j = 0; j < 64; j++) if (data[j]) check ^= bench_columns[j];
    return check;
  endfunction

  // 0 for a clean word, 1 for one flipped bit, 2 for anything else
  function automatic int unsigned bench_errors(bit [71:0] code);
    bit [7:0] syndrome;
    syndrome = bench_check(code[63:0]) ^ code[71:64];
    if (syndrome == '0) return 0;
    if ($countones(syndrome) == 1) return 1;
    foreach (bench_columns[j]) if (bench_columns[j] == syndrome) return 1;
    return 2;
  endfunction

  function automatic bit [AXI_DATA_W-1:0] beat_data(beat_code_t codes);
    bit [AXI_DATA_W-1:0] data;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) data[64*q+:64] = codes[q][63:0];
    return data;
  endfunction

  // upsets of stored code words, applied to both copies
  localparam int unsigned RSP_ENTRY_W = 4 * 72 + 11;
  localparam int unsigned RSP_LOW_W = 2 * 72;
  localparam int unsigned IN_ENTRY_W = 4 * 72 + 43;
  localparam int unsigned LOSS_WAIT = 2000;

  typedef enum int unsigned {
    HIT_RSP_RAM,
    HIT_IN_RAM,
    HIT_BYPASS,
    HIT_AR,
    HIT_AW,
    HIT_W,
    HIT_STAGE_HEAD,
    HIT_STAGE_TAIL,
    HIT_KINDS
  } hit_e;

  localparam int unsigned GROUP_RSP = 0;
  localparam int unsigned GROUP_REQ = 1;

  bit ecc_enable = 1'b0, ecc_double = 1'b0;
  int unsigned rng_ecc;
  int unsigned ecc_injected[2], ecc_corrected[2], ecc_uncorrectable[2];
  int unsigned ecc_losses = 0, ecc_cuts = 0, ecc_singles = 0, ecc_doubles = 0;
  int unsigned ecc_hits[HIT_KINDS];
  int unsigned rsp_ram_flips = 0, rsp_flipped_left = 0, rsp_flips = 0;
  int unsigned pop_checks = 0;
  bit [63:0] poison[2][$];
  logic [511:0] flip_word, flip_shadow_word;

  // entry bit to ram bit, the lower array holds qwords 0 and 1
  task automatic flip_rsp(int unsigned addr, int unsigned index);
    if (index < RSP_LOW_W) begin
      u_mgr.u_rsp.g_half[0].u_ram.g_model.memory_q[addr][index] ^= 1'b1;
      u_mgr_shadow.u_rsp.g_half[0].u_ram.g_model.memory_q[addr][index] ^= 1'b1;
    end else begin
      u_mgr.u_rsp.g_half[1].u_ram.g_model.memory_q[addr][index-RSP_LOW_W] ^= 1'b1;
      u_mgr_shadow.u_rsp.g_half[1].u_ram.g_model.memory_q[addr][index-RSP_LOW_W] ^= 1'b1;
    end
  endtask

  task automatic flip_in(int unsigned addr, int unsigned index);
    u_mgr.u_req.u_in_ram.g_model.memory_q[addr][index] ^= 1'b1;
    u_mgr_shadow.u_req.u_in_ram.g_model.memory_q[addr][index] ^= 1'b1;
  endtask

`define MGR_FLIP(PATH, MASK) \
  begin \
    flip_word = 512'(u_mgr.PATH) ^ (MASK); \
    flip_shadow_word = 512'(u_mgr_shadow.PATH) ^ (MASK); \
    force u_mgr.PATH = flip_word[$bits(u_mgr.PATH)-1:0]; \
    force u_mgr_shadow.PATH = flip_shadow_word[$bits(u_mgr.PATH)-1:0]; \
    #1; \
    release u_mgr.PATH; \
    release u_mgr_shadow.PATH; \
  end

  task automatic flip_reg(hit_e kind, logic [511:0] mask);
    case (kind)
      HIT_BYPASS: `MGR_FLIP(u_req.bypass_code_q, mask)
      HIT_AR: `MGR_FLIP(ar_code_q, mask)
      HIT_AW: `MGR_FLIP(aw_code_q, mask)
      HIT_W: `MGR_FLIP(w_code_q, mask)
      HIT_STAGE_HEAD: `MGR_FLIP(u_rsp.stage_head_q, mask)
      default: `MGR_FLIP(u_rsp.stage_tail_q, mask)
    endcase
  endtask

  // stored bits of code word q, the flag qword is kept shortened
  function automatic int unsigned word_bits(hit_e kind, int unsigned q);
    if (q < 4) return 72;
    if (kind == HIT_RSP_RAM || kind == HIT_STAGE_HEAD || kind == HIT_STAGE_TAIL) return 11;
    return 43;
  endfunction

  function automatic int unsigned code_words(hit_e kind);
    return kind == HIT_AR || kind == HIT_AW ? 2 : 5;
  endfunction

  function automatic int unsigned group_of(hit_e kind);
    return kind == HIT_RSP_RAM || kind == HIT_STAGE_HEAD || kind == HIT_STAGE_TAIL ?
        GROUP_RSP : GROUP_REQ;
  endfunction

  // raw data of a data qword after the flips, as a decoder without correction passes it on
  function automatic bit [63:0] raw_qword(hit_e kind, int unsigned addr, int unsigned q);
    bit [RSP_ENTRY_W-1:0] rsp_entry;
    bit [IN_ENTRY_W-1:0] in_entry;
    case (kind)
      HIT_IN_RAM: in_entry = u_mgr.u_req.u_in_ram.g_model.memory_q[addr];
      HIT_BYPASS: in_entry = u_mgr.u_req.bypass_code_q;
      HIT_W: in_entry = u_mgr.w_code_q;
      default: begin
        rsp_entry = {
          u_mgr.u_rsp.g_half[1].u_ram.g_model.memory_q[addr],
          u_mgr.u_rsp.g_half[0].u_ram.g_model.memory_q[addr]
        };
        return rsp_entry[72*q+:64];
      end
    endcase
    return in_entry[72*q+:64];
  endfunction

  // a live stored word: read later, held in an output register, or waiting in the stage
  function automatic bit live(hit_e kind, output int unsigned addr);
    int unsigned unread;
    addr = 0;
    case (kind)
      HIT_RSP_RAM: begin
        unread = 32'(5'(u_mgr.u_rsp.queue_q.wr - u_mgr.u_rsp.fetch_q.fetch));
        if (unread < 2) return 1'b0;
        addr = 32'(4'(u_mgr.u_rsp.fetch_q.fetch + 5'(1 + pick(rng_ecc, unread - 1))));
        return 1'b1;
      end
      HIT_IN_RAM: begin
        addr = u_mgr.u_req.rd_q[0] ? 0 : 1;
        return 2'(u_mgr.u_req.wr_q - u_mgr.u_req.rd_q) == 2'd2;
      end
      HIT_BYPASS: return u_mgr.u_req.bypass_q && u_mgr.u_req.head_valid;
      HIT_AR: return m_arvalid === 1'b1;
      HIT_AW: return m_awvalid === 1'b1;
      HIT_W: return m_wvalid === 1'b1;
      HIT_STAGE_HEAD: return u_mgr.u_rsp.fetch_q.stage_count != 2'd0;
      default: return u_mgr.u_rsp.fetch_q.stage_count == 2'd2;
    endcase
  endfunction

  // every earlier error of the group reported, and every flipped response word popped
  function automatic bit group_quiet(int unsigned group);
    if (group == GROUP_REQ)
      return ecc_corrected[GROUP_REQ] + ecc_uncorrectable[GROUP_REQ] == ecc_injected[GROUP_REQ];
    if (ecc_corrected[GROUP_RSP] + ecc_uncorrectable[GROUP_RSP] != rsp_ram_flips) return 1'b0;
    return ecc_double || rsp_flipped_left == rsp_flips;
  endfunction

  // One or two bits of one code word. A double error in an address register flips check bits
  // only, so the address that must still be delivered is unchanged.
  task automatic inject(hit_e kind, int unsigned addr, bit two);
    int unsigned q, bits, first, second;
    q = pick(rng_ecc, code_words(kind));
    bits = word_bits(kind, q);
    first = pick(rng_ecc, bits);
    second = (first + 1 + pick(rng_ecc, bits - 1)) % bits;
    if (two && (kind == HIT_AR || kind == HIT_AW)) begin
      first = 64 + pick(rng_ecc, 8);
      second = 64 + (first - 64 + 1 + pick(rng_ecc, 7)) % 8;
    end
    case (kind)
      HIT_IN_RAM: begin
        flip_in(addr, 72 * q + first);
        if (two) flip_in(addr, 72 * q + second);
      end
      HIT_RSP_RAM: begin
        flip_rsp(addr, 72 * q + first);
        if (two) flip_rsp(addr, 72 * q + second);
      end
      default: begin
        logic [511:0] mask;
        mask = 512'(1) << (72 * q + first);
        if (two) mask |= 512'(1) << (72 * q + second);
        flip_reg(kind, mask);
      end
    endcase
    if (two && q < 4 && kind != HIT_AR && kind != HIT_AW && (first < 64 || second < 64))
      poison[group_of(kind)].push_back(raw_qword(kind, addr, q));
    ecc_hits[kind]++;
    ecc_injected[group_of(kind)]++;
    if (kind == HIT_RSP_RAM) rsp_ram_flips++;
    if (kind == HIT_STAGE_HEAD || kind == HIT_STAGE_TAIL) rsp_flips++;
  endtask

  // double errors go to the words that the bridge decodes, in turn
  localparam hit_e double_order[6] = '{HIT_RSP_RAM, HIT_IN_RAM, HIT_BYPASS, HIT_AR, HIT_AW, HIT_W};

  // the live word least hit so far, of a group that has reported its last error
  function automatic bit pick_target(bit two, output hit_e kind, output int unsigned addr);
    int unsigned start, best_hits, best_addr;
    bit found;
    found = 1'b0;
    best_hits = 0;
    best_addr = 0;
    kind = HIT_RSP_RAM;
    start = pick(rng_ecc, HIT_KINDS);
    for (int k = 0; k < HIT_KINDS; k++) begin
      hit_e candidate;
      int unsigned candidate_addr;
      candidate = hit_e'((start + k) % HIT_KINDS);
      if (two && candidate != double_order[ecc_doubles%$size(double_order)]) continue;
      if (found && ecc_hits[candidate] >= best_hits) continue;
      if (!group_quiet(group_of(candidate)) || !live(candidate, candidate_addr)) continue;
      found = 1'b1;
      kind = candidate;
      best_hits = ecc_hits[candidate];
      best_addr = candidate_addr;
    end
    addr = best_addr;
    return found;
  endfunction

  // internal event counts per group, and the loss reaction of the link
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_mgr.u_rsp.ecc_q.corrected) ecc_corrected[GROUP_RSP]++;
      if (u_mgr.u_rsp.ecc_q.uncorrectable) ecc_uncorrectable[GROUP_RSP]++;
      if (u_mgr.ecc_q.corrected) ecc_corrected[GROUP_REQ]++;
      if (u_mgr.ecc_q.uncorrectable) ecc_uncorrectable[GROUP_REQ]++;
      if (mgr_loss === 1'b1) ecc_losses++;
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (mgr_loss === 1'b1) begin
        if (!ecc_enable) fail($sformatf("br_fsm_loss without a double error at cycle %0d", cycle));
        @(negedge clk);
        fsm_cut = 1'b1;
        fsm_link_up = 1'b0;
        @(negedge clk);
        fsm_cut = 1'b0;
        ecc_cuts++;
      end
    end
  end

  // every popped response word is a clean code word, or carries exactly one injected flip
  always @(posedge clk) begin
    if (rst_n && rsp_pop && !ecc_double) begin
      for (int q = 0; q <= QWORDS_PER_BEAT; q++) begin
        int unsigned errors;
        errors = bench_errors(q < QWORDS_PER_BEAT ? rsp_beat.data[q] : rsp_beat.flag);
        if (errors == 1 && ecc_enable) rsp_flipped_left++;
        else if (errors != 0)
          fail($sformatf("response word %0d popped with %0d bit errors at cycle %0d", q, errors, cycle));
      end
      pop_checks++;
    end
  end

  // no uncorrectable word reaches a port before the loss is signaled
  function automatic bit poisoned(int unsigned group, bit [AXI_DATA_W-1:0] data, int unsigned words);
    foreach (poison[group][k])
    for (int q = 0; q < words; q++) if (data[64*q+:64] == poison[group][k]) return 1'b1;
    return 1'b0;
  endfunction

  // an uncorrectable W register is taken with null strobes, from the bench's own decode
  int unsigned null_w_beats = 0;

  always @(posedge clk) begin
    if (rst_n && m_wvalid && m_wready) begin
      bit bad;
      bad = 1'b0;
      for (int q = 0; q < 4; q++) bad |= bench_errors(u_mgr.w_code_q[72*q+:72]) > 1;
      bad |= bench_errors({u_mgr.w_code_q[330-:8], 29'd0, u_mgr.w_code_q[288+:35]}) > 1;
      if (bad && m_wstrb != '0) fail($sformatf("uncorrectable W beat with strobes at cycle %0d", cycle));
      if (bad) null_w_beats++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && poison[GROUP_REQ].size() + poison[GROUP_RSP].size() > 0) begin
      if (m_wvalid && m_wready && m_wstrb != '0 && poisoned(GROUP_REQ, m_wdata, 4))
        fail($sformatf("uncorrectable W beat delivered at cycle %0d", cycle));
      if (m_arvalid && m_arready && poisoned(GROUP_REQ, AXI_DATA_W'(m_araddr), 1))
        fail($sformatf("uncorrectable AR delivered at cycle %0d", cycle));
      if (m_awvalid && m_awready && poisoned(GROUP_REQ, AXI_DATA_W'(m_awaddr), 1))
        fail($sformatf("uncorrectable AW delivered at cycle %0d", cycle));
      if (rsp_pop && mgr_loss !== 1'b1 && poisoned(GROUP_RSP, beat_data(rsp_beat.data), 4))
        fail($sformatf("uncorrectable response beat popped before the loss at cycle %0d", cycle));
    end
  end

  task automatic run_mgr_ecc(bit two);
    int unsigned target, losses_before, pops_before;
    rng_ecc = 32'h3C6E_F372 ^ (seed * 32'h1656_67B1);
    for (int a = 0; a < 2; a++) begin
      ecc_injected[a] = 0;
      ecc_corrected[a] = 0;
      ecc_uncorrectable[a] = 0;
    end
    for (int k = 0; k < HIT_KINDS; k++) ecc_hits[k] = 0;
    rsp_ram_flips = 0;
    rsp_flips = 0;
    rsp_flipped_left = 0;
    null_w_beats = 0;
    pops_before = pop_checks;
    ecc_double = two;
    ecc_enable = 1'b1;
    sub_peer_flips = 1'b1;
    losses_before = ecc_losses;
    target = two ? 40 : 400;
    gen_target = two ? 100000 : 600;
    gen_count = 0;
    gen_enable = 1'b1;
    while (ecc_injected[0] + ecc_injected[1] < target) begin
      hit_e kind;
      int unsigned addr;
      @(negedge clk);
      if (!two && gen_count >= gen_target) gen_count = 0;
      if (fsm_link_up && pick(rng_ecc, 4) == 0 && pick_target(two, kind, addr)) begin
        #1 inject(kind, addr, two);
        if (two) begin
          longint unsigned start;
          start = cycle;
          while (ecc_losses == losses_before + ecc_doubles && cycle - start < LOSS_WAIT)
            @(posedge clk);
          ecc_doubles++;
          if (ecc_losses != losses_before + ecc_doubles)
            fail($sformatf("no loss %0d cycles after a double error in %s", LOSS_WAIT, kind.name()));
          wait_cycles(20 + pick(rng_ecc, 100));
          fsm_link_up = 1'b1;
          gen_enable = 1'b0;
          wait_quiet();
          resync();
          gen_enable = 1'b1;
        end else begin
          ecc_singles++;
        end
      end
    end
    gen_enable = 1'b0;
    wait_quiet();
    ecc_enable = 1'b0;
    if (two) resync();
    sub_peer_flips = 1'b0;
    for (int k = 0; k < HIT_KINDS; k++) begin
      hit_e kind;
      kind = hit_e'(k);
      if (ecc_hits[k] == 0 && !(two && (kind == HIT_STAGE_HEAD || kind == HIT_STAGE_TAIL)))
        fail($sformatf("%s never hit", kind.name()));
    end
    if (two) begin
      for (int a = 0; a < 2; a++) begin
        if (ecc_uncorrectable[a] != ecc_injected[a] || ecc_corrected[a] != 0)
          fail($sformatf(
               "group %0d: %0d double errors, %0d uncorrectable and %0d corrected events",
               a,
               ecc_injected[a],
               ecc_uncorrectable[a],
               ecc_corrected[a]
               ));
      end
      if (ecc_cuts == 0) fail("no cut after a loss");
      if (null_w_beats != ecc_hits[HIT_W])
        fail($sformatf("%0d W registers with double errors, %0d taken with null strobes",
                       ecc_hits[HIT_W], null_w_beats));
    end else begin
      if (ecc_corrected[GROUP_REQ] != ecc_injected[GROUP_REQ] ||
          ecc_uncorrectable[GROUP_REQ] != 0)
        fail($sformatf(
             "request side: %0d single errors, %0d corrected and %0d uncorrectable events",
             ecc_injected[GROUP_REQ],
             ecc_corrected[GROUP_REQ],
             ecc_uncorrectable[GROUP_REQ]
             ));
      if (ecc_corrected[GROUP_RSP] != rsp_ram_flips || ecc_uncorrectable[GROUP_RSP] != 0)
        fail($sformatf(
             "response array: %0d single errors, %0d corrected and %0d uncorrectable events",
             rsp_ram_flips,
             ecc_corrected[GROUP_RSP],
             ecc_uncorrectable[GROUP_RSP]
             ));
      if (rsp_flipped_left != rsp_flips)
        fail($sformatf(
             "response stage: %0d single errors, %0d popped words with one flipped bit",
             rsp_flips,
             rsp_flipped_left
             ));
      if (pop_checks == pops_before) fail("no popped response word was checked");
    end
    $display(
        "ecc case done at cycle %0d, %0d response and %0d request words, %0d losses, hits %p",
        cycle, ecc_injected[GROUP_RSP], ecc_injected[GROUP_REQ], ecc_losses - losses_before,
        ecc_hits);
    ecc_double = 1'b0;
    poison[GROUP_REQ].delete();
    poison[GROUP_RSP].delete();
  endtask

  // requests outside a session, and requests taken back at the end of a LINK_UP step
  bit session_watch = 1'b0;
  bit session_open = 1'b0, load_allowed = 1'b0;
  bit ar_busy_q = 1'b0, aw_busy_q = 1'b0, w_busy_q = 1'b0;
  bit [AXI_ADDR_W-1:0] dropped_addrs[$];
  bit [AXI_DATA_W-1:0] dropped_beats[$];
  int unsigned early_reads = 0, early_writes = 0;

  function automatic bit dropped_addr(bit [AXI_ADDR_W-1:0] addr);
    foreach (dropped_addrs[k]) if (dropped_addrs[k] == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit dropped_beat(bit [AXI_DATA_W-1:0] data);
    foreach (dropped_beats[k]) if (dropped_beats[k] == data) return 1'b1;
    return 1'b0;
  endfunction

  // A register loaded at an edge is checked at the next one, against the session state that
  // the edge saw, so a load in the cut cycle still belongs to the session.
  always @(posedge clk) begin
    if (rst_n) begin
      bit ar_new, aw_new, w_new;
      ar_new = m_arvalid === 1'b1 && !ar_busy_q;
      aw_new = m_awvalid === 1'b1 && !aw_busy_q;
      w_new  = m_wvalid === 1'b1 && !w_busy_q;
      if (session_watch && !load_allowed) begin
        if (ar_new)
          fail($sformatf("AR id %0d issued outside a session at cycle %0d", m_arid, cycle));
        if (aw_new)
          fail($sformatf("AW id %0d issued outside a session at cycle %0d", m_awid, cycle));
        if (w_new && m_wstrb != '0)
          fail($sformatf("W beat with strobes issued outside a session at cycle %0d", cycle));
      end
      if (ar_new && dropped_addr(m_araddr))
        fail($sformatf("dropped read to %h issued at cycle %0d", m_araddr, cycle));
      if (aw_new && dropped_addr(m_awaddr))
        fail($sformatf("dropped write to %h issued at cycle %0d", m_awaddr, cycle));
      if (w_new && m_wstrb == '1 && dropped_beat(m_wdata))
        fail($sformatf("W beat of a dropped write issued at cycle %0d", cycle));
      if (session_watch && !session_open && req_entry_valid && req_entry_ready &&
          req_entry.tag.tag.sop) begin
        if (req_entry.tag.tag.kind == KIND_READ) early_reads++;
        else early_writes++;
      end
      ar_busy_q = m_arvalid === 1'b1 && m_arready !== 1'b1;
      aw_busy_q = m_awvalid === 1'b1 && m_awready !== 1'b1;
      w_busy_q = m_wvalid === 1'b1 && m_wready !== 1'b1;
      load_allowed = session_open || fsm_link_up;
      session_open = load_allowed && !fsm_cut;
    end
  end

  // short INCR bursts at an address no other phase uses, the upper bits of the page inverted
  function automatic txn_c make_dropped(bit write, int unsigned page);
    txn_c t;
    t = make_txn(write, page, 4);
    t.burst = BURST_INCR;
    t.size = 5;
    t.len = pick(rng_gen, 4);
    t.addr = page_base(page) + 64'(128 * pick(rng_gen, 32));
    t.addr[63:32] = ~t.addr[63:32];
    t.data = new[t.len + 1];
    t.strb = new[t.len + 1];
    t.resp = new[t.len + 1];
    for (int i = 0; i <= t.len; i++) begin
      for (int k = 0; k < word_count; k++) t.data[i][32*k+:32] = xorshift(rng_gen);
      t.strb[i] = '1;
      t.resp[i] = RESP_OKAY;
      if (write) dropped_beats.push_back(t.data[i]);
    end
    t.aw_delay = 0;
    dropped_addrs.push_back(t.addr);
    return t;
  endfunction

  // The far die is active and sends requests while this die waits in LINK_UP. The step then ends
  // without a session, twice, and only the requests of the session that follows may reach the
  // fabric.
  task automatic run_mgr_session();
    txn_c dropped[$];
    int unsigned requests_before, issued_before;
    longint unsigned start;
    wait_quiet();
    pulse_cut(1'b0);
    session_watch = 1'b1;
    early_reads   = 0;
    early_writes  = 0;

    for (int round = 0; round < 2; round++) begin
      dropped.delete();
      requests_before = mem_requests;
      @(negedge clk);
      peer_link_up = 1'b1;
      for (int k = 0; k < 6; k++) begin
        txn_c t;
        t = make_dropped((k + round) % 2 == 1, 10 * round + k);
        issue(t);
        dropped.push_back(t);
      end

      // nothing leaves the manager while the step lasts
      wait_cycles(500);
      while (aw_queue.size() != 0 || ar_queue.size() != 0 || w_queue.size() != 0) @(posedge clk);
      if (mem_requests != requests_before)
        fail($sformatf(
             "%0d requests reached the fabric during LINK_UP", mem_requests - requests_before));

      // the step ends without a session, which cuts the far die
      @(negedge clk);
      link_up_abort = 1'b1;
      peer_cut = 1'b1;
      peer_link_up = 1'b0;
      foreach (dropped[k]) dropped[k].must_fail = 1'b1;
      @(negedge clk);
      link_up_abort = 1'b0;
      peer_cut = 1'b0;
      start = cycle;
      while (issued != completed && cycle - start < 5000) @(posedge clk);
      foreach (dropped[k])
      if (!dropped[k].done) fail("request of an ended LINK_UP step left open at the subordinate");
      wait_cycles(200);
    end
    if (early_reads == 0 || early_writes == 0)
      fail($sformatf(
           "%0d reads and %0d writes reached the manager during LINK_UP, expected both kinds",
           early_reads,
           early_writes
           ));
    resync();

    // a new session carries only its own requests
    requests_before = mem_requests;
    issued_before   = issued;
    @(negedge clk);
    fsm_link_up = 1'b1;
    run_random(150);
    wait_cycles(500);
    if (mem_requests - requests_before != issued - issued_before)
      fail($sformatf(
           "%0d requests reached the fabric in the session, %0d were sent",
           mem_requests - requests_before,
           issued - issued_before
           ));
    session_watch = 1'b0;
    $display("session case done at cycle %0d, %0d reads and %0d writes taken during LINK_UP",
             cycle, early_reads, early_writes);
  endtask

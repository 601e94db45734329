module tb_tx_arbiter;
  import ptd_pkg::*;

  localparam int unsigned INGRESS_BEATS = 32;
  localparam int unsigned PLENTY = 100;
  localparam int unsigned WARMUP = 400;
  localparam int unsigned WINDOW = 20000;
  localparam int unsigned PAUSE = 1000;
  localparam int unsigned IDLE_LIMIT = 20;
  localparam int unsigned BUSY_LIMIT = 100;

  typedef enum int {
    SourceFull,
    SourceNone,
    SourceHeld
  } source_e;

  typedef enum int {
    CreditPlenty,
    CreditSlow,
    CreditNone
  } credit_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  ptd_pkg::rst_tree_t arbiter_rst_n;

  assign arbiter_rst_n = '{voted_n: rst_n, copy_n: {3{rst_n}}};

  always #5 clk = ~clk;

  // design under test
  txc_offer_t [   NUM_VC-1:0]                br_ta_offer;
  logic       [   NUM_VC-1:0]                ta_br_grant;
  logic       [   NUM_VC-1:0][SEG_LEN_W-1:0] ta_br_grant_len;
  logic                                      rr_ta_credit_valid;
  logic       [     VC_W-1:0]                rr_ta_credit_vc;
  logic       [ CREDIT_W-1:0]                rr_ta_credit_count;
  seg_desc_t                                 ta_pk_desc;
  logic                                      ta_pk_valid;
  logic                                      pk_ta_ready;
  logic                                      fsm_cut;
  logic       [SEG_LEN_W-1:0]                reg_ta_max_seg;
  logic                                      ta_reg_mismatch;

  ptd_tx_arbiter u_tx_arbiter (
      .clk               (clk),
      .rst_n             (arbiter_rst_n),
      .br_ta_offer       (br_ta_offer),
      .ta_br_grant       (ta_br_grant),
      .ta_br_grant_len   (ta_br_grant_len),
      .rr_ta_credit_valid(rr_ta_credit_valid),
      .rr_ta_credit_vc   (rr_ta_credit_vc),
      .rr_ta_credit_count(rr_ta_credit_count),
      .ta_pk_desc        (ta_pk_desc),
      .ta_pk_valid       (ta_pk_valid),
      .pk_ta_ready       (pk_ta_ready),
      .fsm_cut           (fsm_cut),
      .reg_ta_max_seg    (reg_ta_max_seg),
      .ta_reg_mismatch   (ta_reg_mismatch)
  );

  // channel sources
  source_e                  source        [NUM_VC];
  credit_e                  credit        [NUM_VC];
  int                       packet_len    [NUM_VC];
  int                       fill          [NUM_VC];
  int                       position      [NUM_VC];
  int                       slow_period;

  // credits as the peer would report them
  logic      [CREDIT_W-1:0] consumed      [NUM_VC];
  logic      [CREDIT_W-1:0] freed         [NUM_VC];
  logic      [CREDIT_W-1:0] reported      [NUM_VC];
  logic      [CREDIT_W-1:0] announced     [NUM_VC];
  logic      [    VC_W-1:0] report_vc;

  // packer model, one beat per cycle
  int                       packer_busy;
  int                       queued;
  bit                       packer_hold;
  seg_desc_t                granted_desc  [     $];
  seg_desc_t                taken_desc    [     $];

  // reference arbiter
  int                       quantum;
  int                       deficit       [NUM_VC];
  int                       turn_vc;
  bit                       turn_live;
  bit                       ready_ref     [NUM_VC];
  int                       length_ref    [NUM_VC];

  // results
  longint                   beats         [NUM_VC];
  longint                   grants        [NUM_VC];
  longint                   unready       [NUM_VC];
  longint                   packet_ends   [NUM_VC];
  longint                   busy_cycles;
  longint                   window_cycles;
  bit                       measuring;
  int                       errors;
  int                       checks;
  longint                   cycle;

  task automatic fail(string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endtask

  function automatic int min3(input int a, input int b, input int c);
    int m;
    m = a < b ? a : b;
    return m < c ? m : c;
  endfunction

  // offer of each channel, beats of the packet at the head of its ingress
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      int in_packet;
      int held;
      in_packet = packet_len[vc] - position[vc];
      held = fill[vc] < in_packet ? fill[vc] : in_packet;
      if (held > 15) held = 15;
      br_ta_offer[vc] = '0;
      br_ta_offer[vc].held = SEG_LEN_W'(held);
      br_ta_offer[vc].eop_held = fill[vc] >= in_packet;
      br_ta_offer[vc].sop = position[vc] == 0;
      br_ta_offer[vc].id = AXI_ID_W'(vc);
      br_ta_offer[vc].last_bytes = '1;
    end
  end

  assign pk_ta_ready = ta_pk_valid && packer_busy == 0 && !packer_hold;

  // segment rule and turn order of the specification
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      int available;
      int held;
      int in_packet;
      in_packet = packet_len[vc] - position[vc];
      held = fill[vc] < in_packet ? fill[vc] : in_packet;
      if (held > 15) held = 15;
      available = int'(CREDIT_W'(reported[vc] - consumed[vc]));
      length_ref[vc] = min3(held, available, quantum);
      ready_ref[vc] = length_ref[vc] >= 1;
    end
  end

  // the channel that the rule grants next, -1 for none
  function automatic int reference_pick();
    if (queued >= 2 || fsm_cut) return -1;
    if (turn_live && ready_ref[turn_vc]) return turn_vc;
    for (int step = 1; step <= NUM_VC; step++) begin
      int vc;
      vc = (turn_vc + step) % NUM_VC;
      if (ready_ref[vc]) return vc;
    end
    return -1;
  endfunction

  // a grant ends the live turn of another channel, which loses what is left of its quantum
  task automatic reference_grant(input int vc, input int length);
    if (!(turn_live && turn_vc == vc)) begin
      if (turn_live) deficit[turn_vc] = 0;
      deficit[vc] += quantum;
    end
    deficit[vc] -= length;
    turn_vc   = vc;
    turn_live = deficit[vc] > 0;
  endtask

  task automatic reference_clear();
    for (int vc = 0; vc < NUM_VC; vc++) deficit[vc] = 0;
    turn_live = 1'b0;
  endtask

  // one clock edge of the channel, credit and packer models
  // Everything the design reads is written with nonblocking assignments, so the design samples the
  // values of the cycle that ends at this edge.
  always @(posedge clk) begin
    int expected;
    int granted;
    int length;
    int next_fill[NUM_VC];
    int next_position[NUM_VC];
    int next_busy;
    cycle++;
    if (rst_n) begin
      expected = reference_pick();
      granted  = -1;
      for (int vc = 0; vc < NUM_VC; vc++) if (ta_br_grant[vc]) granted = vc;
      checks++;
      if (granted != expected)
        fail($sformatf("grant to channel %0d where the rule grants channel %0d", granted, expected
             ));
      if (measuring) begin
        window_cycles++;
        if (packer_busy != 0 || ta_pk_valid) busy_cycles++;
        for (int vc = 0; vc < NUM_VC; vc++)
        if (source[vc] == SourceFull && credit[vc] == CreditPlenty && !ready_ref[vc]) unready[vc]++;
      end

      next_fill = fill;
      next_position = position;
      if (granted >= 0) begin
        length = int'(ta_br_grant_len[granted]);
        if (length != length_ref[granted])
          fail($sformatf(
               "channel %0d granted %0d beats, the rule gives %0d",
               granted,
               length,
               length_ref[granted]
               ));
        reference_grant(granted, length);
        begin
          seg_desc_t desc;
          desc = '0;
          desc.vc = VC_W'(granted);
          desc.len = SEG_LEN_W'(length);
          desc.sop = position[granted] == 0;
          desc.eop = position[granted] + length == packet_len[granted];
          granted_desc.push_back(desc);
        end
        consumed[granted] = consumed[granted] + CREDIT_W'(length);
        next_fill[granted] -= length;
        next_position[granted] += length;
        if (next_position[granted] >= packet_len[granted]) next_position[granted] = 0;
        if (measuring) begin
          beats[granted] += length;
          grants[granted]++;
        end
      end
      if (fsm_cut) reference_clear();

      // descriptor queue and packer, descriptors taken in grant order with their granted length
      next_busy = packer_busy;
      if (next_busy > 0) next_busy--;
      if (ta_pk_valid && pk_ta_ready) begin
        next_busy = int'(ta_pk_desc.len) - 1;
        checks++;
        if (granted_desc.size() == 0) begin
          fail("descriptor taken without a grant");
        end else begin
          seg_desc_t desc;
          desc = granted_desc.pop_front();
          if (ta_pk_desc.vc != desc.vc || ta_pk_desc.len != desc.len || ta_pk_desc.sop != desc.sop
              || ta_pk_desc.eop != desc.eop)
            fail($sformatf(
                 "descriptor channel %0d, %0d beats, sop %b, eop %b, granted %0d, %0d, %b, %b",
                 ta_pk_desc.vc,
                 ta_pk_desc.len,
                 ta_pk_desc.sop,
                 ta_pk_desc.eop,
                 desc.vc,
                 desc.len,
                 desc.sop,
                 desc.eop
                 ));
          if (desc.eop) packet_ends[desc.vc]++;
          taken_desc.push_back(desc);
        end
      end
      queued = queued + (granted >= 0 ? 1 : 0) - (ta_pk_valid && pk_ta_ready ? 1 : 0);
      if (fsm_cut) begin
        queued = 0;
        granted_desc.delete();
      end

      // sources at one beat per cycle
      for (int vc = 0; vc < NUM_VC; vc++)
      if (source[vc] == SourceFull && next_fill[vc] < INGRESS_BEATS) next_fill[vc]++;

      // the peer frees entries at once, or one every slow_period cycles
      if (rr_ta_credit_valid) reported[rr_ta_credit_vc] = rr_ta_credit_count;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        case (credit[vc])
          CreditPlenty: announced[vc] <= consumed[vc] + CREDIT_W'(PLENTY);
          CreditSlow: begin
            if (freed[vc] != consumed[vc] && cycle % slow_period == 0) freed[vc] = freed[vc] + 1'b1;
            announced[vc] <= freed[vc] + CREDIT_W'(2);
          end
          default: announced[vc] <= '0;
        endcase
      end
      fill <= next_fill;
      position <= next_position;
      packer_busy <= next_busy;
      report_vc <= report_vc + 1'b1;
    end
  end

  assign rr_ta_credit_valid = rst_n && !fsm_cut;
  assign rr_ta_credit_vc    = report_vc;
  assign rr_ta_credit_count = announced[report_vc];

  task automatic configure(input source_e sources[NUM_VC], input credit_e credits[NUM_VC],
                           input int lengths[NUM_VC], input int max_segment);
    @(negedge clk);
    fsm_cut = 1'b1;
    @(negedge clk);
    fsm_cut = 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      source[vc] = sources[vc];
      credit[vc] = credits[vc];
      packet_len[vc] = lengths[vc];
      fill[vc] = 0;
      position[vc] = 0;
      consumed[vc] = '0;
      freed[vc] = '0;
      reported[vc] = '0;
      announced[vc] = '0;
      beats[vc] = 0;
      grants[vc] = 0;
      unready[vc] = 0;
      packet_ends[vc] = 0;
    end
    packer_busy = 0;
    packer_hold = 1'b0;
    taken_desc.delete();
    reg_ta_max_seg = SEG_LEN_W'(max_segment);
    quantum = max_segment;
    busy_cycles = 0;
    window_cycles = 0;
  endtask

  task automatic run_window();
    repeat (WARMUP) @(negedge clk);
    measuring = 1'b1;
    repeat (WINDOW) @(negedge clk);
    measuring = 1'b0;
  endtask

  // every fully served channel within 1/N of the beats, three quanta either way
  task automatic expect_shares(input string phase, input bit fair[NUM_VC], input longint served);
    int n;
    longint total;
    n = 0;
    total = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (fair[vc]) begin
        n++;
        total += beats[vc];
      end
      $display("%s: channel %0d, %0d beats in %0d segments, %0.2f%% of the beats", phase, vc,
               beats[vc], grants[vc], 100.0 * real'(beats[vc]) / real'(served));
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!fair[vc]) continue;
      checks++;
      if (unready[vc] != 0)
        fail($sformatf("%s: channel %0d was not ready in %0d cycles", phase, vc, unready[vc]));
      checks++;
      if (beats[vc] * n > total + 3 * quantum * n || beats[vc] * n < total - 3 * quantum * n)
        fail($sformatf(
             "%s: channel %0d has %0d of %0d beats, 1/%0d share %0d",
             phase,
             vc,
             beats[vc],
             total,
             n,
             total / n
             ));
    end
    checks++;
    if (busy_cycles != window_cycles)
      fail($sformatf(
           "%s: packer idle in %0d cycles with segments ready", phase, window_cycles - busy_cycles
           ));
  endtask

  function automatic longint all_beats();
    longint total;
    total = 0;
    for (int vc = 0; vc < NUM_VC; vc++) total += beats[vc];
    return total;
  endfunction

  task automatic phase_mixed(input int max_segment);
    string phase;
    phase = $sformatf("one, eight, three and long beats, max %0d", max_segment);
    configure('{SourceFull, SourceFull, SourceFull, SourceFull},
              '{CreditPlenty, CreditPlenty, CreditPlenty, CreditPlenty}, '{1, 8, 3, 64},
              max_segment);
    run_window();
    expect_shares(phase, '{1, 1, 1, 1}, all_beats());
  endtask

  task automatic phase_pair();
    configure('{SourceFull, SourceFull, SourceNone, SourceNone},
              '{CreditPlenty, CreditPlenty, CreditPlenty, CreditPlenty}, '{1, 64, 1, 1}, 8);
    run_window();
    expect_shares("one-beat beside eight-beat segments", '{1, 1, 0, 0}, all_beats());
    for (int vc = 2; vc < NUM_VC; vc++) begin
      checks++;
      if (beats[vc] != 0) fail($sformatf("channel %0d without data sent %0d beats", vc, beats[vc]));
    end
  endtask

  // channel 1 runs out of credits, channel 2 has data and none, channel 3 credits and no data
  task automatic phase_credits();
    longint credited;
    slow_period = 10;
    configure('{SourceFull, SourceFull, SourceFull, SourceNone},
              '{CreditPlenty, CreditSlow, CreditNone, CreditPlenty}, '{1, 64, 8, 8}, 8);
    run_window();
    expect_shares("credits running out", '{1, 0, 0, 0}, all_beats());
    credited = WINDOW / slow_period;
    checks++;
    if (beats[1] < credited - 2 || beats[1] > credited + 4)
      fail($sformatf("channel 1 sent %0d beats on about %0d credits", beats[1], credited));
    checks++;
    if (beats[2] != 0 || beats[3] != 0)
      fail($sformatf("channels without credits or data sent %0d and %0d beats", beats[2], beats[3]
           ));
    checks++;
    if (beats[0] + beats[1] != window_cycles)
      fail($sformatf(
           "%0d beats in %0d cycles with channel 0 always ready", beats[0] + beats[1], window_cycles
           ));
  endtask

  // beats of channel 0 held in one step, then granted within the limit
  task automatic hand_over(input string phase, input int count, input int limit);
    int     waited;
    longint granted_before;
    granted_before = beats[0];
    fill[0] = fill[0] + count;
    waited = 0;
    while (beats[0] < granted_before + count && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (beats[0] != granted_before + count)
      fail($sformatf(
           "%s: %0d of %0d held beats granted in %0d cycles",
           phase,
           beats[0] - granted_before,
           count,
           limit
           ));
  endtask

  // the head of a 20-beat packet, then a pause, then the rest of the packet
  task automatic phase_paused(input bit busy);
    int      heads  [11] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16};
    int      limit;
    source_e others;
    string   phase;
    others = busy ? SourceFull : SourceNone;
    limit  = busy ? BUSY_LIMIT : IDLE_LIMIT;
    foreach (heads[i]) begin
      phase = $sformatf("%0d of 20 beats held, %s", heads[i],
                        busy ? "beside busy channels" : "link idle");
      configure('{SourceHeld, others, others, others},
                '{CreditPlenty, CreditPlenty, CreditPlenty, CreditPlenty}, '{20, 8, 3, 64}, 8);
      repeat (busy ? WARMUP : 8) @(negedge clk);
      measuring = 1'b1;

      hand_over(phase, heads[i], limit);
      checks++;
      if (grants[0] != (heads[i] + 7) / 8)
        fail($sformatf("%s: %0d segments, expected %0d", phase, grants[0], (heads[i] + 7) / 8));

      repeat (PAUSE) @(negedge clk);
      checks++;
      if (beats[0] != heads[i] || packet_ends[0] != 0)
        fail($sformatf(
             "%s: %0d beats and %0d packet ends during the pause", phase, beats[0], packet_ends[0]
             ));

      hand_over({phase, ", rest"}, 20 - heads[i], limit);
      repeat (limit) @(negedge clk);
      checks++;
      if (packet_ends[0] != 1)
        fail($sformatf("%s: %0d segments ended the packet", phase, packet_ends[0]));
      measuring = 1'b0;
      $display("%s: %0d beats in %0d segments", phase, beats[0], grants[0]);
    end
  endtask

  // a MAX_SEGMENT write while two full segments wait for a held packer
  task automatic phase_max_write();
    int taken;
    configure('{SourceFull, SourceFull, SourceFull, SourceFull},
              '{CreditPlenty, CreditPlenty, CreditPlenty, CreditPlenty}, '{64, 64, 64, 64}, 8);
    repeat (WARMUP) @(negedge clk);
    packer_hold = 1'b1;
    repeat (50) @(negedge clk);
    checks++;
    if (queued != 2) fail($sformatf("%0d descriptors wait with the packer held", queued));
    reg_ta_max_seg = SEG_LEN_W'(3);
    quantum = 3;
    taken = taken_desc.size();
    repeat (50) @(negedge clk);
    checks++;
    if (taken_desc.size() != taken) fail("descriptor taken while the packer is held");
    packer_hold = 1'b0;
    repeat (200) @(negedge clk);
    for (int i = taken; i < taken_desc.size(); i++) begin
      checks++;
      // the two granted before the write keep their length, a shorter one later ends a packet
      if (i < taken + 2 ? taken_desc[i].len != SEG_LEN_W'(8) : taken_desc[i].len > SEG_LEN_W'(3)
          || (taken_desc[i].len != SEG_LEN_W'(3) && !taken_desc[i].eop))
        fail(
            $sformatf(
            "descriptor %0d after the MAX_SEGMENT write has %0d beats", i - taken, taken_desc[i].len
            ));
    end
    checks++;
    if (taken_desc.size() < taken + 20)
      fail($sformatf("%0d descriptors after the packer resumed", taken_desc.size() - taken));
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    measuring = 1'b0;
    fsm_cut = 1'b0;
    queued = 0;
    packer_busy = 0;
    packer_hold = 1'b0;
    report_vc = '0;
    slow_period = 10;
    reg_ta_max_seg = SEG_LEN_W'(MAX_SEG_BEATS);
    quantum = MAX_SEG_BEATS;
    turn_vc = 0;
    reference_clear();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      source[vc] = SourceNone;
      credit[vc] = CreditNone;
      packet_len[vc] = 1;
      fill[vc] = 0;
      position[vc] = 0;
      consumed[vc] = '0;
      freed[vc] = '0;
      reported[vc] = '0;
      announced[vc] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("pause")) begin
      phase_paused(1'b0);
      phase_paused(1'b1);
      phase_max_write();
    end else begin
      phase_pair();
      phase_mixed(8);
      phase_mixed(5);
      phase_credits();
    end

    $display("%0d checks", checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

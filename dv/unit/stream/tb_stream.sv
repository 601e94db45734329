`include "tb_upset.svh"

module tb_stream;
  import ptd_pkg::*;

  import "DPI-C" function byte unsigned ref_check_bits(input longint unsigned data);
  import "DPI-C" function int ref_decode(
    input longint unsigned data,
    input byte unsigned check,
    output longint unsigned data_out
  );

  localparam int unsigned NCH = 2;
  localparam int unsigned FIFO_DEPTH = RX_DEPTH;
  localparam int unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned TX_TARGETS = 8;
  localparam int unsigned RX_TARGETS = 4;
  localparam int unsigned UPSET_TARGETS = NCH * (TX_TARGETS + RX_TARGETS);
  localparam int unsigned PAYLOAD_TARGETS = 6;
  localparam int unsigned HALF_W = QWORDS_PER_BEAT * CODE_W / 2;
  localparam int unsigned RX_PAYLOAD_W = BEAT_CODE_W + $bits(rx_tag_code_t);
  localparam int unsigned PAYLOAD_MIN_HITS = 20;
  localparam int unsigned ERROR_LIMIT = 10;

  typedef struct {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
  } in_beat_t;

  typedef struct {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  user;
    logic                  any_data;
  } out_beat_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        fsm_cut = 1'b0;
  logic                        fsm_failed = 1'b0;

  // per-channel wiring
  logic       [    BEAT_W-1:0] s_tdata           [NCH];
  logic       [BEAT_BYTES-1:0] s_tkeep           [NCH];
  logic                        s_tlast           [NCH];
  logic                        s_tvalid          [NCH];
  logic                        s_tready          [NCH];
  txc_offer_t                  offer             [NCH];
  txc_beat_t                   pk_beat           [NCH];
  logic                        grant             [NCH];
  logic       [ SEG_LEN_W-1:0] grant_len;
  logic                        pop               [NCH];
  logic                        keep_error        [NCH];
  logic                        corrected         [NCH];
  logic                        uncorrectable     [NCH];
  logic                        tx_loss           [NCH];
  logic                        rx_corrected      [NCH];
  rx_entry_t                   vb_entry          [NCH];
  logic                        vb_valid          [NCH];
  logic                        vb_ready          [NCH];
  logic       [    BEAT_W-1:0] m_tdata           [NCH];
  logic       [BEAT_BYTES-1:0] m_tkeep           [NCH];
  logic                        m_tlast           [NCH];
  logic                        m_tuser           [NCH];
  logic                        m_tvalid          [NCH];
  logic                        m_tready          [NCH];
  logic                        tx_mismatch       [NCH];
  logic                        rx_mismatch       [NCH];
  logic                        rx_loss           [NCH];

  // lockstep copies, never upset
  logic                        ref_s_tready      [NCH];
  txc_offer_t                  ref_offer         [NCH];
  txc_beat_t                   ref_pk_beat       [NCH];
  logic                        ref_keep_error    [NCH];
  logic                        ref_corrected     [NCH];
  logic                        ref_uncorrectable [NCH];
  logic                        ref_tx_loss       [NCH];
  logic                        ref_rx_corrected  [NCH];
  logic                        ref_tx_mismatch   [NCH];
  logic                        ref_vb_ready      [NCH];
  logic       [    BEAT_W-1:0] ref_m_tdata       [NCH];
  logic       [BEAT_BYTES-1:0] ref_m_tkeep       [NCH];
  logic                        ref_m_tlast       [NCH];
  logic                        ref_m_tuser       [NCH];
  logic                        ref_m_tvalid      [NCH];
  logic                        ref_rx_mismatch   [NCH];
  logic                        ref_rx_loss       [NCH];

  for (genvar c = 0; c < NCH; c++) begin : g_ch
    ptd_axis_tx u_tx (
        .clk                 (clk),
        .rst_n               ({4{rst_n}}),
        .s_axis_tdata        (s_tdata[c]),
        .s_axis_tkeep        (s_tkeep[c]),
        .s_axis_tlast        (s_tlast[c]),
        .s_axis_tvalid       (s_tvalid[c]),
        .s_axis_tready       (s_tready[c]),
        .br_ta_offer         (offer[c]),
        .br_pk_beat          (pk_beat[c]),
        .ta_br_grant         (grant[c]),
        .ta_br_grant_len     (grant_len),
        .pk_br_pop           (pop[c]),
        .fsm_cut             (fsm_cut),
        .fsm_failed          (fsm_failed),
        .br_reg_keep_error   (keep_error[c]),
        .br_reg_corrected    (corrected[c]),
        .br_reg_uncorrectable(uncorrectable[c]),
        .br_fsm_loss         (tx_loss[c]),
        .br_reg_mismatch     (tx_mismatch[c])
    );

    ptd_axis_tx u_tx_ref (
        .clk                 (clk),
        .rst_n               ({4{rst_n}}),
        .s_axis_tdata        (s_tdata[c]),
        .s_axis_tkeep        (s_tkeep[c]),
        .s_axis_tlast        (s_tlast[c]),
        .s_axis_tvalid       (s_tvalid[c]),
        .s_axis_tready       (ref_s_tready[c]),
        .br_ta_offer         (ref_offer[c]),
        .br_pk_beat          (ref_pk_beat[c]),
        .ta_br_grant         (grant[c]),
        .ta_br_grant_len     (grant_len),
        .pk_br_pop           (pop[c]),
        .fsm_cut             (fsm_cut),
        .fsm_failed          (fsm_failed),
        .br_reg_keep_error   (ref_keep_error[c]),
        .br_reg_corrected    (ref_corrected[c]),
        .br_reg_uncorrectable(ref_uncorrectable[c]),
        .br_fsm_loss         (ref_tx_loss[c]),
        .br_reg_mismatch     (ref_tx_mismatch[c])
    );

    ptd_axis_rx u_rx (
        .clk             (clk),
        .rst_n           ({4{rst_n}}),
        .vb_br_entry     (vb_entry[c]),
        .vb_br_valid     (vb_valid[c]),
        .br_vb_ready     (vb_ready[c]),
        .m_axis_tdata    (m_tdata[c]),
        .m_axis_tkeep    (m_tkeep[c]),
        .m_axis_tlast    (m_tlast[c]),
        .m_axis_tuser    (m_tuser[c]),
        .m_axis_tvalid   (m_tvalid[c]),
        .m_axis_tready   (m_tready[c]),
        .br_reg_corrected(rx_corrected[c]),
        .br_reg_loss     (rx_loss[c]),
        .br_reg_mismatch (rx_mismatch[c])
    );

    ptd_axis_rx u_rx_ref (
        .clk             (clk),
        .rst_n           ({4{rst_n}}),
        .vb_br_entry     (vb_entry[c]),
        .vb_br_valid     (vb_valid[c]),
        .br_vb_ready     (ref_vb_ready[c]),
        .m_axis_tdata    (ref_m_tdata[c]),
        .m_axis_tkeep    (ref_m_tkeep[c]),
        .m_axis_tlast    (ref_m_tlast[c]),
        .m_axis_tuser    (ref_m_tuser[c]),
        .m_axis_tvalid   (ref_m_tvalid[c]),
        .m_axis_tready   (m_tready[c]),
        .br_reg_corrected(ref_rx_corrected[c]),
        .br_reg_loss     (ref_rx_loss[c]),
        .br_reg_mismatch (ref_rx_mismatch[c])
    );
  end

  always #5 clk = ~clk;

  // test state
  in_beat_t                          src_q            [          NCH] [              $];
  out_beat_t                         exp_q            [          NCH] [              $];
  rx_entry_t                         fifo_q           [          NCH] [              $];
  int                                src_rate         [          NCH];
  int                                out_rate         [          NCH];
  int                                src_pause        [          NCH];
  int                                pause_percent;
  int                                link_gap_percent;
  int                                budget           [          NCH];
  int                                max_seg;
  bit                                link_hold;
  int                                errors;
  int                                checks;
  int                                cycles;
  int                                keep_errors      [          NCH];
  int                                corrections      [          NCH];
  int                                uncorrectables   [          NCH];
  int                                losses           [          NCH];
  int                                tx_losses        [          NCH];
  int                                rx_corrections   [          NCH];
  int                                losses_expected  [          NCH];
  bit                                model_drop       [          NCH];
  bit                                model_bad        [          NCH];
  int                                link_pops;
  int                                beats_out        [          NCH];
  int unsigned                       seed;

  // transmit scoreboard, the stored input beats in pop order
  logic        [         BEAT_W-1:0] tx_exp_q         [          NCH] [              $];
  bit                                tx_track;
  int                                pop_checks;

  // payload upsets
  bit                                payload_run;
  int                                tx_flips_due     [          NCH];
  int                                tx_doubles_due   [          NCH];
  int                                tx_flips_seen    [          NCH];
  int                                tx_doubles_seen  [          NCH];
  int                                rx_flips_due     [          NCH];
  int                                ram_flips        [          NCH];
  int                                ram_flips_due    [          NCH];
  int                                payload_flips    [          NCH];
  int                                payload_hits     [          NCH] [PAYLOAD_TARGETS];

  // upsets of voted registers
  logic        [`TB_UPSET_MAX_W-1:0] tb_upset_word;
  bit                                upset_run;
  int                                upsets;
  int                                mismatch_cycles;
  int                                lockstep_checks;
  int                                upset_hits       [UPSET_TARGETS];
  int                                copy_hits        [            3];

  // link segment in progress
  int                                seg_ch;
  int                                seg_left;
  bit                                seg_sop;
  bit                                seg_eop;
  bit                                seg_first;
  logic        [     BYTE_CNT_W-1:0] seg_bytes;
  int                                rr_next;
  bit                                last_pushed_eop  [          NCH];
  bit                                granted_mid      [          NCH];

  // handshakes of the current cycle, taken at the next edge
  bit                                src_hs           [          NCH];
  bit                                vb_hs            [          NCH];
  bit                                out_hs           [          NCH];
  out_beat_t                         out_seen         [          NCH];
  bit                                tready_reset_ok;

  // ingress buffer as the testbench counts it, for the TREADY rule
  int                                ingress_count    [          NCH];
  bit                                ingress_open     [          NCH];
  bit                                ingress_drop     [          NCH];
  bit                                cut_before;
  int                                tready_checks;
  int                                full_cycles;

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      value[w*32+:32] = $urandom();
    end
    return value;
  endfunction

  // bench codes, from the C encoder
  function automatic beat_code_t encode_beat(logic [BEAT_W-1:0] data);
    beat_code_t code;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      code[q] = {ref_check_bits(data[q*QWORD_W+:QWORD_W]), data[q*QWORD_W+:QWORD_W]};
    end
    return code;
  endfunction

  function automatic rx_tag_code_t encode_tag(rx_tag_t tag);
    rx_tag_code_t code;
    code.tag   = tag;
    code.check = ref_check_bits(QWORD_W'(tag));
    return code;
  endfunction

  // decoded data and flipped bits per qword
  function automatic logic [BEAT_W-1:0] decode_beat(beat_code_t code,
                                                    output int distance[QWORDS_PER_BEAT]);
    logic       [BEAT_W-1:0] data;
    beat_code_t              clean;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      longint unsigned word;
      void'(ref_decode(code[q][QWORD_W-1:0], code[q][CODE_W-1:QWORD_W], word));
      data[q*QWORD_W+:QWORD_W] = word;
    end
    clean = encode_beat(data);
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      distance[q] = $countones(code[q] ^ clean[q]);
    end
    return data;
  endfunction

  function automatic logic [BEAT_BYTES-1:0] low_bytes(int count);
    logic [BEAT_BYTES-1:0] mask = '0;
    for (int b = 0; b < count; b++) begin
      mask[b] = 1'b1;
    end
    return mask;
  endfunction

  // kept bytes as the stream rule defines them
  function automatic int kept_bytes(logic [BEAT_BYTES-1:0] keep);
    int count = 1;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (keep[b]) begin
        count = b + 1;
      end
    end
    return count;
  endfunction

  task automatic fail(string text);
    errors++;
    $error("%s", text);

    // stop early, a broken bridge would otherwise log every beat until the watchdog
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors, stopped", errors);
    end
  endtask

  // queue one packet with its expected output
  task automatic send_packet(int ch, int bytes, bit expect_out = 1'b1);
    int beats = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int i = 0; i < beats; i++) begin
      in_beat_t  in_beat;
      out_beat_t out_beat;
      in_beat.data = random_beat();
      in_beat.last = (i == beats - 1);
      in_beat.keep = in_beat.last ? low_bytes(bytes - i * BEAT_BYTES) : '1;
      src_q[ch].push_back(in_beat);
      out_beat.data     = in_beat.data;
      out_beat.keep     = in_beat.keep;
      out_beat.last     = in_beat.last;
      out_beat.user     = 1'b0;
      out_beat.any_data = 1'b0;
      if (expect_out) begin
        exp_q[ch].push_back(out_beat);
      end
    end
  endtask

  task automatic send_raw(int ch, logic [BEAT_BYTES-1:0] keep, bit last);
    in_beat_t  in_beat;
    out_beat_t out_beat;
    in_beat.data = random_beat();
    in_beat.keep = keep;
    in_beat.last = last;
    src_q[ch].push_back(in_beat);
    out_beat.data     = in_beat.data;
    out_beat.keep     = last ? low_bytes(kept_bytes(keep)) : '1;
    out_beat.last     = last;
    out_beat.user     = 1'b0;
    out_beat.any_data = 1'b0;
    exp_q[ch].push_back(out_beat);
  endtask

  function automatic int random_length();
    int pick = $urandom_range(0, 9);
    case (pick)
      0: return 1;
      1: return $urandom_range(1, 32);
      2: return 32 * $urandom_range(1, 16);
      3: return 32 * $urandom_range(1, 16) + 1;
      4: return 4096;
      default: return $urandom_range(1, 4096);
    endcase
  endfunction

  function automatic bit idle();
    for (int c = 0; c < NCH; c++) begin
      if (src_q[c].size() != 0 || s_tvalid[c] || fifo_q[c].size() != 0 || exp_q[c].size() != 0 ||
          vb_valid[c] || m_tvalid[c]) begin
        return 1'b0;
      end
    end
    return seg_left == 0;
  endfunction

  task automatic wait_idle(string phase, int limit = 400_000);
    int waited = 0;
    while (!idle()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "%s: traffic did not drain (%0d/%0d beats left)",
             phase,
             exp_q[0].size(),
             exp_q[1].size()
             ));
        return;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  // change knobs just after a rising edge, so the whole cycle sees them
  task automatic sync();
    @(posedge clk);
    #1;
  endtask

  function automatic int credits(int ch);
    int free = FIFO_DEPTH - fifo_q[ch].size();
    return (budget[ch] < free) ? budget[ch] : free;
  endfunction

  // cycle model, run at the falling edge where every input of this cycle is known
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        s_tvalid[c] = 1'b0;
        grant[c]    = 1'b0;
        pop[c]      = 1'b0;
        vb_valid[c] = 1'b0;
        m_tready[c] = 1'b0;
        src_hs[c]   = 1'b0;
        vb_hs[c]    = 1'b0;
        out_hs[c]   = 1'b0;
        if (s_tready[c]) begin
          tready_reset_ok = 1'b0;
        end
        ingress_count[c] = 0;
        ingress_open[c]  = 1'b0;
        ingress_drop[c]  = 1'b0;
      end
      cut_before = 1'b0;
    end else begin
      cycles++;

      // ingress count after the cycle before
      for (int c = 0; c < NCH; c++) begin
        if (src_hs[c]) ingress_open[c] = !s_tlast[c];
        if (cut_before) begin
          ingress_count[c] = 0;
          ingress_drop[c]  = ingress_open[c];
        end else begin
          if (src_hs[c] && !ingress_drop[c]) ingress_count[c]++;
          if (src_hs[c] && s_tlast[c]) ingress_drop[c] = 1'b0;
          if (pop[c]) ingress_count[c]--;
        end
      end

      // TREADY rule, from the second cycle after reset and while not failed
      for (int c = 0; c < NCH; c++) begin
        if (cycles > 1 && !fsm_failed) begin
          bit room;
          room = ingress_count[c] < int'(INGRESS_DEPTH);
          tready_checks++;
          if (!room) full_cycles++;
          if (s_tready[c] !== room) begin
            fail($sformatf(
                 "channel %0d: TREADY %b with %0d of %0d beats buffered",
                 c,
                 s_tready[c],
                 ingress_count[c],
                 INGRESS_DEPTH
                 ));
          end
        end
      end

      // handshakes of the cycle before
      for (int c = 0; c < NCH; c++) begin
        if (src_hs[c]) begin
          if (tx_track) tx_exp_q[c].push_back(src_q[c][0].data);
          void'(src_q[c].pop_front());
          if ($urandom_range(0, 99) < pause_percent) begin
            src_pause[c] = $urandom_range(10, 60);
          end
        end
        if (vb_hs[c]) begin
          void'(fifo_q[c].pop_front());
        end
        if (out_hs[c]) begin
          check_output(c);
        end
        if (keep_error[c]) keep_errors[c]++;
        if (corrected[c]) begin
          corrections[c]++;
          if (ram_flips_due[c] > 0) ram_flips_due[c]--;
          else fail($sformatf("channel %0d: ingress correction without a stored flip", c));
        end
        if (uncorrectable[c]) uncorrectables[c]++;
        if (rx_loss[c]) losses[c]++;
        if (tx_loss[c]) tx_losses[c]++;
        if (rx_corrected[c]) begin
          rx_corrections[c]++;
          if (rx_flips_due[c] > 0) rx_flips_due[c]--;
        end
      end

      // sources
      for (int c = 0; c < NCH; c++) begin
        if (!(s_tvalid[c] && !src_hs[c])) begin
          if (src_pause[c] > 0) begin
            src_pause[c]--;
            s_tvalid[c] = 1'b0;
          end else begin
            s_tvalid[c] = (src_q[c].size() != 0) && ($urandom_range(0, 99) < src_rate[c]);
          end
          if (src_q[c].size() != 0) begin
            s_tdata[c] = src_q[c][0].data;
            s_tkeep[c] = src_q[c][0].keep;
            s_tlast[c] = src_q[c][0].last;
          end
        end
      end

      // receive buffers, first word fall through
      for (int c = 0; c < NCH; c++) begin
        vb_valid[c] = fifo_q[c].size() != 0;
        if (vb_valid[c]) begin
          vb_entry[c] = fifo_q[c][0];
        end
      end

      // link: one beat per cycle, a segment of every held and credited beat up to the maximum
      for (int c = 0; c < NCH; c++) begin
        grant[c] = 1'b0;
        pop[c]   = 1'b0;
      end
      if (!fsm_cut && seg_left > 0 && $urandom_range(0, 99) >= link_gap_percent) begin
        rx_entry_t entry;
        rx_tag_t   tag;
        pop[seg_ch]    = 1'b1;
        tag            = '0;
        tag.sop        = seg_sop && seg_first;
        tag.eop        = seg_eop && (seg_left == 1);
        tag.last_bytes = tag.eop ? seg_bytes : '0;
        entry          = '0;
        entry.tag      = encode_tag(tag);
        check_pop(seg_ch, pk_beat[seg_ch].data, entry.data);
        fifo_q[seg_ch].push_back(entry);
        last_pushed_eop[seg_ch] = tag.eop;
        budget[seg_ch]--;
        seg_first = 1'b0;
        seg_left--;
        link_pops++;
      end
      if (!fsm_cut && !link_hold && seg_left == 0) begin
        for (int k = 0; k < NCH; k++) begin
          int c;
          int held;
          int room;
          int len;
          c = (rr_next + k) % NCH;
          held = int'(offer[c].held);
          room = credits(c);
          len = held;
          if (room < len) len = room;
          if (max_seg < len) len = max_seg;
          if (len >= 1) begin
            checks++;
            if (offer[c].sop !== !granted_mid[c] || offer[c].flag_mask !== '0 || offer[c].id !== '0 ||
                offer[c].kind !== KIND_WRITE) begin
              fail($sformatf(
                   "channel %0d: offer sop %b flags %h id %h kind %b, expected sop %b",
                   c,
                   offer[c].sop,
                   offer[c].flag_mask,
                   offer[c].id,
                   offer[c].kind,
                   !granted_mid[c]
                   ));
            end
            granted_mid[c] = !(offer[c].eop_held && (len == held));
            grant[c]  = 1'b1;
            grant_len = SEG_LEN_W'(len);
            seg_ch    = c;
            seg_left  = len;
            seg_sop   = offer[c].sop;
            seg_eop   = offer[c].eop_held && (len == held);
            seg_bytes = offer[c].last_bytes;
            seg_first = 1'b1;
            rr_next   = (c + 1) % NCH;
            break;
          end
        end
      end

      // stream outputs
      for (int c = 0; c < NCH; c++) begin
        m_tready[c] = $urandom_range(0, 99) < out_rate[c];
      end

      // handshakes of this cycle
      for (int c = 0; c < NCH; c++) begin
        src_hs[c] = s_tvalid[c] && s_tready[c];
        vb_hs[c] = vb_valid[c] && vb_ready[c];
        out_hs[c] = m_tvalid[c] && m_tready[c];
        out_seen[c].data = m_tdata[c];
        out_seen[c].keep = m_tkeep[c];
        out_seen[c].last = m_tlast[c];
        out_seen[c].user = m_tuser[c];
        if (fsm_failed && s_tready[c]) begin
          fail($sformatf("channel %0d: TREADY high while failed", c));
        end
      end

      cut_before = fsm_cut;

      if (cycles > CYCLE_LIMIT) begin
        $error("watchdog: %0d cycles", cycles);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // The link model decodes a popped beat and hands a clean code on, as the retry units do across the
  // link, so a flip is seen exactly once at the pop.
  task automatic check_pop(int ch, beat_code_t code, output beat_code_t relayed);
    logic [BEAT_W-1:0] data;
    int                distance     [QWORDS_PER_BEAT];
    bit                double_found;
    int                flipped;
    data = decode_beat(code, distance);
    relayed = encode_beat(data);
    double_found = 1'b0;
    flipped = 0;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      checks++;
      if (distance[q] == 1) begin
        flipped++;
        tx_flips_seen[ch]++;
        if (tx_flips_due[ch] > 0) tx_flips_due[ch]--;
        else fail($sformatf("channel %0d: popped qword %0d with a flip that was not made", ch, q));
      end else if (distance[q] > 1) begin
        double_found = 1'b1;
        tx_doubles_seen[ch]++;
        if (tx_doubles_due[ch] > 0) tx_doubles_due[ch]--;
        else
          fail($sformatf("channel %0d: popped qword %0d with %0d bits wrong", ch, q, distance[q]));
      end
    end
    if (flipped > 1) fail($sformatf("channel %0d: %0d flipped qwords in one beat", ch, flipped));
    if (tx_track) begin
      pop_checks++;
      if (tx_exp_q[ch].size() == 0) begin
        fail($sformatf("channel %0d: pop without a stored beat", ch));
      end else if (tx_exp_q[ch].pop_front() !== data && !double_found) begin
        fail($sformatf("channel %0d: popped beat differs after decode", ch));
      end
    end
  endtask

  task automatic check_output(int ch);
    out_beat_t expected;
    out_beat_t seen;
    checks++;
    beats_out[ch]++;
    if (exp_q[ch].size() == 0) begin
      fail($sformatf("channel %0d: unexpected output beat", ch));
      return;
    end
    expected = exp_q[ch].pop_front();
    seen = out_seen[ch];
    if (seen.keep !== expected.keep || seen.last !== expected.last || seen.user !== expected.user ||
        (!expected.any_data && seen.data !== expected.data)) begin
      fail($sformatf(
           "channel %0d beat %0d: keep %h last %b user %b, expected keep %h last %b user %b%s",
           ch,
           beats_out[ch],
           seen.keep,
           seen.last,
           seen.user,
           expected.keep,
           expected.last,
           expected.user,
           (seen.data !== expected.data) ? " (data differs)" : ""
           ));
    end
  endtask

  // buffer entries with damage flags, as a receive buffer delivers them
  // Codes as a receive buffer passes them on. A bad data qword or a bad tag holds a real double error, and
  // the side fields of a bad tag are random.
  function automatic rx_entry_t damaged_entry(bit sop, bit eop, int bytes, bit data_bad,
                                              bit tag_bad);
    rx_entry_t entry;
    rx_tag_t   tag;
    int        first;
    int        second;
    tag            = '0;
    tag.sop        = sop;
    tag.eop        = eop;
    tag.last_bytes = eop ? BYTE_CNT_W'(bytes - 1) : '0;
    if (tag_bad) begin
      tag.sop        = 1'($urandom);
      tag.eop        = 1'($urandom);
      tag.abort      = 1'($urandom);
      tag.last_bytes = BYTE_CNT_W'($urandom);
    end
    entry          = '0;
    entry.data     = encode_beat(random_beat());
    entry.tag      = encode_tag(tag);
    entry.data_bad = data_bad;
    entry.tag_bad  = tag_bad;
    if (data_bad) begin
      int qword;
      qword = $urandom_range(0, QWORDS_PER_BEAT - 1);
      first = $urandom_range(0, CODE_W - 1);
      second = (first + $urandom_range(1, CODE_W - 1)) % CODE_W;
      entry.data[qword][first] = !entry.data[qword][first];
      entry.data[qword][second] = !entry.data[qword][second];
    end
    if (tag_bad) begin
      first = $urandom_range(0, $bits(rx_tag_code_t) - 1);
      second = (first + $urandom_range(1, $bits(rx_tag_code_t) - 1)) % $bits(rx_tag_code_t);
      entry.tag[first] = !entry.tag[first];
      entry.tag[second] = !entry.tag[second];
    end
    return entry;
  endfunction

  function automatic rx_entry_t abort_marker();
    rx_entry_t entry;
    rx_tag_t   tag;
    tag       = '0;
    tag.eop   = 1'b1;
    tag.abort = 1'b1;
    entry     = '0;
    entry.tag = encode_tag(tag);
    return entry;
  endfunction

  function automatic out_beat_t error_beat();
    out_beat_t beat;
    beat.data     = '0;
    beat.keep     = '0;
    beat.last     = 1'b1;
    beat.user     = 1'b1;
    beat.any_data = 1'b0;
    return beat;
  endfunction

  // output rules for damaged entries: a bad data qword marks the last beat of its packet, a bad tag gives an
  // error beat and drops up to the next start of packet or abort marker
  task automatic expect_entry(int ch, rx_entry_t entry);
    out_beat_t beat;
    rx_tag_t   tag;
    int        distance[QWORDS_PER_BEAT];
    tag = entry.tag.tag;
    if (entry.tag_bad) begin
      exp_q[ch].push_back(error_beat());
      losses_expected[ch]++;
      model_drop[ch] = 1'b1;
      model_bad[ch]  = 1'b0;
      return;
    end
    if (model_drop[ch]) begin
      if (tag.abort) begin
        model_drop[ch] = 1'b0;
        return;
      end
      if (!tag.sop) return;
      model_drop[ch] = 1'b0;
    end
    if (tag.abort) begin
      exp_q[ch].push_back(error_beat());
      model_bad[ch] = 1'b0;
      return;
    end
    if (entry.data_bad) begin
      losses_expected[ch]++;
      model_bad[ch] = 1'b1;
    end
    beat.data     = decode_beat(entry.data, distance);
    beat.keep     = tag.eop ? low_bytes(int'(tag.last_bytes) + 1) : '1;
    beat.last     = tag.eop;
    beat.user     = tag.eop && model_bad[ch];
    beat.any_data = 1'b0;
    exp_q[ch].push_back(beat);
    if (tag.eop) model_bad[ch] = 1'b0;
  endtask

  // hand entries straight to a bridge while the link is held
  task automatic deliver(int ch, rx_entry_t entries[$]);
    foreach (entries[i]) begin
      expect_entry(ch, entries[i]);
      fifo_q[ch].push_back(entries[i]);
    end
  endtask

  // code position of a tag bit
  function automatic int tag_position(rx_tag_t mask);
    return BEAT_CODE_W + $clog2(QWORD_W'(mask));
  endfunction

  // entries with one flipped bit each
  task automatic deliver_flipped(int ch, rx_entry_t entries[$], int positions[$]);
    foreach (entries[i]) begin
      rx_entry_t flipped;
      expect_entry(ch, entries[i]);
      flipped = entries[i];
      if (positions[i] < BEAT_CODE_W) begin
        flipped.data[positions[i]/CODE_W][positions[i]%CODE_W] =
            !flipped.data[positions[i]/CODE_W][positions[i]%CODE_W];
      end else begin
        flipped.tag[positions[i]-BEAT_CODE_W] = !flipped.tag[positions[i]-BEAT_CODE_W];
      end
      fifo_q[ch].push_back(flipped);
      rx_flips_due[ch]++;
    end
  endtask

  task automatic set_rates(int src0, int src1, int out0, int out1, int pause, int gap, int seg);
    src_rate[0] = src0;
    src_rate[1] = src1;
    out_rate[0] = out0;
    out_rate[1] = out1;
    pause_percent = pause;
    link_gap_percent = gap;
    max_seg = seg;
  endtask

  task automatic random_traffic(string phase, int packets);
    for (int p = 0; p < packets; p++) begin
      for (int c = 0; c < NCH; c++) begin
        send_packet(c, random_length());
      end
    end
    wait_idle(phase);
    $display("%s: done after %0d cycles, %0d beats checked", phase, cycles, checks);
  endtask

  // flip bits of a stored beat, in the half-beat array that holds each bit
  task automatic upset(int ch, int address, int qword, int bits);
    localparam int HalfWidth = QWORDS_PER_BEAT * CODE_W / 2;
    for (int b = 0; b < bits; b++) begin
      int position = qword * CODE_W + 3 + 17 * b;
      int bit_index = position % HalfWidth;
      case ({
        ch[0], position >= HalfWidth
      })
        2'b00: begin
          g_ch[0].u_tx.g_half[0].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[0].u_tx.g_half[0].u_ram.g_model.memory_q[address][bit_index];
          g_ch[0].u_tx_ref.g_half[0].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[0].u_tx_ref.g_half[0].u_ram.g_model.memory_q[address][bit_index];
        end
        2'b01: begin
          g_ch[0].u_tx.g_half[1].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[0].u_tx.g_half[1].u_ram.g_model.memory_q[address][bit_index];
          g_ch[0].u_tx_ref.g_half[1].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[0].u_tx_ref.g_half[1].u_ram.g_model.memory_q[address][bit_index];
        end
        2'b10: begin
          g_ch[1].u_tx.g_half[0].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[1].u_tx.g_half[0].u_ram.g_model.memory_q[address][bit_index];
          g_ch[1].u_tx_ref.g_half[0].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[1].u_tx_ref.g_half[0].u_ram.g_model.memory_q[address][bit_index];
        end
        default: begin
          g_ch[1].u_tx.g_half[1].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[1].u_tx.g_half[1].u_ram.g_model.memory_q[address][bit_index];
          g_ch[1].u_tx_ref.g_half[1].u_ram.g_model.memory_q[address][bit_index] =
              ~g_ch[1].u_tx_ref.g_half[1].u_ram.g_model.memory_q[address][bit_index];
        end
      endcase
    end
  endtask

  // lockstep compare and mismatch count, on the values of the cycle that ends at this edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        lockstep_checks++;
        if (s_tready[c] !== ref_s_tready[c] || offer[c] !== ref_offer[c] ||
            (pop[c] && pk_beat[c] !== ref_pk_beat[c]) || keep_error[c] !== ref_keep_error[c] ||
            corrected[c] !== ref_corrected[c] || uncorrectable[c] !== ref_uncorrectable[c] ||
            tx_loss[c] !== ref_tx_loss[c] || rx_corrected[c] !== ref_rx_corrected[c] ||
            vb_ready[c] !== ref_vb_ready[c] || m_tvalid[c] !== ref_m_tvalid[c] ||
            rx_loss[c] !== ref_rx_loss[c] ||
            m_tlast[c] !== ref_m_tlast[c] || m_tuser[c] !== ref_m_tuser[c] ||
            (m_tvalid[c] && (m_tdata[c] !== ref_m_tdata[c] || m_tkeep[c] !== ref_m_tkeep[c]))) begin
          fail($sformatf("channel %0d: outputs differ from the lockstep copy", c));
        end
        if (ref_tx_mismatch[c] !== 1'b0 || ref_rx_mismatch[c] !== 1'b0) begin
          fail($sformatf("channel %0d: mismatch in the lockstep copy", c));
        end
        if (tx_mismatch[c] === 1'b1) mismatch_cycles++;
        if (rx_mismatch[c] === 1'b1) mismatch_cycles++;
      end
    end
  end

  // one upset at most per cycle, in a random copy of a random voted register
  always @(negedge clk) begin
    if (upset_run && $urandom_range(0, 3) == 0) begin
      int target;
      int copy;
      int position;
      target   = $urandom_range(0, UPSET_TARGETS - 1);
      copy     = $urandom_range(0, 2);
      position = $urandom_range(0, 4095);
      #1;
      case (target)
        0: `TB_UPSET(g_ch[0].u_tx.u_input_reg, copy, position)
        1: `TB_UPSET(g_ch[0].u_tx.u_pointer_reg, copy, position)
        2: `TB_UPSET(g_ch[0].u_tx.u_last_reg, copy, position)
        3: `TB_UPSET(g_ch[0].u_tx.u_bytes_reg, copy, position)
        4: `TB_UPSET(g_ch[0].u_tx.u_fetch_reg, copy, position)
        5: `TB_UPSET(g_ch[0].u_tx.u_event_reg, copy, position)
        6: `TB_UPSET(g_ch[0].u_tx.u_offer_reg, copy, position)
        7: `TB_UPSET(g_ch[0].u_rx.u_valid_reg, copy, position)
        8: `TB_UPSET(g_ch[0].u_rx.u_out_side_reg, copy, position)
        9: `TB_UPSET(g_ch[0].u_rx.u_skid_side_reg, copy, position)
        10: `TB_UPSET(g_ch[0].u_rx.u_packet_reg, copy, position)
        11: `TB_UPSET(g_ch[1].u_tx.u_input_reg, copy, position)
        12: `TB_UPSET(g_ch[1].u_tx.u_pointer_reg, copy, position)
        13: `TB_UPSET(g_ch[1].u_tx.u_last_reg, copy, position)
        14: `TB_UPSET(g_ch[1].u_tx.u_bytes_reg, copy, position)
        15: `TB_UPSET(g_ch[1].u_tx.u_fetch_reg, copy, position)
        16: `TB_UPSET(g_ch[1].u_tx.u_event_reg, copy, position)
        17: `TB_UPSET(g_ch[1].u_tx.u_offer_reg, copy, position)
        18: `TB_UPSET(g_ch[1].u_rx.u_valid_reg, copy, position)
        19: `TB_UPSET(g_ch[1].u_rx.u_out_side_reg, copy, position)
        20: `TB_UPSET(g_ch[1].u_rx.u_skid_side_reg, copy, position)
        21: `TB_UPSET(g_ch[1].u_rx.u_packet_reg, copy, position)
        22: `TB_UPSET(g_ch[0].u_tx.u_mid_reg, copy, position)
        default: `TB_UPSET(g_ch[1].u_tx.u_mid_reg, copy, position)
      endcase
      upsets++;
      upset_hits[target]++;
      copy_hits[copy]++;
    end
  end

  // One flip at a time per channel and direction, in a word that is sure to leave: a stored beat not yet
  // fetched, a valid stage entry, or a valid output or skid register. Flips are made just after a rising
  // edge, so the link model sees them at the falling edge. Both lockstep copies are flipped alike.
  for (genvar c = 0; c < NCH; c++) begin : g_payload_upset
    beat_code_t                    tx_word;
    beat_code_t                    tx_ref_word;
    logic       [RX_PAYLOAD_W-1:0] rx_word;
    logic       [RX_PAYLOAD_W-1:0] rx_ref_word;

    always @(posedge clk) begin
      if (payload_run && rst_n) begin
        int target;
        int qword;
        int position;
        int address;
        int stored;
        #1;
        target = $urandom_range(0, PAYLOAD_TARGETS - 1);
        qword = $urandom_range(0, QWORDS_PER_BEAT - 1);
        position = $urandom_range(0, CODE_W - 1);
        stored   = (int'(g_ch[c].u_tx.pointer_q.write) - int'(g_ch[c].u_tx.fetch_q.fetch) +
                    2 * INGRESS_DEPTH) % (2 * INGRESS_DEPTH);
        if ($urandom_range(0, 3) != 0) begin
          target = -1;
        end else if (target < 4 && (tx_flips_due[c] != 0 || ram_flips_due[c] != 0)) begin
          target = -1;
        end else if (target >= 4 && rx_flips_due[c] != 0) begin
          target = -1;
        end
        case (target)
          0, 1: begin
            // ram word of a stored beat, corrected at the ingress read
            qword = target * 2 + qword % 2;
            if (stored > 0) begin
              address = (int'(g_ch[c].u_tx.fetch_q.fetch) + $urandom_range(0, stored - 1)) %
                  INGRESS_DEPTH;
              if (target == 0) begin
                g_ch[c].u_tx.g_half[0].u_ram.g_model.memory_q[address][(qword%2)*CODE_W+position] ^= 1'b1;
                g_ch[c].u_tx_ref.g_half[0].u_ram.g_model.memory_q[address][(qword%2)*CODE_W+position] ^= 1'b1;
              end else begin
                g_ch[c].u_tx.g_half[1].u_ram.g_model.memory_q[address][(qword%2)*CODE_W+position] ^= 1'b1;
                g_ch[c].u_tx_ref.g_half[1].u_ram.g_model.memory_q[address][(qword%2)*CODE_W+position] ^= 1'b1;
              end
              ram_flips_due[c]++;
              ram_flips[c]++;
              payload_flips[c]++;
              payload_hits[c][target]++;
            end
          end
          2: begin
            if (g_ch[c].u_tx.fetch_q.stage_count != 0) begin
              tx_word = g_ch[c].u_tx.stage_head_q;
              tx_ref_word = g_ch[c].u_tx_ref.stage_head_q;
              tx_word[qword][position] = !tx_word[qword][position];
              tx_ref_word[qword][position] = !tx_ref_word[qword][position];
              force g_ch[c].u_tx.stage_head_q = tx_word;
              force g_ch[c].u_tx_ref.stage_head_q = tx_ref_word;
              #1;
              release g_ch[c].u_tx.stage_head_q;
              release g_ch[c].u_tx_ref.stage_head_q;
              tx_flips_due[c]++;
              payload_flips[c]++;
              payload_hits[c][target]++;
            end
          end
          3: begin
            if (g_ch[c].u_tx.fetch_q.stage_count == 2'd2) begin
              tx_word = g_ch[c].u_tx.stage_tail_q;
              tx_ref_word = g_ch[c].u_tx_ref.stage_tail_q;
              tx_word[qword][position] = !tx_word[qword][position];
              tx_ref_word[qword][position] = !tx_ref_word[qword][position];
              force g_ch[c].u_tx.stage_tail_q = tx_word;
              force g_ch[c].u_tx_ref.stage_tail_q = tx_ref_word;
              #1;
              release g_ch[c].u_tx.stage_tail_q;
              release g_ch[c].u_tx_ref.stage_tail_q;
              tx_flips_due[c]++;
              payload_flips[c]++;
              payload_hits[c][target]++;
            end
          end
          4: begin
            if (g_ch[c].u_rx.out_valid_q) begin
              position = $urandom_range(0, RX_PAYLOAD_W - 1);
              rx_word = g_ch[c].u_rx.out_payload_q;
              rx_ref_word = g_ch[c].u_rx_ref.out_payload_q;
              rx_word[position] = !rx_word[position];
              rx_ref_word[position] = !rx_ref_word[position];
              force g_ch[c].u_rx.out_payload_q = rx_word;
              force g_ch[c].u_rx_ref.out_payload_q = rx_ref_word;
              #1;
              release g_ch[c].u_rx.out_payload_q;
              release g_ch[c].u_rx_ref.out_payload_q;
              rx_flips_due[c]++;
              payload_flips[c]++;
              payload_hits[c][target]++;
            end
          end
          5: begin
            if (g_ch[c].u_rx.skid_valid_q) begin
              position = $urandom_range(0, RX_PAYLOAD_W - 1);
              rx_word = g_ch[c].u_rx.skid_payload_q;
              rx_ref_word = g_ch[c].u_rx_ref.skid_payload_q;
              rx_word[position] = !rx_word[position];
              rx_ref_word[position] = !rx_ref_word[position];
              force g_ch[c].u_rx.skid_payload_q = rx_word;
              force g_ch[c].u_rx_ref.skid_payload_q = rx_ref_word;
              #1;
              release g_ch[c].u_rx.skid_payload_q;
              release g_ch[c].u_rx_ref.skid_payload_q;
              rx_flips_due[c]++;
              payload_flips[c]++;
              payload_hits[c][target]++;
            end
          end
          default: ;
        endcase
      end
    end
  end

  initial begin
    int  cut_cycle;
    int  start_cycle;
    int  start_pops;
    int  address;
    real rate;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycles = 0;
    link_pops = 0;
    seg_left = 0;
    rr_next = 0;
    link_hold = 1'b0;
    tready_reset_ok = 1'b1;
    cut_before = 1'b0;
    tready_checks = 0;
    full_cycles = 0;
    upset_run = 1'b0;
    upsets = 0;
    mismatch_cycles = 0;
    lockstep_checks = 0;
    upset_hits = '{default: 0};
    copy_hits = '{default: 0};
    tx_track = 1'b1;
    pop_checks = 0;
    payload_run = 1'b0;
    for (int c = 0; c < NCH; c++) begin
      budget[c] = 1 << 30;
      src_pause[c] = 0;
      keep_errors[c] = 0;
      corrections[c] = 0;
      uncorrectables[c] = 0;
      tx_losses[c] = 0;
      rx_corrections[c] = 0;
      tx_flips_due[c] = 0;
      tx_doubles_due[c] = 0;
      tx_flips_seen[c] = 0;
      tx_doubles_seen[c] = 0;
      rx_flips_due[c] = 0;
      ram_flips[c] = 0;
      ram_flips_due[c] = 0;
      payload_flips[c] = 0;
      payload_hits[c] = '{default: 0};
      beats_out[c] = 0;
      last_pushed_eop[c] = 1'b1;
      granted_mid[c] = 1'b0;
      s_tvalid[c] = 1'b0;
      s_tdata[c] = '0;
      s_tkeep[c] = '0;
      s_tlast[c] = 1'b0;
      grant[c] = 1'b0;
      pop[c] = 1'b0;
      vb_valid[c] = 1'b0;
      vb_entry[c] = '0;
      m_tready[c] = 1'b0;
    end
    grant_len = '0;
    set_rates(100, 100, 100, 100, 0, 0, MAX_SEG_BEATS);

    // reset, then the first cycle after it
    repeat (5) @(negedge clk);
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    for (int c = 0; c < NCH; c++) begin
      if (s_tready[c]) tready_reset_ok = 1'b0;
    end
    if (!tready_reset_ok) fail("TREADY high in reset or in the first cycle after it");
    checks++;

    // full rate both ways
    random_traffic("full rate", 12);

    // random valid and ready, gaps on the link, shorter segments
    set_rates(50, 50, 50, 70, 3, 20, 8);
    random_traffic("half rate", 16);
    set_rates(30, 90, 100, 30, 2, 10, 3);
    random_traffic("mixed rate, segments of 3", 12);
    set_rates(100, 60, 40, 100, 5, 30, 1);
    random_traffic("segments of 1", 6);
    for (int round = 0; round < 4; round++) begin
      set_rates($urandom_range(20, 100), $urandom_range(20, 100), $urandom_range(20, 100),
                $urandom_range(20, 100), $urandom_range(0, 5), $urandom_range(0, 40),
                $urandom_range(1, 8));
      random_traffic($sformatf("random round %0d", round), 8);
    end

    // a slow source must not hold up the link
    set_rates(100, 50, 100, 100, 0, 0, 8);
    for (int p = 0; p < 8; p++) begin
      send_packet(0, 4096);
      send_packet(1, 4096);
    end
    repeat (50) @(negedge clk);
    start_cycle = cycles;
    start_pops  = link_pops;
    while (src_q[0].size() > 64) @(negedge clk);
    rate = real'(link_pops - start_pops) / real'(cycles - start_cycle);
    $display("link rate with a half-rate source beside a full-rate one: %0.3f beats per cycle",
             rate);
    checks++;
    if (rate < 0.9) fail($sformatf("link rate %0.3f with a slow source", rate));
    wait_idle("slow source");

    // tkeep rule
    set_rates(100, 100, 100, 100, 0, 0, 8);
    send_raw(0, '1, 1'b0);
    send_raw(0, 32'h0000_FFFF, 1'b0);
    send_raw(0, 32'h0000_000B, 1'b1);
    send_raw(0, '0, 1'b1);
    send_raw(0, 32'h8000_0000, 1'b0);
    send_raw(0, 32'h8000_0001, 1'b1);
    send_raw(0, 32'h0000_00FF, 1'b1);
    send_raw(0, '1, 1'b1);
    wait_idle("keep rule");
    checks++;
    if (keep_errors[0] != 5 || keep_errors[1] != 0) begin
      fail($sformatf("keep errors %0d/%0d, expected 5/0", keep_errors[0], keep_errors[1]));
    end

    // cut with a packet half sent: ten beats cross, the rest is dropped
    tx_track = 1'b0;
    sync();
    budget[0] = 10;
    send_packet(0, (INGRESS_DEPTH + 24) * BEAT_BYTES, 1'b0);
    for (int i = 0; i < 10; i++) begin
      out_beat_t beat;
      beat.data = src_q[0][i].data;
      beat.keep = '1;
      beat.last = 1'b0;
      beat.user = 1'b0;
      beat.any_data = 1'b0;
      exp_q[0].push_back(beat);
    end
    begin
      out_beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      beat.last = 1'b1;
      beat.user = 1'b1;
      beat.any_data = 1'b0;
      exp_q[0].push_back(beat);
    end
    while (budget[0] > 0 || seg_left > 0) @(negedge clk);
    repeat (30) @(negedge clk);
    checks++;
    if (src_q[0].size() == 0) fail("cut: source finished although the link was held");
    sync();
    fsm_cut = 1'b1;
    granted_mid = '{default: 1'b0};
    seg_left = 0;
    if (!last_pushed_eop[0]) begin
      fifo_q[0].push_back(abort_marker());
      last_pushed_eop[0] = 1'b1;
    end
    sync();
    fsm_cut   = 1'b0;
    budget[0] = 1 << 30;
    cut_cycle = cycles;
    while (src_q[0].size() != 0 && cycles - cut_cycle < 200) @(negedge clk);
    checks++;
    if (src_q[0].size() != 0) fail("cut: rest of the packet not taken");
    send_packet(0, 5 * BEAT_BYTES - 7);
    send_packet(1, 100);
    wait_idle("cut mid-packet");

    // cut with whole packets waiting: they are dropped, no marker
    sync();
    link_hold = 1'b1;
    send_packet(0, 3 * BEAT_BYTES, 1'b0);
    send_packet(0, 17, 1'b0);
    while (src_q[0].size() != 0) @(negedge clk);
    repeat (10) @(negedge clk);
    sync();
    fsm_cut = 1'b1;
    granted_mid = '{default: 1'b0};
    sync();
    fsm_cut   = 1'b0;
    link_hold = 1'b0;
    send_packet(0, 2 * BEAT_BYTES + 1);
    wait_idle("cut with whole packets");

    // failed: inputs held off
    sync();
    fsm_failed = 1'b1;
    send_packet(0, 64);
    send_packet(1, 1);
    repeat (60) @(negedge clk);
    checks++;
    if (src_q[0].size() != 2 || src_q[1].size() != 1) fail("failed: input taken");
    sync();
    fsm_failed = 1'b0;
    wait_idle("failed");
    for (int c = 0; c < NCH; c++) begin
      tx_exp_q[c].delete();
    end
    tx_track = 1'b1;

    // single errors in stored words
    sync();
    link_hold = 1'b1;
    send_packet(0, 6 * BEAT_BYTES);
    while (src_q[0].size() != 0) @(negedge clk);
    repeat (5) @(negedge clk);
    address = int'(g_ch[0].u_tx.pointer_q.write[$clog2(INGRESS_DEPTH)-1:0]);
    upset(0, (address + INGRESS_DEPTH - 2) % INGRESS_DEPTH, 1, 1);
    upset(0, (address + INGRESS_DEPTH - 1) % INGRESS_DEPTH, 3, 1);
    ram_flips_due[0] += 2;
    sync();
    link_hold = 1'b0;
    wait_idle("single upset");
    checks++;
    if (corrections[0] != 2 || uncorrectables[0] != 0 || tx_losses[0] != 0 ||
        ram_flips_due[0] != 0 || tx_flips_seen[0] != 0) begin
      fail($sformatf(
           "single upsets: %0d corrected, %0d uncorrectable, %0d losses, %0d flips popped",
           corrections[0],
           uncorrectables[0],
           tx_losses[0],
           tx_flips_seen[0]
           ));
    end

    // double errors in stored words
    for (int c = 0; c < NCH; c++) begin
      for (int qword = 1; qword <= 2; qword++) begin
        int before_losses;
        int before_uncorrectable;
        int before_corrections;
        before_losses = tx_losses[c];
        before_uncorrectable = uncorrectables[c];
        before_corrections = corrections[c];
        sync();
        link_hold = 1'b1;
        send_packet(c, 4 * BEAT_BYTES);
        exp_q[c][exp_q[c].size()-1].any_data = 1'b1;
        while (src_q[c].size() != 0) @(negedge clk);
        repeat (5) @(negedge clk);
        if (c == 0) address = int'(g_ch[0].u_tx.pointer_q.write[$clog2(INGRESS_DEPTH)-1:0]);
        else address = int'(g_ch[1].u_tx.pointer_q.write[$clog2(INGRESS_DEPTH)-1:0]);
        upset(c, (address + INGRESS_DEPTH - 1) % INGRESS_DEPTH, qword, 2);
        tx_doubles_due[c]++;
        sync();
        link_hold = 1'b0;
        wait_idle("double upset");
        checks++;
        if (tx_losses[c] != before_losses + 1 || uncorrectables[c] != before_uncorrectable + 1 ||
            corrections[c] != before_corrections || tx_doubles_due[c] != 0) begin
          fail($sformatf(
               "channel %0d double upset in qword %0d: %0d losses, %0d uncorrectable, %0d corrected",
               c,
               qword,
               tx_losses[c] - before_losses,
               uncorrectables[c] - before_uncorrectable,
               corrections[c] - before_corrections
               ));
        end
      end
    end

    // damaged receive buffer entries, under random output backpressure
    set_rates(100, 100, 60, 40, 0, 0, 8);
    while (seg_left != 0) @(negedge clk);
    sync();
    link_hold = 1'b1;
    for (int c = 0; c < NCH; c++) begin
      losses[c] = 0;
      losses_expected[c] = 0;
      model_drop[c] = 1'b0;
      model_bad[c] = 1'b0;
    end
    for (int c = 0; c < NCH; c++) begin
      rx_entry_t entries[$];
      // bad data qword mid-packet, the packet runs to its end
      entries = {
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 0, 0, 0, 0),
        damaged_entry(0, 0, 0, 1, 0),
        damaged_entry(0, 0, 0, 0, 0),
        damaged_entry(0, 1, 9, 0, 0)
      };
      deliver(c, entries);
      // bad data qword in a one-beat packet and in a last beat
      entries = {
        damaged_entry(1, 1, 32, 1, 0), damaged_entry(1, 0, 0, 0, 0), damaged_entry(0, 1, 1, 1, 0)
      };
      deliver(c, entries);
      // bad tag mid-packet, the rest is dropped up to the next start of packet
      entries = {
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 0, 0, 0, 0),
        damaged_entry(0, 0, 0, 0, 1),
        damaged_entry(0, 0, 0, 0, 0),
        damaged_entry(0, 1, 20, 0, 0),
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 1, 3, 0, 0)
      };
      deliver(c, entries);
      // bad tag on a start of packet, with no packet open
      entries = {
        damaged_entry(1, 0, 0, 0, 1),
        damaged_entry(0, 0, 0, 0, 0),
        damaged_entry(0, 1, 7, 1, 0),
        damaged_entry(1, 1, 32, 0, 0)
      };
      deliver(c, entries);
      // bad tag followed by an abort marker, which ends the drop and emits nothing, so the next entry is
      // delivered even without its start flag
      entries = {
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 0, 0, 0, 1),
        damaged_entry(0, 0, 0, 0, 0),
        abort_marker(),
        damaged_entry(0, 1, 16, 0, 0),
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 1, 16, 0, 0)
      };
      deliver(c, entries);
      // two bad tags in a row, the second one while dropping
      entries = {
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 0, 0, 0, 1),
        damaged_entry(0, 0, 0, 0, 1),
        damaged_entry(0, 1, 5, 0, 0),
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 1, 30, 0, 0)
      };
      deliver(c, entries);
      // bad tag where a packet ends, then a bad data qword in a packet cut by an abort marker, whose own bad
      // qword carries no data and counts nothing
      entries = {
        damaged_entry(1, 0, 0, 0, 0),
        damaged_entry(0, 1, 8, 0, 1),
        damaged_entry(1, 0, 0, 1, 0),
        abort_marker(),
        damaged_entry(1, 1, 12, 0, 0)
      };
      entries[3].data_bad = 1'b1;
      deliver(c, entries);
      // single errors in tags and data
      begin
        rx_entry_t clean    [$];
        int        positions[$];
        rx_tag_t   field;
        clean = {
          damaged_entry(1, 0, 0, 0, 0),
          damaged_entry(0, 0, 0, 0, 0),
          damaged_entry(0, 0, 0, 0, 0),
          damaged_entry(0, 0, 0, 0, 0),
          damaged_entry(0, 1, 9, 0, 0)
        };
        positions.push_back(BEAT_CODE_W + $bits(rx_tag_t) + $urandom_range(0, ECC_W - 1));
        field = '0;
        field.eop = 1'b1;
        positions.push_back(tag_position(field));
        field = '0;
        field.abort = 1'b1;
        positions.push_back(tag_position(field));
        positions.push_back($urandom_range(0, BEAT_CODE_W - 1));
        field = '0;
        field.last_bytes = BYTE_CNT_W'(4);
        positions.push_back(tag_position(field));
        deliver_flipped(c, clean, positions);
      end
    end
    wait_idle("damaged entries");
    for (int c = 0; c < NCH; c++) begin
      checks++;
      if (losses[c] != losses_expected[c] || losses_expected[c] != 10) begin
        fail($sformatf(
             "channel %0d: %0d loss events, expected %0d", c, losses[c], losses_expected[c]));
      end
      checks++;
      if (rx_corrections[c] != 5 || rx_flips_due[c] != 0) begin
        fail($sformatf(
             "channel %0d: %0d corrections at the output, expected 5", c, rx_corrections[c]));
      end
    end
    sync();
    link_hold = 1'b0;

    // one more random round after the special cases
    set_rates(70, 70, 80, 80, 2, 10, 8);
    random_traffic("after special cases", 6);

    // payload upsets under traffic
    for (int c = 0; c < NCH; c++) begin
      corrections[c] = 0;
      rx_corrections[c] = 0;
      tx_flips_seen[c] = 0;
    end
    payload_run = 1'b1;
    for (int round = 0; round < 6; round++) begin
      set_rates($urandom_range(60, 100), $urandom_range(60, 100), $urandom_range(30, 100),
                $urandom_range(30, 100), $urandom_range(0, 3), $urandom_range(0, 30),
                $urandom_range(1, 8));
      random_traffic($sformatf("payload upset round %0d", round), 8);
    end
    payload_run = 1'b0;
    repeat (4) @(negedge clk);
    for (int c = 0; c < NCH; c++) begin
      checks++;
      if (tx_flips_due[c] != 0 || rx_flips_due[c] != 0 || ram_flips_due[c] != 0 ||
          corrections[c] + tx_flips_seen[c] + rx_corrections[c] != payload_flips[c]) begin
        fail($sformatf(
             "channel %0d: %0d flips, %0d corrected at ingress, %0d popped, %0d corrected at the output, %0d %0d %0d outstanding",
             c,
             payload_flips[c],
             corrections[c],
             tx_flips_seen[c],
             rx_corrections[c],
             ram_flips_due[c],
             tx_flips_due[c],
             rx_flips_due[c]
             ));
      end
      checks++;
      if (corrections[c] != ram_flips[c] || tx_losses[c] != 2 || uncorrectables[c] != 2) begin
        fail($sformatf(
             "channel %0d: %0d ingress corrections for %0d ram flips, %0d losses",
             c,
             corrections[c],
             ram_flips[c],
             tx_losses[c]
             ));
      end
      for (int t = 0; t < PAYLOAD_TARGETS; t++) begin
        checks++;
        if (payload_hits[c][t] < PAYLOAD_MIN_HITS) begin
          fail($sformatf(
               "channel %0d: payload target %0d flipped %0d times", c, t, payload_hits[c][t]));
        end
      end
      $display("channel %0d: %0d payload flips, ram %0d %0d, stage %0d %0d, output %0d %0d", c,
               payload_flips[c], payload_hits[c][0], payload_hits[c][1], payload_hits[c][2],
               payload_hits[c][3], payload_hits[c][4], payload_hits[c][5]);
      corrections[c] = 0;
      rx_corrections[c] = 0;
      tx_flips_seen[c] = 0;
    end

    // upsets of voted registers under traffic
    upset_run = 1'b1;
    for (int round = 0; round < 6; round++) begin
      set_rates($urandom_range(30, 100), $urandom_range(30, 100), $urandom_range(30, 100),
                $urandom_range(30, 100), $urandom_range(0, 3), $urandom_range(0, 30),
                $urandom_range(1, 8));
      random_traffic($sformatf("upset round %0d", round), 6);
    end
    upset_run = 1'b0;
    repeat (4) @(negedge clk);
    checks++;
    if (mismatch_cycles != upsets) begin
      fail($sformatf("%0d mismatch cycles for %0d upsets", mismatch_cycles, upsets));
    end
    checks++;
    if (upsets < 1000) fail($sformatf("only %0d upsets", upsets));
    for (int i = 0; i < UPSET_TARGETS; i++) begin
      checks++;
      if (upset_hits[i] == 0) fail($sformatf("voted register %0d never upset", i));
    end
    for (int i = 0; i < 3; i++) begin
      checks++;
      if (copy_hits[i] == 0) fail($sformatf("copy %0d never upset", i));
    end
    $display("%0d upsets, %0d lockstep cycles", upsets, lockstep_checks);
    for (int c = 0; c < NCH; c++) begin
      checks++;
      if (tx_flips_seen[c] != 0 || rx_corrections[c] != 0 || corrections[c] != 0 ||
          tx_doubles_seen[c] != 2 || tx_losses[c] != 2) begin
        fail($sformatf("channel %0d: flips or losses outside the payload upset phases", c));
      end
    end

    // the head of a packet leaves while its source pauses
    set_rates(100, 100, 100, 100, 0, 0, 8);
    begin
      int heads  [11];
      int waited;
      heads = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16};
      foreach (heads[i]) begin
        for (int b = 0; b < heads[i]; b++) send_raw(0, '1, 1'b0);
        while (src_q[0].size() != 0) @(negedge clk);
        waited = 0;
        while (exp_q[0].size() != 0 && waited < 40) begin
          @(negedge clk);
          waited++;
        end
        checks++;
        if (exp_q[0].size() != 0)
          fail($sformatf(
               "paused packet: %0d of %0d held beats out after %0d cycles",
               heads[i] - exp_q[0].size(),
               heads[i],
               waited
               ));
        repeat (200) @(negedge clk);
        for (int b = heads[i]; b < 20; b++) send_raw(0, '1, b == 19);
        wait_idle($sformatf("paused packet after %0d beats", heads[i]));
      end
    end

    checks++;
    if (pop_checks < 1000) fail($sformatf("only %0d popped beats checked", pop_checks));
    if (full_cycles < 100) begin
      fail($sformatf("TREADY checked %0d times with a full buffer", full_cycles));
    end
    $display("TREADY checked in %0d cycles, %0d of them with a full buffer", tready_checks,
             full_cycles);

    if (checks < 1000) fail($sformatf("only %0d checks", checks));
    $display("%0d checks, %0d beats out, %0d errors", checks, beats_out[0] + beats_out[1], errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

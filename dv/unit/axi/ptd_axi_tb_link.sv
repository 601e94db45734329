module ptd_axi_tb_link
  import ptd_pkg::*;
#(
    parameter int unsigned SEED    = 1,
    parameter int unsigned LATENCY = 24
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  txc_offer_t                  offer,
    input  txc_beat_t                   beat,
    output logic                        grant,
    output logic        [SEG_LEN_W-1:0] grant_len,
    output logic                        pop,
    output rx_entry_t                   entry,
    output logic                        entry_valid,
    input  logic                        entry_ready,
    input  logic                        cut,
    input  logic                        link_up,
    input  int unsigned                 grant_rate,
    input  int unsigned                 pop_rate
);

  typedef struct {
    int unsigned len;
    int unsigned index;
    bit sop;
    bit eop;
    bit flags;
    bit kind;
    bit [AXI_ID_W-1:0] id;
    bit [BYTE_CNT_W-1:0] last_bytes;
  } seg_t;

  typedef struct {
    rx_entry_t entry;
    longint unsigned due;
  } flight_t;

  seg_t segs[$];
  flight_t pipe[$];
  rx_entry_t fifo[$];
  int unsigned rng;
  int credits_q;
  int committed_q;
  bit grant_en_q, pop_en_q;
  longint unsigned now, last_due;
  int unsigned grants, beats;

  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  // the link carries code words unchanged, so only made-up fields are encoded
  function automatic qword_code_t code_of(logic [QWORD_W-1:0] data);
    return {ptd_secded_pkg::check_bits(data), data};
  endfunction

  // arbiter rule: every beat held and credited, up to the maximum segment
  int unsigned seg_len;
  always_comb begin
    seg_len = int'(offer.held);
    if (seg_len > MAX_SEG_BEATS) seg_len = MAX_SEG_BEATS;
    if (credits_q < int'(seg_len)) seg_len = credits_q;
    grant = rst_n && link_up && !cut && grant_en_q && seg_len >= 1;
    grant_len = SEG_LEN_W'(seg_len);
    pop = rst_n && !cut && pop_en_q && committed_q > 0;
  end

  initial begin
    rng = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    now = 0;
    last_due = 0;
    grants = 0;
    beats = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segs.delete();
      pipe.delete();
      fifo.delete();
      credits_q <= RX_DEPTH;
      committed_q <= 0;
      grant_en_q <= 1'b0;
      pop_en_q <= 1'b0;
      entry_valid <= 1'b0;
      entry <= '0;
    end else begin
      int credits;
      int committed;
      now++;
      credits   = credits_q;
      committed = committed_q;
      if (cut) begin
        segs.delete();
        pipe.delete();
        fifo.delete();
        credits   = RX_DEPTH;
        committed = 0;
      end else begin
        if (entry_valid && entry_ready) begin
          void'(fifo.pop_front());
          credits++;
        end
        if (grant) begin
          seg_t s;
          s.len = grant_len;
          s.index = 0;
          s.sop = offer.sop;
          s.eop = offer.eop_held && grant_len == offer.held;
          s.flags = |(offer.flag_mask & ((1 << grant_len) - 1));
          s.kind = offer.kind;
          s.id = offer.id;
          s.last_bytes = offer.last_bytes;
          segs.push_back(s);
          credits -= int'(grant_len);
          committed += int'(grant_len);
          grants++;
        end
        if (pop) begin
          flight_t f;
          flag_qword_t implied;
          rx_tag_t tag;
          bit seg_last;
          seg_last = segs[0].index == segs[0].len - 1;
          implied = '0;
          implied.strb = '1;
          implied.resp = RESP_OKAY;
          implied.last = segs[0].eop && seg_last;
          tag = '0;
          tag.sop = segs[0].sop && segs[0].index == 0;
          tag.eop = segs[0].eop && seg_last;
          tag.last_bytes = segs[0].last_bytes;
          tag.kind = segs[0].kind;
          tag.id = segs[0].id;
          f.entry = '0;
          f.entry.data = beat.data;
          f.entry.flag = segs[0].flags ? beat.flag : code_of(QWORD_W'(implied));
          f.entry.tag.tag = tag;
          f.entry.tag.check = ptd_secded_pkg::check_bits(QWORD_W'(tag));
          f.due = now + 1 + (next_rand() % LATENCY);
          if (f.due < last_due) f.due = last_due;
          last_due = f.due;
          pipe.push_back(f);
          segs[0].index++;
          if (seg_last) void'(segs.pop_front());
          committed--;
          beats++;
        end
        while (pipe.size() > 0 && pipe[0].due <= now) begin
          fifo.push_back(pipe[0].entry);
          void'(pipe.pop_front());
        end
      end
      if (fifo.size() > RX_DEPTH) begin
        $error("link model: receive buffer overflow");
        $display("TEST FAILED");
        $finish;
      end
      credits_q <= credits;
      committed_q <= committed;
      entry_valid <= fifo.size() > 0;
      entry <= fifo.size() > 0 ? fifo[0] : '0;
      grant_en_q <= (next_rand() % 100) < grant_rate;
      pop_en_q <= (next_rand() % 100) < pop_rate;
    end
  end

endmodule

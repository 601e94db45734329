`include "tb_upset.svh"

module tb_retry;
  import ptd_pkg::*;

  import "DPI-C" function void retry_crc_reset();
  import "DPI-C" function void retry_crc_byte(input byte unsigned value);
  import "DPI-C" function int unsigned retry_crc_value();
  import "DPI-C" pure function byte unsigned ref_check_bits(input longint unsigned data);
  import "DPI-C" function int ref_decode(
    input longint unsigned data,
    input byte unsigned check,
    output longint unsigned data_out
  );

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [QWORD_W-1:0] BEAT3_FILL = 64'hDEAD_BEEF_0BAD_F00D;
  localparam int unsigned REF_TX_W = FLIT_BEAT_W + BEAT_W + 16;
  localparam int unsigned REF_RX_W = BEAT_CODE_W + 2 * FLIT_BEAT_W + 2 * SEQ_W + VC_W + CREDIT_W + 10;
  localparam int unsigned UPSET_REGS = 23;

  typedef struct {
    longint unsigned due;
    logic [FLIT_BEAT_W-1:0] idx;
    logic [BEAT_W-1:0] beat;
  } wire_beat_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic a_voted_n = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // controls
  string                             test_case;
  int unsigned                       seed = 1;
  int                                errors = 0;
  int                                checks = 0;

  logic                              a_ready = 1'b0;
  logic                              b_ready = 1'b0;
  logic                              data_en = 1'b0;
  logic                              accept_en = 1'b0;
  logic                              resume = 1'b0;
  logic                              cut = 1'b0;
  logic                              scrub_en = 1'b1;
  logic            [    TIMER_W-1:0] replay_timeout = TIMER_W'(REPLAY_TIMEOUT_DEFAULT);
  logic            [    TIMER_W-1:0] nak_timeout = TIMER_W'(NAK_TIMEOUT_DEFAULT);
  int                                avail_percent = 100;
  int                                corrupt_ab_permille = 0;
  int                                drop_ab_permille = 0;
  int                                corrupt_ba_permille = 0;
  int                                gap_percent = 10;
  int                                delay_ab = 12;
  int                                delay_ba = 12;
  bit                                block_ba = 0;
  int                                target_seq                                        [$];
  int                                target_hit                                        [$];
  int                                target_left                                       [$];
  bit                                drop_next_nak = 0;
  bit                                corrupt_idle = 0;
  bit                                lose_after_nak = 0;

  // die A transmitter, die B receiver (the data direction)
  logic                              pk_avail;
  logic                              pk_take;
  logic            [FLIT_BEAT_W-1:0] pk_beat_idx;
  beat_code_t                        pk_code;
  wire beat_code_t                   pk_payload;
  logic            [     BEAT_W-1:0] a_beat;
  logic                              a_last;
  logic                              a_nak_sent;
  logic                              a_cr_sent;
  logic            [            7:0] a_cr_counter = '0;
  logic                              a_outstanding;
  logic                              a_ack_advance;
  logic                              a_loss;
  logic                              a_ev_replay;
  logic                              a_ev_nak_received;
  logic                              a_ev_scrub_correct;
  logic                              a_ev_uncorrectable;
  logic                              a_ev_replay_correct;
  logic                              a_ev_flit_sent;

  logic            [     BEAT_W-1:0] b_rx_beat = '0;
  logic                              b_rx_valid = 1'b0;
  logic            [FLIT_BEAT_W-1:0] b_rx_idx = '0;
  beat_code_t                        up_payload;
  logic                              up_valid;
  logic            [FLIT_BEAT_W-1:0] up_idx;
  logic                              b_ack_valid;
  logic            [      SEQ_W-1:0] b_ack;
  logic                              b_nak;
  logic            [      SEQ_W-1:0] b_tx_ack;
  logic                              b_tx_nak;
  logic                              b_credit_valid;
  logic            [       VC_W-1:0] b_credit_vc;
  logic            [   CREDIT_W-1:0] b_credit_count;
  logic                              b_good_flit;
  logic                              b_crc_error;
  logic                              b_ev_crc_error;
  logic                              b_ev_nak_sent;
  logic                              b_ev_flit_received;

  // die B transmitter, die A receiver (the return direction, IDLE flits only)
  logic            [     BEAT_W-1:0] b_beat;
  logic                              b_last;
  logic                              b_nak_sent;
  logic                              b_pk_take;
  logic            [FLIT_BEAT_W-1:0] b_pk_beat_idx;
  logic                              b_cr_sent;
  logic                              b_outstanding;
  logic                              b_ack_advance;
  logic                              b_loss;
  logic            [            5:0] b_events;
  logic            [     BEAT_W-1:0] a_rx_beat = '0;
  logic                              a_rx_valid = 1'b0;
  logic            [FLIT_BEAT_W-1:0] a_rx_idx = '0;
  beat_code_t                        a_up_payload;
  logic                              a_up_valid;
  logic            [FLIT_BEAT_W-1:0] a_up_idx;
  logic                              a_ack_valid;
  logic            [      SEQ_W-1:0] a_ack;
  logic                              a_nak;
  logic            [      SEQ_W-1:0] a_tx_ack;
  logic                              a_tx_nak;
  logic                              a_credit_valid;
  logic            [       VC_W-1:0] a_credit_vc;
  logic            [   CREDIT_W-1:0] a_credit_count;
  logic                              a_good_flit;
  logic                              a_crc_error;
  logic            [            2:0] a_rx_events;

  // voter mismatches, and the outputs of the lockstep copies
  logic                              a_mismatch;
  logic                              b_mismatch;
  logic                              b_tx_mismatch;
  logic                              a_rx_mismatch;
  logic            [   REF_TX_W-1:0] a_tx_out;
  logic            [   REF_TX_W-1:0] ref_tx_out;
  logic            [   REF_RX_W-1:0] b_rx_out;
  logic            [   REF_RX_W-1:0] ref_rx_out;

  ptd_retry_tx u_a_tx (
      .clk                  (clk),
      .rst_n                ({rst_n && a_voted_n, {3{rst_n}}}),
      .pk_rt_avail          (pk_avail),
      .rt_pk_take           (pk_take),
      .rt_pk_beat_idx       (pk_beat_idx),
      .pk_rt_payload        (pk_payload),
      .rt_lt_beat           (a_beat),
      .rt_lt_last           (a_last),
      .lt_rt_ready          (a_ready),
      .rr_rt_ack_valid      (a_ack_valid),
      .rr_rt_ack            (a_ack),
      .rr_rt_nak            (a_nak),
      .rr_rt_tx_ack         (a_tx_ack),
      .rr_rt_tx_nak         (a_tx_nak),
      .rt_rr_nak_sent       (a_nak_sent),
      .cr_rt_vc             (a_cr_counter[VC_W-1:0]),
      .cr_rt_count          (a_cr_counter),
      .rt_cr_sent           (a_cr_sent),
      .fsm_rt_data_en       (data_en),
      .fsm_rt_resume        (resume),
      .fsm_cut              (cut),
      .rt_fsm_outstanding   (a_outstanding),
      .rt_fsm_ack_advance   (a_ack_advance),
      .rt_fsm_loss          (a_loss),
      .reg_rt_replay_timeout(replay_timeout),
      .reg_rt_scrub_en      (scrub_en),
      .rt_reg_replay        (a_ev_replay),
      .rt_reg_nak_received  (a_ev_nak_received),
      .rt_reg_scrub_correct (a_ev_scrub_correct),
      .rt_reg_uncorrectable (a_ev_uncorrectable),
      .rt_reg_replay_correct(a_ev_replay_correct),
      .rt_reg_flit_sent     (a_ev_flit_sent),
      .rt_reg_mismatch      (a_mismatch)
  );

  ptd_retry_rx u_b_rx (
      .clk                 (clk),
      .rst_n               ({4{rst_n}}),
      .lr_rr_beat          (b_rx_beat),
      .lr_rr_valid         (b_rx_valid),
      .lr_rr_beat_idx      (b_rx_idx),
      .rr_up_payload       (up_payload),
      .rr_up_valid         (up_valid),
      .rr_up_beat_idx      (up_idx),
      .rr_rt_ack_valid     (b_ack_valid),
      .rr_rt_ack           (b_ack),
      .rr_rt_nak           (b_nak),
      .rr_rt_tx_ack        (b_tx_ack),
      .rr_rt_tx_nak        (b_tx_nak),
      .rt_rr_nak_sent      (b_nak_sent),
      .rr_ta_credit_valid  (b_credit_valid),
      .rr_ta_credit_vc     (b_credit_vc),
      .rr_ta_credit_count  (b_credit_count),
      .fsm_rr_accept_en    (accept_en),
      .fsm_cut             (cut),
      .rr_fsm_good_flit    (b_good_flit),
      .rr_fsm_crc_error    (b_crc_error),
      .reg_rr_nak_timeout  (nak_timeout),
      .rr_reg_crc_error    (b_ev_crc_error),
      .rr_reg_nak_sent     (b_ev_nak_sent),
      .rr_reg_flit_received(b_ev_flit_received),
      .rr_reg_mismatch     (b_mismatch)
  );

  ptd_retry_tx u_b_tx (
      .clk                  (clk),
      .rst_n                ({4{rst_n}}),
      .pk_rt_avail          (1'b0),
      .rt_pk_take           (b_pk_take),
      .rt_pk_beat_idx       (b_pk_beat_idx),
      .pk_rt_payload        ('0),
      .rt_lt_beat           (b_beat),
      .rt_lt_last           (b_last),
      .lt_rt_ready          (b_ready),
      .rr_rt_ack_valid      (b_ack_valid),
      .rr_rt_ack            (b_ack),
      .rr_rt_nak            (b_nak),
      .rr_rt_tx_ack         (b_tx_ack),
      .rr_rt_tx_nak         (b_tx_nak),
      .rt_rr_nak_sent       (b_nak_sent),
      .cr_rt_vc             (2'd1),
      .cr_rt_count          (8'd63),
      .rt_cr_sent           (b_cr_sent),
      .fsm_rt_data_en       (data_en),
      .fsm_rt_resume        (resume),
      .fsm_cut              (cut),
      .rt_fsm_outstanding   (b_outstanding),
      .rt_fsm_ack_advance   (b_ack_advance),
      .rt_fsm_loss          (b_loss),
      .reg_rt_replay_timeout(replay_timeout),
      .reg_rt_scrub_en      (scrub_en),
      .rt_reg_replay        (b_events[0]),
      .rt_reg_nak_received  (b_events[1]),
      .rt_reg_scrub_correct (b_events[2]),
      .rt_reg_uncorrectable (b_events[3]),
      .rt_reg_replay_correct(b_events[4]),
      .rt_reg_flit_sent     (b_events[5]),
      .rt_reg_mismatch      (b_tx_mismatch)
  );

  ptd_retry_rx u_a_rx (
      .clk                 (clk),
      .rst_n               ({4{rst_n}}),
      .lr_rr_beat          (a_rx_beat),
      .lr_rr_valid         (a_rx_valid),
      .lr_rr_beat_idx      (a_rx_idx),
      .rr_up_payload       (a_up_payload),
      .rr_up_valid         (a_up_valid),
      .rr_up_beat_idx      (a_up_idx),
      .rr_rt_ack_valid     (a_ack_valid),
      .rr_rt_ack           (a_ack),
      .rr_rt_nak           (a_nak),
      .rr_rt_tx_ack        (a_tx_ack),
      .rr_rt_tx_nak        (a_tx_nak),
      .rt_rr_nak_sent      (a_nak_sent),
      .rr_ta_credit_valid  (a_credit_valid),
      .rr_ta_credit_vc     (a_credit_vc),
      .rr_ta_credit_count  (a_credit_count),
      .fsm_rr_accept_en    (accept_en),
      .fsm_cut             (cut),
      .rr_fsm_good_flit    (a_good_flit),
      .rr_fsm_crc_error    (a_crc_error),
      .reg_rr_nak_timeout  (nak_timeout),
      .rr_reg_crc_error    (a_rx_events[0]),
      .rr_reg_nak_sent     (a_rx_events[1]),
      .rr_reg_flit_received(a_rx_events[2]),
      .rr_reg_mismatch     (a_rx_mismatch)
  );

  // lockstep copies of die A's transmitter and die B's receiver on the same inputs, never upset
  // the payload flops of the receiver have no reset, so the payload is compared while it is valid
  logic       [FLIT_BEAT_W-1:0] ref_pk_beat_idx;
  logic       [     BEAT_W-1:0] ref_beat;
  beat_code_t                   ref_up_payload;
  logic       [FLIT_BEAT_W-1:0] ref_up_idx;
  logic       [      SEQ_W-1:0] ref_ack;
  logic       [      SEQ_W-1:0] ref_tx_ack;
  logic       [       VC_W-1:0] ref_credit_vc;
  logic       [   CREDIT_W-1:0] ref_credit_count;
  logic       [           15:0] ref_tx_bits;
  logic       [            9:0] ref_rx_bits;
  logic                         ref_tx_mismatch;
  logic                         ref_rx_mismatch;

  ptd_retry_tx u_a_tx_ref (
      .clk                  (clk),
      .rst_n                ({4{rst_n}}),
      .pk_rt_avail          (pk_avail),
      .rt_pk_take           (ref_tx_bits[0]),
      .rt_pk_beat_idx       (ref_pk_beat_idx),
      .pk_rt_payload        (pk_payload),
      .rt_lt_beat           (ref_beat),
      .rt_lt_last           (ref_tx_bits[1]),
      .lt_rt_ready          (a_ready),
      .rr_rt_ack_valid      (a_ack_valid),
      .rr_rt_ack            (a_ack),
      .rr_rt_nak            (a_nak),
      .rr_rt_tx_ack         (a_tx_ack),
      .rr_rt_tx_nak         (a_tx_nak),
      .rt_rr_nak_sent       (ref_tx_bits[2]),
      .cr_rt_vc             (a_cr_counter[VC_W-1:0]),
      .cr_rt_count          (a_cr_counter),
      .rt_cr_sent           (ref_tx_bits[3]),
      .fsm_rt_data_en       (data_en),
      .fsm_rt_resume        (resume),
      .fsm_cut              (cut),
      .rt_fsm_outstanding   (ref_tx_bits[4]),
      .rt_fsm_ack_advance   (ref_tx_bits[5]),
      .rt_fsm_loss          (ref_tx_bits[6]),
      .reg_rt_replay_timeout(replay_timeout),
      .reg_rt_scrub_en      (scrub_en),
      .rt_reg_replay        (ref_tx_bits[7]),
      .rt_reg_nak_received  (ref_tx_bits[8]),
      .rt_reg_scrub_correct (ref_tx_bits[9]),
      .rt_reg_uncorrectable (ref_tx_bits[10]),
      .rt_reg_replay_correct(ref_tx_bits[11]),
      .rt_reg_flit_sent     (ref_tx_bits[12]),
      .rt_reg_mismatch      (ref_tx_mismatch)
  );

  assign ref_tx_bits[15:13] = '0;

  ptd_retry_rx u_b_rx_ref (
      .clk                 (clk),
      .rst_n               ({4{rst_n}}),
      .lr_rr_beat          (b_rx_beat),
      .lr_rr_valid         (b_rx_valid),
      .lr_rr_beat_idx      (b_rx_idx),
      .rr_up_payload       (ref_up_payload),
      .rr_up_valid         (ref_rx_bits[0]),
      .rr_up_beat_idx      (ref_up_idx),
      .rr_rt_ack_valid     (ref_rx_bits[1]),
      .rr_rt_ack           (ref_ack),
      .rr_rt_nak           (ref_rx_bits[2]),
      .rr_rt_tx_ack        (ref_tx_ack),
      .rr_rt_tx_nak        (ref_rx_bits[3]),
      .rt_rr_nak_sent      (b_nak_sent),
      .rr_ta_credit_valid  (ref_rx_bits[4]),
      .rr_ta_credit_vc     (ref_credit_vc),
      .rr_ta_credit_count  (ref_credit_count),
      .fsm_rr_accept_en    (accept_en),
      .fsm_cut             (cut),
      .rr_fsm_good_flit    (ref_rx_bits[5]),
      .rr_fsm_crc_error    (ref_rx_bits[6]),
      .reg_rr_nak_timeout  (nak_timeout),
      .rr_reg_crc_error    (ref_rx_bits[7]),
      .rr_reg_nak_sent     (ref_rx_bits[8]),
      .rr_reg_flit_received(ref_rx_bits[9]),
      .rr_reg_mismatch     (ref_rx_mismatch)
  );

  assign ref_tx_out = {ref_tx_bits, ref_pk_beat_idx, ref_beat};
  assign a_tx_out = {
    3'b000,
    a_ev_flit_sent,
    a_ev_replay_correct,
    a_ev_uncorrectable,
    a_ev_scrub_correct,
    a_ev_nak_received,
    a_ev_replay,
    a_loss,
    a_ack_advance,
    a_outstanding,
    a_cr_sent,
    a_nak_sent,
    a_last,
    pk_take,
    pk_beat_idx,
    a_beat
  };
  assign ref_rx_out = {
    ref_rx_bits,
    ref_rx_bits[0] ? ref_up_payload : BEAT_CODE_W'(0),
    ref_up_idx,
    ref_ack,
    ref_tx_ack,
    ref_credit_vc,
    ref_credit_count
  };
  assign b_rx_out = {
    b_ev_flit_received,
    b_ev_nak_sent,
    b_ev_crc_error,
    b_crc_error,
    b_good_flit,
    b_credit_valid,
    b_tx_nak,
    b_nak,
    b_ack_valid,
    up_valid,
    up_valid ? up_payload : BEAT_CODE_W'(0),
    up_idx,
    b_ack,
    b_tx_ack,
    b_credit_vc,
    b_credit_count
  };

  // payload pattern, one per flit number and qword
  int unsigned session = 0;

  function automatic logic [QWORD_W-1:0] pattern(int unsigned sess, int unsigned n, int unsigned k);
    return {8'hA5, 8'(sess), 8'(k), 8'h5A, 32'(n)};
  endfunction

  // code words from the bench's own encoder
  function automatic qword_code_t code_of(logic [QWORD_W-1:0] data);
    return {ref_check_bits(data), data};
  endfunction

  function automatic int distance(qword_code_t a, qword_code_t b);
    return $countones(a ^ b);
  endfunction

  // packer model of die A
  // The top qword of beat 3 carries a double error on purpose, because the transmitter must
  // ignore that code.
  int unsigned pk_n = 0;
  int unsigned pk_beat = 0;
  logic pk_avail_q = 1'b0;

  assign pk_avail = pk_avail_q;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      int unsigned k;
      k = pk_beat * 4 + q;
      pk_code[q] = (k < PAYLOAD_QWORDS) ? code_of(pattern(session, pk_n, k)) :
          code_of(BEAT3_FILL) ^ (CODE_W'(3) << QWORD_W);
    end
  end

  assign pk_payload = pk_code;

  always @(posedge clk) begin
    if (cut) begin
      pk_beat <= 0;
      pk_n <= 0;
    end else if (pk_take) begin
      checks++;
      if (pk_beat_idx != FLIT_BEAT_W'(pk_beat)) begin
        $error("packer take of beat %0d while beat %0d is offered", pk_beat_idx, pk_beat);
        errors++;
      end
      if (pk_beat == 0 && !pk_avail_q) begin
        $error("packer take without a flit available");
        errors++;
      end
      pk_beat <= (pk_beat + 1) % 4;
      if (pk_beat == 3) pk_n <= pk_n + 1;
    end
    if ((pk_beat == 0 && !pk_take) || (pk_take && pk_beat == 3)) begin
      pk_avail_q <= ($urandom % 100) < avail_percent;
    end
  end

  always @(posedge clk) if (a_cr_sent) a_cr_counter <= a_cr_counter + 1'b1;

  always @(posedge clk) if (cut) session <= session + 1;

  // channels
  wire_beat_t ab_queue[$];
  wire_beat_t ba_queue[$];
  int unsigned ab_beat = 0;
  int unsigned ba_beat = 0;
  bit ab_drop = 0;
  bit ab_corrupt = 0;
  bit ab_prev_data = 0;
  int unsigned idle_corrupted = 0;
  int ab_corrupt_beat = 0;
  bit ba_drop = 0;
  bit ba_lose = 0;
  bit ba_killed = 0;
  bit ba_down = 0;
  bit ba_down_load = 0;
  int unsigned corrupted_flits = 0;
  logic [3:0][BEAT_W-1:0] ba_flit;
  int unsigned dropped_flits = 0;

  function automatic logic [BEAT_W-1:0] flip_one(logic [BEAT_W-1:0] beat);
    logic [BEAT_W-1:0] result;
    int unsigned position;
    // the index is drawn once, because a compound assignment may evaluate it twice
    position = $urandom % BEAT_W;
    result   = beat;
    result[position] ^= 1'b1;
    return result;
  endfunction

  function automatic bit targeted(int seq);
    for (int i = 0; i < target_seq.size(); i++) begin
      if (target_seq[i] == seq && target_left[i] > 0) begin
        target_left[i]--;
        if (target_left[i] == 0) begin
          target_hit[i]++;
          return 1;
        end
        return 0;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    wire_beat_t entry;
    flit_hdr_t  hdr;
    if (a_ready) begin
      entry.due  = cycle + longint'(delay_ab);
      entry.idx  = FLIT_BEAT_W'(ab_beat);
      entry.beat = a_beat;
      if (ab_beat == 0) begin
        ab_drop = ($urandom % 1000) < drop_ab_permille;
        ab_corrupt = ($urandom % 1000) < corrupt_ab_permille;
        ab_corrupt_beat = $urandom % 4;
        if (ab_drop) dropped_flits++;
        if (ab_corrupt) corrupted_flits++;
      end
      if (ab_beat == 3) begin
        hdr = a_beat[BEAT_W-CRC_W-1-:HDR_W];
        if (hdr.ftype == FLIT_DATA && targeted(int'(hdr.seq))) begin
          entry.beat = flip_one(entry.beat);
          corrupted_flits++;
        end
        // the first IDLE flit after a DATA flit, once asked for
        if (hdr.ftype == FLIT_IDLE && corrupt_idle && ab_prev_data && !ab_drop) begin
          corrupt_idle = 0;
          entry.beat   = flip_one(entry.beat);
          corrupted_flits++;
          idle_corrupted++;
        end
        ab_prev_data = (hdr.ftype == FLIT_DATA);
      end
      if (ab_corrupt && ab_corrupt_beat == int'(ab_beat)) entry.beat = flip_one(entry.beat);
      if (!ab_drop) ab_queue.push_back(entry);
      ab_beat = (ab_beat + 1) % 4;
    end
    // die B's flit on the wire at a cut with the lanes running goes out with an inverted crc, and so does
    // every later flit whose last beat is loaded before the lanes stop
    if (cut && b_ready && ba_beat != 3) ba_killed = 1;
    if (b_ready && ba_beat == 2) ba_down_load = ba_down;
    if (b_ready) begin
      ba_flit[ba_beat] = b_beat;
      if (ba_beat == 3) begin
        logic [CRC_W-1:0] expected;
        expected = (ba_killed || ba_down_load) ? ~flit_crc(ba_flit) : flit_crc(ba_flit);
        checks++;
        if (b_beat[BEAT_W-1-:CRC_W] != expected) begin
          $error("die B flit crc %08x, expected %08x", b_beat[BEAT_W-1-:CRC_W], expected);
          errors++;
        end
        ba_killed = 0;
        ba_down_load = 0;
      end
      entry.due  = cycle + longint'(delay_ba);
      entry.idx  = FLIT_BEAT_W'(ba_beat);
      entry.beat = b_beat;
      if (ba_beat == 0) begin
        ba_drop = ba_lose || ($urandom % 1000) < corrupt_ba_permille;
        ba_lose = 0;
      end
      if (ba_beat == 3) begin
        hdr = b_beat[BEAT_W-CRC_W-1-:HDR_W];
        if (hdr.nak && drop_next_nak) begin
          drop_next_nak = 0;
          entry.beat = flip_one(entry.beat);
        end
        // the flit after a NAK, once asked for
        if (hdr.nak && lose_after_nak) begin
          lose_after_nak = 0;
          ba_lose = 1;
        end
      end
      if (ba_drop && ba_beat == 1) entry.beat = flip_one(entry.beat);
      if (!block_ba) ba_queue.push_back(entry);
      ba_beat = (ba_beat + 1) % 4;
    end
    ba_down = b_ready && (cut || ba_down);
  end

  // receivers see the beats after the delay, with random gaps
  always @(posedge clk) begin
    b_rx_valid <= 1'b0;
    a_rx_valid <= 1'b0;
    if (ab_queue.size() > 0 && ab_queue[0].due <= cycle &&
        (ab_queue.size() > 4 || ($urandom % 100) >= gap_percent)) begin
      b_rx_valid <= 1'b1;
      b_rx_idx   <= ab_queue[0].idx;
      b_rx_beat  <= ab_queue[0].beat;
      void'(ab_queue.pop_front());
    end
    if (ba_queue.size() > 0 && ba_queue[0].due <= cycle &&
        (ba_queue.size() > 4 || ($urandom % 100) >= gap_percent)) begin
      a_rx_valid <= 1'b1;
      a_rx_idx   <= ba_queue[0].idx;
      a_rx_beat  <= ba_queue[0].beat;
      void'(ba_queue.pop_front());
    end
  end

  // wire check of every flit die A sends
  logic [3:0][BEAT_W-1:0] wire_flit;
  logic [3:0][BEAT_W-1:0] wire_ref_flit;
  int unsigned wire_differs = 0;
  int unsigned wire_beat = 0;
  int unsigned wire_flits = 0;
  int unsigned wire_data = 0;
  int unsigned wire_replays = 0;
  int unsigned wire_skips = 0;
  int unsigned wire_inverted = 0;
  int unsigned wire_inverted_seq = 0;
  int unsigned next_new = 0;
  bit wire_prev_idle = 1;
  int unsigned wire_prev_seq = 0;
  bit wire_prev_replay = 0;
  bit session_lost = 0;
  bit wire_killed = 0;
  bit wire_down = 0;
  bit wire_down_load = 0;
  int unsigned wire_cut_beat = 0;
  int unsigned wire_cut_flits = 0;
  int unsigned wire_down_flits = 0;
  int unsigned wire_idle_run = 0;
  longint unsigned wire_start = 0;
  logic [SEQ_W-1:0] wire_acked = '1;
  logic [SEQ_W-1:0] wire_choice_acked = '1;
  logic [SEQ_W-1:0] wire_acked_before = '1;
  bit wire_expect_sent = 0;
  logic [SEQ_W-1:0] wire_expect_seq = '0;
  int unsigned n_ack_before_choice = 0;
  int unsigned n_ack_at_choice = 0;
  int unsigned n_sent_at_ack = 0;
  longint unsigned nak_edge = 0;
  bit nak_waiting = 0;
  int nak_latency_min = 1000;
  int nak_latency_max = 0;

  function automatic int unsigned flit_crc(logic [3:0][BEAT_W-1:0] flit);
    retry_crc_reset();
    for (int i = 0; i < FLIT_BYTES - 4; i++) begin
      retry_crc_byte(flit[i/BEAT_BYTES][(i%BEAT_BYTES)*8+:8]);
    end
    return retry_crc_value();
  endfunction

  // seq at or below the acknowledged one, or outside the window
  function automatic bit acknowledged(logic [SEQ_W-1:0] seq, logic [SEQ_W-1:0] acked);
    return 8'(seq - acked) == 0 || 8'(seq - acked) > REPLAY_SLOTS;
  endfunction

  function automatic logic [QWORD_W-1:0] flit_qword(logic [3:0][BEAT_W-1:0] flit, int k);
    return flit[k/4][(k%4)*QWORD_W+:QWORD_W];
  endfunction

  always @(posedge clk) begin
    bit boundary;
    logic [SEQ_W-1:0] earlier_acked;
    boundary = 0;
    earlier_acked = '1;
    // a cut after the first beat of the flit on the wire ends that flit, and one while the lanes are stopped
    // finds no flit started
    if (cut && a_ready && wire_beat != 3) begin
      wire_killed   = 1;
      wire_cut_beat = wire_beat;
    end
    if (a_ready && wire_beat == 2) wire_down_load = wire_down;
    if (a_ready) begin
      if (a_last != (wire_beat == 3)) begin
        $error("rt_lt_last on beat %0d", wire_beat);
        errors++;
      end
      wire_flit[wire_beat] = a_beat;
      wire_ref_flit[wire_beat] = ref_beat;
      if (wire_beat == 0) wire_start = cycle;
      if (wire_beat == 3) begin
        flit_hdr_t hdr;
        int unsigned crc;
        logic [CRC_W-1:0] sent;
        bit inverted;
        bit down_flit;

        // A flit that a voted_n pulse changed must fail its crc. The checks below then take the flit that
        // the lockstep copy sends, because the peer drops the changed one and the window goes on as if it
        // had been sent.
        if (wire_flit != wire_ref_flit) begin
          wire_differs++;
          checks++;
          if (wire_flit[3][BEAT_W-1-:CRC_W] == flit_crc(wire_flit)) begin
            $error("flit %0d differs from the lockstep copy and has a good crc", wire_flits + 1);
            errors++;
          end
          wire_flit = wire_ref_flit;
        end
        hdr = wire_flit[3][BEAT_W-CRC_W-1-:HDR_W];
        down_flit = wire_down_load && !wire_killed;
        sent = wire_flit[3][BEAT_W-1-:CRC_W];
        crc = flit_crc(wire_flit);
        inverted = 0;
        wire_flits++;
        checks++;
        if (sent == ~crc) begin
          inverted = 1;
          if (!wire_killed && !down_flit) begin
            wire_inverted++;
            wire_inverted_seq = hdr.seq;
          end
        end else if (sent != crc) begin
          $error("flit %0d: crc %08x, zlib gives %08x", wire_flits, sent, crc);
          errors++;
        end
        if (down_flit) begin
          wire_down_flits++;
          if (!inverted || a_loss || hdr.ftype != FLIT_IDLE) begin
            $error("flit after a cut: inverted crc %0d, loss pulse %0d, type %0d", inverted,
                   a_loss, hdr.ftype);
            errors++;
          end
          for (int k = 0; k < PAYLOAD_QWORDS; k++) begin
            if (flit_qword(wire_flit, k) != '0) begin
              $error("flit after a cut: qword %0d is %016x", k, flit_qword(wire_flit, k));
              errors++;
              break;
            end
          end
        end else if (wire_killed) begin
          wire_cut_flits++;
          if (!inverted || a_loss || hdr.ftype != FLIT_IDLE) begin
            $error("cut flit: inverted crc %0d, loss pulse %0d, type %0d", inverted, a_loss,
                   hdr.ftype);
            errors++;
          end
          for (int k = 4 * (wire_cut_beat + 1); k < PAYLOAD_QWORDS; k++) begin
            if (flit_qword(wire_flit, k) != '0) begin
              $error("cut flit at beat %0d: qword %0d is %016x", wire_cut_beat, k, flit_qword(
                     wire_flit, k));
              errors++;
              break;
            end
          end
        end else if (inverted != a_loss) begin
          $error("inverted crc %0d without matching loss pulse %0d", inverted, a_loss);
          errors++;
        end
        // a replay flit acknowledged in the cycle of its choice is sent
        if (wire_expect_sent && !wire_killed && !down_flit) begin
          if (hdr.ftype != FLIT_DATA || hdr.seq != wire_expect_seq) begin
            $error("seq %0d acknowledged in the cycle of its choice not replayed, type %0d seq %0d",
                   wire_expect_seq, hdr.ftype, hdr.seq);
            errors++;
          end else begin
            n_sent_at_ack++;
          end
        end
        wire_expect_sent = 0;
        if (hdr.reserved != '0 || hdr.ftype == FLIT_RSVD2 || hdr.ftype == FLIT_RSVD3) begin
          $error("bad header %08x", hdr);
          errors++;
        end
        if (wire_killed || down_flit) begin
          wire_prev_idle   = 1;
          wire_prev_replay = 0;
        end else if (hdr.ftype == FLIT_IDLE) begin
          wire_idle_run++;
          if (hdr.seq != 8'(next_new - 1)) begin
            $error("idle seq %0d, last sent %0d", hdr.seq, 8'(next_new - 1));
            errors++;
          end
          for (int k = 0; k < PAYLOAD_QWORDS; k++) begin
            if (flit_qword(wire_flit, k) != '0) begin
              $error("idle flit with payload");
              errors++;
              break;
            end
          end
          wire_prev_idle   = 1;
          wire_prev_replay = 0;
        end else begin
          bit is_new;
          bit next;
          bit skip;
          int unsigned n;
          wire_idle_run = 0;
          wire_data++;
          if (session_lost) begin
            $error("DATA flit seq %0d after a loss", hdr.seq);
            errors++;
          end
          is_new = (hdr.seq == 8'(next_new));
          if (is_new) begin
            n = next_new;
            next_new++;
          end else begin
            wire_replays++;
            if (wire_prev_idle && nak_waiting) begin
              int latency;
              latency = int'(wire_start - nak_edge);
              nak_waiting = 0;
              if (latency < nak_latency_min) nak_latency_min = latency;
              if (latency > nak_latency_max) nak_latency_max = latency;
            end
            n = next_new - 32'(8'(8'(next_new) - hdr.seq));
            if (acknowledged(hdr.seq, wire_choice_acked)) begin
              $error("replay of seq %0d, acknowledged up to %0d", hdr.seq, wire_choice_acked);
              errors++;
            end
            // an acknowledge during a replay moves it past the flits it covers, to the oldest one
            // unacknowledged
            skip = wire_prev_replay && hdr.seq != 8'(wire_prev_seq + 1) &&
                hdr.seq == 8'(wire_choice_acked + 1) &&
                8'(wire_choice_acked - wire_prev_seq) < REPLAY_SLOTS;
            next = wire_prev_replay && hdr.seq == 8'(wire_prev_seq + 1);
            if (skip) wire_skips++;
            if (!(wire_prev_idle || next || skip)) begin
              $error("replay of seq %0d after seq %0d, no IDLE flit or acknowledge between",
                     hdr.seq, wire_prev_seq);
              errors++;
            end
          end
          if (!inverted) begin
            for (int k = 0; k < PAYLOAD_QWORDS; k++) begin
              if (flit_qword(wire_flit, k) != pattern(session, n, k)) begin
                $error("seq %0d qword %0d: %016x, expected %016x", hdr.seq, k, flit_qword(
                       wire_flit, k), pattern(session, n, k));
                errors++;
                break;
              end
            end
          end
          wire_prev_idle = 0;
          wire_prev_replay = !is_new;
          wire_prev_seq = hdr.seq;
        end
        if (inverted && !wire_killed && !down_flit) session_lost = 1;
        wire_killed = 0;
        wire_down_load = 0;
        boundary = 1;
      end
      wire_beat = (wire_beat + 1) % 4;
    end

    // The next flit is chosen at the boundary, from the acknowledges of earlier cycles. An acknowledge of
    // the same cycle does not stop the flit.
    if (boundary) begin
      wire_choice_acked = wire_acked;
      earlier_acked = wire_acked_before;
    end
    wire_acked_before = wire_acked;

    // acknowledges die A has taken, within the window
    if (a_ack_valid && 8'(a_ack - wire_acked) <= 8'(8'(next_new) - 1 - wire_acked)) begin
      wire_acked = a_ack;
    end

    // replay flit read ahead for this choice, acknowledged one cycle before it or in its cycle
    if (boundary && u_a_tx.data_allowed && u_a_tx.win_q.replay_on && !u_a_tx.win_q.restart &&
        u_a_tx.pf_q.valid) begin
      logic [SEQ_W-1:0] ahead;
      bit acked_ahead;
      bit acked_now;
      ahead = u_a_tx.pf_q.seq;
      acked_ahead = acknowledged(ahead, wire_choice_acked) && !acknowledged(ahead, earlier_acked);
      acked_now = acknowledged(ahead, wire_acked) && !acknowledged(ahead, wire_choice_acked);
      if (acked_ahead) n_ack_before_choice++;
      if (acked_now && ahead == u_a_tx.win_q.replay_seq) begin
        n_ack_at_choice++;
        wire_expect_sent = 1;
        wire_expect_seq  = ahead;
      end
    end

    if (cut) begin
      next_new = 0;
      session_lost = 0;
      wire_acked = '1;
      wire_acked_before = '1;
      wire_choice_acked = '1;
      wire_expect_sent = 0;
    end
    wire_down = a_ready && (cut || wire_down);
  end

  // die B unpacker side: every payload once and in order, each code word exact or one bit off
  beat_code_t [3:0] up_flit;
  int unsigned up_flipped = 0;
  int unsigned up_expect_idx = 0;
  int unsigned delivered = 0;
  bit up_prev_valid = 0;
  longint unsigned first_delivery = 0;
  longint unsigned last_delivery = 0;

  always @(posedge clk) begin
    if (rst_n && up_valid) begin
      if (up_idx != FLIT_BEAT_W'(up_expect_idx) || (up_idx != 0 && !up_prev_valid)) begin
        $error("unpacker beat %0d, expected %0d back to back", up_idx, up_expect_idx);
        errors++;
      end
      up_flit[up_idx] = up_payload;
      if (up_idx == 3) begin
        checks++;
        for (int k = 0; k < PAYLOAD_QWORDS; k++) begin
          qword_code_t expected;
          qword_code_t seen;
          longint unsigned corrected;
          int status;
          expected = code_of(pattern(session, delivered, k));
          seen = up_flit[k/4][k%4];
          status = ref_decode(seen[QWORD_W-1:0], seen[CODE_W-1:QWORD_W], corrected);
          if (distance(
                  seen, expected
              ) == 1 && status == 1 && corrected == expected[QWORD_W-1:0]) begin
            up_flipped++;
          end else if (seen != expected) begin
            $error("delivered flit %0d qword %0d: code %018x, expected %018x", delivered, k, seen,
                   expected);
            errors++;
            break;
          end
        end
        if (up_flit[3][3] != '0) begin
          $error("delivered flit %0d: code %018x above the payload", delivered, up_flit[3][3]);
          errors++;
        end
        if (delivered == 0) first_delivery = cycle;
        last_delivery = cycle;
        delivered++;
      end
      up_expect_idx = (up_idx + 1) % 4;
    end
    up_prev_valid = up_valid;
    if (cut) begin
      up_expect_idx = 0;
      delivered = 0;
    end
  end

  // credit fields of die A's headers
  always @(posedge clk) begin
    if (rst_n && b_credit_valid) begin
      checks++;
      if (b_credit_count[VC_W-1:0] != b_credit_vc) begin
        $error("credit vc %0d with count %0d", b_credit_vc, b_credit_count);
        errors++;
      end
    end
  end

  // event counts
  int unsigned n_replay = 0;
  int unsigned n_nak_received = 0;
  int unsigned n_scrub_correct = 0;
  int unsigned n_uncorrectable = 0;
  int unsigned n_replay_correct = 0;
  int unsigned n_flit_sent = 0;
  int unsigned n_loss = 0;
  int unsigned n_crc_error = 0;
  int unsigned n_a_crc_error = 0;
  int unsigned n_nak_sent = 0;
  int unsigned n_nak_mid_replay = 0;
  int unsigned n_tmr_mismatch = 0;
  int unsigned n_upset = 0;
  int unsigned lockstep_checks = 0;
  bit lockstep_hold = 0;
  int unsigned n_scrub_idle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (a_ev_replay) n_replay++;
      if (u_a_tx.scrub_idle_request && u_a_tx.flit_start) n_scrub_idle++;
      if (a_ack_valid && a_nak && !nak_waiting && !u_a_tx.win_q.restart &&
          !u_a_tx.win_q.replay_on) begin
        nak_edge = cycle;
        nak_waiting = 1;
      end
      if (cut || a_loss) nak_waiting = 0;
      if (a_ev_nak_received) n_nak_received++;
      if (a_ev_scrub_correct) n_scrub_correct++;
      if (a_ev_uncorrectable) n_uncorrectable++;
      if (a_ev_replay_correct) n_replay_correct++;
      if (a_ev_flit_sent) n_flit_sent++;
      if (a_loss) n_loss++;
      if (b_ev_crc_error) n_crc_error++;
      if (a_rx_events[0]) n_a_crc_error++;
      if (b_ev_nak_sent) n_nak_sent++;
      if (a_ack_valid && a_nak && (u_a_tx.win_q.replay_on || u_a_tx.flit_q.kind == 2'd2))
        n_nak_mid_replay++;
      if (rst_n && (b_loss || b_outstanding)) begin
        $error("die B sent DATA");
        errors++;
      end
    end
  end

  // upsets last from the upset to the next clock edge, so every one is seen once at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (a_mismatch || b_mismatch) n_tmr_mismatch++;
      if (b_tx_mismatch || a_rx_mismatch || ref_tx_mismatch || ref_rx_mismatch) begin
        $error("mismatch in an instance that is never upset");
        errors++;
      end
      if (!lockstep_hold) lockstep_checks++;
      if (!lockstep_hold && a_tx_out !== ref_tx_out) begin
        $error("die A transmitter outputs %h differ from the lockstep copy %h",
               a_tx_out ^ ref_tx_out, ref_tx_out);
        errors++;
      end
      if (b_rx_out !== ref_rx_out) begin
        $error("die B receiver outputs differ from the lockstep copy by %h", b_rx_out ^ ref_rx_out);
        errors++;
      end
    end
  end

  // helpers
  task automatic step(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      $error("check failed: %s", what);
      errors++;
    end
  endtask

  // wait for a flit boundary of both transmitters, then hold the lanes for a retrain
  task automatic lanes_down(int cycles);
    if (a_ready) begin
      do begin
        @(posedge clk);
        #1;
      end while (!(a_last && b_last));
      @(posedge clk);
      #1;
    end
    a_ready = 1'b0;
    b_ready = 1'b0;
    ab_queue.delete();
    ba_queue.delete();
    step(cycles);
    #1;
    a_ready = 1'b1;
    b_ready = 1'b1;
  endtask

  task automatic do_cut();
    @(posedge clk);
    #1;
    cut_pulse();
    check(u_a_tx.win_q.next_seq == 0 && u_a_tx.win_q.acked == 8'hFF && !a_outstanding,
          "window empty after the cut");
    check(u_b_rx.st_q.last_seq == 8'hFF && !b_tx_nak, "receiver reset by the cut");
    lanes_down(64);
    step(40);
    #1;
    data_en   = 1'b1;
    accept_en = 1'b1;
  endtask

  task automatic wait_delivered(int unsigned count, int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (delivered < count && cycle - start < limit) @(posedge clk);
    check(delivered >= count, $sformatf("%0d flits delivered, %0d expected", delivered, count));
  endtask

  task automatic drain();
    avail_percent = 0;
    step(8);
    while (a_outstanding) begin
      step(500);
      $display(
          "drain: next %0d acked %0d replay %0d on %0d restart %0d pf %0d/%0d kind %0d delivered %0d pk_n %0d b_last %0d",
          u_a_tx.win_q.next_seq, u_a_tx.win_q.acked, u_a_tx.win_q.replay_seq,
          u_a_tx.win_q.replay_on, u_a_tx.win_q.restart, u_a_tx.pf_q.started, u_a_tx.pf_q.valid,
          u_a_tx.flit_q.kind, delivered, pk_n, u_b_rx.st_q.last_seq);
    end
    step(100);
    check(delivered == pk_n, $sformatf("delivered %0d of %0d taken", delivered, pk_n));
    check(!a_outstanding, "window empty after drain");
  endtask

  // replay ram access for upsets
  // the lockstep copy takes the same ram upsets
  task automatic flip_ram(int bank, int row, logic [CODE_W-1:0] mask);
    case (bank)
      0: begin
        u_a_tx.u_buffer.g_bank[0].u_ram.g_model.memory_q[row] ^= mask;
        u_a_tx_ref.u_buffer.g_bank[0].u_ram.g_model.memory_q[row] ^= mask;
      end
      1: begin
        u_a_tx.u_buffer.g_bank[1].u_ram.g_model.memory_q[row] ^= mask;
        u_a_tx_ref.u_buffer.g_bank[1].u_ram.g_model.memory_q[row] ^= mask;
      end
      2: begin
        u_a_tx.u_buffer.g_bank[2].u_ram.g_model.memory_q[row] ^= mask;
        u_a_tx_ref.u_buffer.g_bank[2].u_ram.g_model.memory_q[row] ^= mask;
      end
      default: begin
        u_a_tx.u_buffer.g_bank[3].u_ram.g_model.memory_q[row] ^= mask;
        u_a_tx_ref.u_buffer.g_bank[3].u_ram.g_model.memory_q[row] ^= mask;
      end
    endcase
  endtask

  function automatic logic [CODE_W-1:0] read_ram(int bank, int row);
    case (bank)
      0: return u_a_tx.u_buffer.g_bank[0].u_ram.g_model.memory_q[row];
      1: return u_a_tx.u_buffer.g_bank[1].u_ram.g_model.memory_q[row];
      2: return u_a_tx.u_buffer.g_bank[2].u_ram.g_model.memory_q[row];
      default: return u_a_tx.u_buffer.g_bank[3].u_ram.g_model.memory_q[row];
    endcase
  endfunction

  function automatic int bank_of(int slot, int k);
    return (k % 4 + slot) % 4;
  endfunction

  function automatic int row_of(int slot, int k);
    return 4 * slot + k / 4;
  endfunction

  // upset in a replayed word once die A receives the NAK for seq
  task automatic upset_on_nak(int seq, int k, logic [CODE_W-1:0] mask);
    target_seq.push_back(seq);
    target_left.push_back(1);
    target_hit.push_back(0);
    do begin
      @(posedge clk);
      #1;
    end while (!(a_ack_valid && a_nak && a_ack == 8'(seq - 1)));
    flip_ram(bank_of(seq % 32, k), row_of(seq % 32, k), mask);
  endtask

  // test cases
  task automatic case_stream();
    real rate;
    wait_delivered(2000, 20000);
    rate = real'(delivered - 1) / real'(last_delivery - first_delivery);
    $display("streaming: %0d flits in %0d cycles, %f flits per cycle", delivered - 1,
             last_delivery - first_delivery, rate);
    check(rate > 0.245, "full-rate streaming");
    check(n_replay == 0 && n_crc_error == 0, "no replay without errors");
    drain();
  endtask

  task automatic case_errors();
    real rate;
    corrupt_ab_permille = 10;
    drop_ab_permille = 2;
    corrupt_ba_permille = 10;
    wait_delivered(4000, 100000);
    rate = real'(delivered) / real'(last_delivery - first_delivery);
    $display("1%% errors: %0d flits in %0d cycles, %f flits per cycle, %0d corrupted, %0d dropped",
             delivered, last_delivery - first_delivery, rate, corrupted_flits, dropped_flits);

    // replay timer below the ack round trip, so that late acks overtake the replay pointer
    replay_timeout = 16'd24;
    wait_delivered(delivered + 1000, 100000);
    replay_timeout = 16'(REPLAY_TIMEOUT_DEFAULT);

    // scrubber limited to idle flits, so that its idle requests meet replays
    corrupt_ab_permille = 50;
    force u_a_tx.u_buffer.u_scrubber.bank_free =
        u_a_tx.u_buffer.bank_free & {REPLAY_BANKS{u_a_tx.flit_q.kind == 2'd0}};
    force u_a_tx_ref.u_buffer.u_scrubber.bank_free =
        u_a_tx_ref.u_buffer.bank_free & {REPLAY_BANKS{u_a_tx_ref.flit_q.kind == 2'd0}};
    wait_delivered(delivered + 8000, 200000);
    release u_a_tx.u_buffer.u_scrubber.bank_free;
    release u_a_tx_ref.u_buffer.u_scrubber.bank_free;

    corrupt_ab_permille = 0;
    drop_ab_permille = 0;
    corrupt_ba_permille = 0;
    drain();
    check(n_nak_received > 10 && n_replay > 10, "naks and replays seen");
    check(n_loss == 0, "no loss");
  endtask

  task automatic case_wrap();
    delay_ba = 14;
    target_seq = '{255, 0};
    target_left = '{1, 3};
    target_hit = '{0, 0};
    wait_delivered(600, 20000);
    drain();
    check(target_hit[0] == 1 && target_hit[1] == 1, "flits 255 and 0 corrupted");
    check(n_nak_received >= 2, "naks at the wrap");
    check(nak_latency_min >= 6 && nak_latency_max <= 9, "nak to replay latency");
  endtask

  task automatic case_midreplay();
    delay_ab = 20;
    delay_ba = 20;
    nak_timeout = 16'd160;
    target_seq = '{100, 103};
    target_left = '{1, 2};
    target_hit = '{0, 0};
    drop_next_nak = 1;
    wait_delivered(400, 20000);
    drain();
    check(target_hit[1] == 1, "replayed flit corrupted");
    check(n_nak_mid_replay >= 1, "nak arrived during a replay");
  endtask

  task automatic case_ecc();
    scrub_en <= 1'b0;
    step(4);
    upset_on_nak(40, 5, 72'h1 << 17);
    wait_delivered(100, 20000);
    check(n_replay_correct >= 1, "replayed word corrected");
    check(n_loss == 0, "no loss on a single upset");
    upset_on_nak(80, 9, (72'h1 << 3) | (72'h1 << 40));
    wait (n_loss > 0);
    step(400);
    check(n_loss == 1 && n_uncorrectable == 1, "loss on a double upset");
    check(wire_inverted == 1, "one flit with inverted crc");
    check(delivered % 256 == 80, $sformatf("%0d flits before the loss delivered", delivered));
    do_cut();
    avail_percent = 100;
    wait_delivered(200, 20000);
    drain();
  endtask

  task automatic scrub_one(int bank, int row, logic [CODE_W-1:0] mask, bit expect_zero);
    longint unsigned start;
    logic [CODE_W-1:0] original;
    int unsigned corrected;
    int unsigned uncorrectable;
    original = read_ram(bank, row);
    corrected = n_scrub_correct;
    uncorrectable = n_uncorrectable;
    start = cycle;
    flip_ram(bank, row, mask);
    while (n_scrub_correct == corrected && n_uncorrectable == uncorrectable &&
           cycle - start < 20000)
      @(posedge clk);
    $display("scrub: bank %0d row %0d found after %0d cycles", bank, row, cycle - start);
    check(cycle - start <= longint'(SCRUB_PASS_LIMIT), "error found within the scrub limit");
    step(20);
    if (expect_zero) begin
      check(read_ram(bank, row) == '0, "double error in an idle word cleared");
    end else begin
      check(read_ram(bank, row) == original, "word corrected in the ram");
    end
  endtask

  task automatic case_scrub();
    // traffic at full rate while single errors are found
    for (int i = 0; i < 6; i++) begin
      int slot;
      slot = $urandom % 32;
      scrub_one(bank_of(slot, 15), row_of(slot, 15), 72'h1 << ($urandom % 72), 0);
    end
    check(n_scrub_correct == 6, "six corrections counted");
    avail_percent = 0;
    step(200);
    // the link idle
    scrub_one(2, 77, 72'h1 << 66, 0);
    scrub_one(1, 3, (72'h1 << 1) | (72'h1 << 2), 1);
    check(n_uncorrectable == 1, "idle double error counted");
    check(n_loss == 0, "no loss from idle words");
    // poison: acks lost, window full, double error in a live slot
    avail_percent = 100;
    block_ba = 1;
    replay_timeout = 16'd2000;
    wait (u_a_tx.outstanding == 32);
    step(40);
    flip_ram(bank_of((u_a_tx.win_q.acked + 5) % 32, 2), row_of((u_a_tx.win_q.acked + 5) % 32, 2),
             (72'h1 << 10) | (72'h1 << 20));
    wait (n_loss > 0);
    step(200);
    check(n_loss == 1 && wire_inverted == 1, "poisoned slot sent with inverted crc");
    block_ba = 0;
    replay_timeout = 16'(REPLAY_TIMEOUT_DEFAULT);
    do_cut();
    wait_delivered(100, 20000);
    drain();
  endtask

  task automatic case_resume();
    corrupt_ab_permille = 5;
    wait_delivered(300, 20000);
    for (int i = 0; i < 3; i++) begin
      #1;
      data_en   = 1'b0;
      accept_en = 1'b0;
      lanes_down(200 + $urandom % 200);
      step(60);
      #1;
      data_en = 1'b1;
      accept_en = 1'b1;
      resume = 1'b1;
      @(posedge clk);
      #1;
      resume = 1'b0;
      wait_delivered(delivered + 200, 20000);
    end
    corrupt_ab_permille = 0;
    drain();
    check(n_replay >= 3, "replays after retrains");
    check(n_loss == 0, "no loss across retrains");
  endtask

  // one copy of a voted register upset by its index
  logic [`TB_UPSET_MAX_W-1:0] tb_upset_word;

  task automatic upset(int unsigned register, int unsigned copy, int unsigned bit_index);
    case (register)
      0: `TB_UPSET(u_a_tx.u_window, copy, bit_index)
      1: `TB_UPSET(u_a_tx.u_flit, copy, bit_index)
      2: `TB_UPSET(u_a_tx.u_prefetch, copy, bit_index)
      3: `TB_UPSET(u_a_tx.u_timer, copy, bit_index)
      4: `TB_UPSET(u_a_tx.u_events, copy, bit_index)
      5: `TB_UPSET(u_a_tx.u_buffer.u_read, copy, bit_index)
      6: `TB_UPSET(u_a_tx.u_buffer.u_queue, copy, bit_index)
      7: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.u_fill, copy, bit_index)
      8: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.u_timer, copy, bit_index)
      9: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.u_poison, copy, bit_index)
      10: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.u_events, copy, bit_index)
      11: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.g_bank[0].u_walk, copy, bit_index)
      12: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.g_bank[1].u_walk, copy, bit_index)
      13: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.g_bank[2].u_walk, copy, bit_index)
      14: `TB_UPSET(u_a_tx.u_buffer.u_scrubber.g_bank[3].u_walk, copy, bit_index)
      15: `TB_UPSET(u_b_rx.u_state, copy, bit_index)
      16: `TB_UPSET(u_b_rx.u_assembly, copy, bit_index)
      17: `TB_UPSET(u_b_rx.u_check, copy, bit_index)
      18: `TB_UPSET(u_b_rx.u_nak, copy, bit_index)
      19: `TB_UPSET(u_b_rx.u_delivery, copy, bit_index)
      20: `TB_UPSET(u_b_rx.u_header, copy, bit_index)
      21: `TB_UPSET(u_a_tx.u_occupancy, copy, bit_index)
      default: `TB_UPSET(u_a_tx.u_down, copy, bit_index)
    endcase
    n_upset++;
  endtask

  // single upsets in one copy of every voted register of the four units under traffic, with
  // replays, naks and scrub corrections
  task automatic case_upset();
    int unsigned hits[UPSET_REGS][3];
    int unsigned missed;
    for (int r = 0; r < UPSET_REGS; r++) hits[r] = '{0, 0, 0};
    corrupt_ab_permille = 10;
    corrupt_ba_permille = 5;
    while (delivered < 4000 && n_upset < 4000) begin
      int unsigned register;
      int unsigned copy;
      step(2 + $urandom % 30);
      #1;
      register = $urandom % UPSET_REGS;
      copy = $urandom % 3;
      upset(register, copy, $urandom);
      hits[register][copy]++;
      if (n_upset % 50 == 0) begin
        int slot;
        slot = $urandom % 32;
        flip_ram(bank_of(slot, 7), row_of(slot, 7), 72'h1 << ($urandom % 72));
      end
    end
    corrupt_ab_permille = 0;
    corrupt_ba_permille = 0;
    missed = 0;
    for (int r = 0; r < UPSET_REGS; r++) begin
      for (int c = 0; c < 3; c++) if (hits[r][c] == 0) missed++;
    end
    $display("upset: %0d single upsets, %0d register copies never hit", n_upset, missed);
    check(missed == 0, "every copy of every voted register upset");
    check(delivered >= 4000, "stream kept going through the upsets");
    drain();
    check(n_loss == 0, "no loss from upsets");
    check(n_scrub_correct > 0 && n_replay > 0, "scrubber and replay active during the upsets");
  endtask

  // heavy errors both ways, a bursty packer and retrains
  task automatic case_stress();
    corrupt_ab_permille = 50;
    drop_ab_permille = 20;
    corrupt_ba_permille = 50;
    avail_percent = 70;
    gap_percent = 25;
    nak_timeout = 16'd96;
    replay_timeout = 16'd160;
    for (int i = 0; i < 4; i++) begin
      wait_delivered(delivered + 400, 60000);
      #1;
      data_en   = 1'b0;
      accept_en = 1'b0;
      lanes_down(100 + $urandom % 300);
      step(40);
      #1;
      data_en = 1'b1;
      accept_en = 1'b1;
      resume = 1'b1;
      @(posedge clk);
      #1;
      resume = 1'b0;
    end
    wait_delivered(delivered + 400, 60000);
    corrupt_ab_permille = 0;
    drop_ab_permille = 0;
    corrupt_ba_permille = 0;
    drain();
    check(n_loss == 0, "no loss under heavy errors");
  endtask

  // the scrubber sees free banks only in IDLE flits, so it must ask for them
  task automatic case_scrub_starve();
    longint unsigned start;
    int unsigned sent;
    force u_a_tx.u_buffer.u_scrubber.bank_free =
        u_a_tx.u_buffer.bank_free & {REPLAY_BANKS{u_a_tx.flit_q.kind == 2'd0}};
    force u_a_tx_ref.u_buffer.u_scrubber.bank_free =
        u_a_tx_ref.u_buffer.bank_free & {REPLAY_BANKS{u_a_tx_ref.flit_q.kind == 2'd0}};
    for (int i = 0; i < 4; i++) begin
      int slot;
      slot = $urandom % 32;
      scrub_one(bank_of(slot, 15), row_of(slot, 15), 72'h1 << ($urandom % 72), 0);
    end
    start = cycle;
    sent  = wire_data;
    step(20000);
    $display("starved scrubber: %0d idle flits requested, %f data flits per cycle", n_scrub_idle,
             real'(wire_data - sent) / real'(cycle - start));
    check(n_scrub_idle > 0, "scrubber asked for idle flits");
    check(real'(wire_data - sent) / real'(cycle - start) > 0.2, "traffic kept flowing");
    release u_a_tx.u_buffer.u_scrubber.bank_free;
    release u_a_tx_ref.u_buffer.u_scrubber.bank_free;
    drain();
  endtask

  // upsets in live replay words under traffic: write-backs and poison marks race new flits
  task automatic case_scrub_race();
    int unsigned found;
    bit double_hit[32][PAYLOAD_QWORDS];
    for (int slot = 0; slot < 32; slot++) begin
      for (int k = 0; k < PAYLOAD_QWORDS; k++) double_hit[slot][k] = 0;
    end
    for (int i = 0; i < 400; i++) begin
      int slot;
      int k;
      step(20 + $urandom % 40);
      #1;
      slot = $urandom % 32;
      k = $urandom % PAYLOAD_QWORDS;
      if (i % 8 == 7) begin
        double_hit[slot][k] = 1;
        flip_ram(bank_of(slot, k), row_of(slot, k),
                 (72'h1 << ($urandom % 36)) | (72'h1 << (36 + $urandom % 36)));
      end else begin
        flip_ram(bank_of(slot, k), row_of(slot, k), 72'h1 << ($urandom % 72));
      end
    end
    drain();
    found = n_scrub_correct + n_uncorrectable;
    $display("scrub race: %0d errors found by the scrubber", found);
    check(found > 0, "scrubber found some of the upsets");
    check(n_loss == 0, "no loss without replays");
    // the ram still holds the last flit of every slot, except where a double error in an
    // acknowledged flit was cleared to zero
    for (int slot = 0; slot < 32; slot++) begin
      int unsigned n;
      n = pk_n - 1 - ((pk_n - 1 - slot) % 32);
      for (int k = 0; k < PAYLOAD_QWORDS; k++) begin
        logic [CODE_W-1:0] word;
        word = read_ram(bank_of(slot, k), row_of(slot, k));
        checks++;
        if (word[QWORD_W-1:0] != pattern(
                session, n, k
            ) && !(double_hit[slot][k] && word == '0)) begin
          $error("slot %0d qword %0d holds %016x, expected %016x", slot, k, word[QWORD_W-1:0],
                 pattern(session, n, k));
          errors++;
        end
      end
    end
  endtask

  // payload upsets, on both copies so that the lockstep compare holds
  localparam int unsigned PAYLOAD_TARGETS = 5;
  localparam int unsigned TARGET_NEW = 0;
  localparam int unsigned TARGET_QUEUE = 1;
  localparam int unsigned TARGET_STORE = 2;
  localparam int unsigned TARGET_OUTPUT = 3;
  localparam int unsigned TARGET_RAM = 4;

  // forced values are static, because a forced value may not come from an automatic variable
  beat_code_t                            pk_forced;
  beat_code_t  [1:0]                     queue_forced;
  beat_code_t  [1:0]                     queue_ref_forced;
  beat_code_t  [1:0][BEATS_PER_FLIT-2:0] store_forced;
  beat_code_t  [1:0][BEATS_PER_FLIT-2:0] store_ref_forced;
  qword_code_t [1:0][               2:0] tail_forced;
  qword_code_t [1:0][               2:0] tail_ref_forced;
  beat_code_t                            output_forced;
  beat_code_t                            output_ref_forced;
  int unsigned                           rx_flips = 0;

  // Flip one or two bits of qword q of the new beat taken in this cycle. The taker must already
  // have been seen loading a new beat, 1 ns after the edge.
  task automatic flip_new(int unsigned q, logic [CODE_W-1:0] mask);
    pk_forced = pk_code;
    pk_forced[q] ^= mask;
    force pk_payload = pk_forced;
    @(posedge clk);
    #1;
    release pk_payload;
  endtask

  // single flip in the queued replay beat that the transmitter decodes in this cycle
  task automatic flip_queue(int unsigned bit_index, output int unsigned entry);
    beat_code_t [1:0] mask;
    mask = '0;
    entry = u_a_tx.u_buffer.queue_q.read_ptr;
    mask[entry][bit_index/CODE_W][bit_index%CODE_W] = 1'b1;
    queue_forced = u_a_tx.u_buffer.queue_data_q ^ mask;
    queue_ref_forced = u_a_tx_ref.u_buffer.queue_data_q ^ mask;
    force u_a_tx.u_buffer.queue_data_q = queue_forced;
    force u_a_tx_ref.u_buffer.queue_data_q = queue_ref_forced;
    #1;
    release u_a_tx.u_buffer.queue_data_q;
    release u_a_tx_ref.u_buffer.queue_data_q;
  endtask

  // single flip in a stored beat of the flit under delivery that is still to be delivered
  task automatic flip_store(int unsigned sel, int unsigned beat, int unsigned q,
                            int unsigned bit_index);
    beat_code_t [1:0][BEATS_PER_FLIT-2:0] mask;
    mask = '0;
    mask[sel][beat][q][bit_index] = 1'b1;
    store_forced = u_b_rx.store_q ^ mask;
    store_ref_forced = u_b_rx_ref.store_q ^ mask;
    force u_b_rx.store_q = store_forced;
    force u_b_rx_ref.store_q = store_ref_forced;
    #1;
    release u_b_rx.store_q;
    release u_b_rx_ref.store_q;
    rx_flips++;
  endtask

  task automatic flip_tail(int unsigned sel, int unsigned q, int unsigned bit_index);
    qword_code_t [1:0][2:0] mask;
    mask = '0;
    mask[sel][q][bit_index] = 1'b1;
    tail_forced = u_b_rx.store_tail_q ^ mask;
    tail_ref_forced = u_b_rx_ref.store_tail_q ^ mask;
    force u_b_rx.store_tail_q = tail_forced;
    force u_b_rx_ref.store_tail_q = tail_ref_forced;
    #1;
    release u_b_rx.store_tail_q;
    release u_b_rx_ref.store_tail_q;
    rx_flips++;
  endtask

  task automatic flip_output(int unsigned q, int unsigned bit_index);
    beat_code_t mask;
    mask = '0;
    mask[q][bit_index] = 1'b1;
    output_forced = u_b_rx.up_payload_q ^ mask;
    output_ref_forced = u_b_rx_ref.up_payload_q ^ mask;
    force u_b_rx.up_payload_q = output_forced;
    force u_b_rx_ref.up_payload_q = output_ref_forced;
    #1;
    release u_b_rx.up_payload_q;
    release u_b_rx_ref.up_payload_q;
    rx_flips++;
  endtask

  // Single flips in every payload register and array of the unit under traffic with replays.
  // A flip decoded by the transmitter must be corrected and counted in the next cycle, a flip in
  // a new beat must leave its replay ram word clean, and a flip in the receiver must reach the
  // unpacker as a code word one bit off.
  task automatic case_payload_upset();
    int unsigned hits[PAYLOAD_TARGETS];
    int unsigned new_hits[4];
    int unsigned queue_hits[2];
    int unsigned store_hits[2][3];
    int unsigned tail_hits[2];
    int unsigned ram_hits[4];
    int unsigned tx_flips;
    int unsigned missed;
    tx_flips = 0;
    for (int t = 0; t < PAYLOAD_TARGETS; t++) hits[t] = 0;
    new_hits = '{default: 0};
    queue_hits = '{default: 0};
    store_hits = '{default: 0};
    tail_hits = '{default: 0};
    ram_hits = '{default: 0};
    corrupt_ab_permille = 30;
    corrupt_ba_permille = 5;
    while (delivered < 4000) begin
      int unsigned target;
      bit found;
      step(2 + $urandom % 20);
      target = $urandom % PAYLOAD_TARGETS;
      case (target)
        TARGET_NEW: begin
          found = 0;
          for (int wait_cycle = 0; wait_cycle < 200 && !found; wait_cycle++) begin
            @(posedge clk);
            #1;
            found = u_a_tx.load_new;
          end
          if (found) begin
            int unsigned beat;
            int unsigned q;
            int          slot;
            qword_code_t taken;
            beat  = u_a_tx.load_beat;
            slot  = u_a_tx.win_q.next_seq % 32;
            q     = $urandom % ((beat == 3) ? 3 : 4);
            taken = pk_code[q];
            flip_new(q, CODE_W'(1) << ($urandom % CODE_W));
            check(a_ev_replay_correct && !a_loss, "flip in a new beat corrected and counted");
            check(read_ram(bank_of(slot, 4 * beat + q), row_of(slot, 4 * beat + q)) == taken,
                  "flip in a new beat not stored in the replay ram");
            new_hits[beat]++;
            tx_flips++;
          end
        end
        TARGET_QUEUE: begin
          found = 0;
          for (int wait_cycle = 0; wait_cycle < 400 && !found; wait_cycle++) begin
            @(posedge clk);
            #1;
            found = u_a_tx.load_replay;
          end
          if (found) begin
            int unsigned entry;
            int unsigned position;
            position = $urandom % ((u_a_tx.load_beat == 3) ? 3 * CODE_W : BEAT_CODE_W);
            flip_queue(position, entry);
            @(posedge clk);
            #1;
            check(a_ev_replay_correct && !a_loss,
                  "flip in a queued replay beat corrected and counted");
            queue_hits[entry]++;
            tx_flips++;
          end
        end
        TARGET_STORE: begin
          found = 0;
          for (int wait_cycle = 0; wait_cycle < 400 && !found; wait_cycle++) begin
            @(posedge clk);
            #1;
            found = u_b_rx.dl_q.active || u_b_rx.deliver;
          end
          if (found) begin
            int unsigned sel;
            int unsigned first;
            int unsigned beat;
            // beats still to be read from the store of the flit under delivery
            sel   = u_b_rx.dl_q.active ? u_b_rx.dl_q.sel : u_b_rx.chk_q.sel;
            first = u_b_rx.dl_q.active ? u_b_rx.dl_q.next : 0;
            beat  = first + $urandom % (4 - first);
            if (beat < 3) begin
              flip_store(sel, beat, $urandom % 4, $urandom % CODE_W);
              store_hits[sel][beat]++;
            end else begin
              flip_tail(sel, $urandom % 3, $urandom % CODE_W);
              tail_hits[sel]++;
            end
            step(5);
          end
        end
        TARGET_OUTPUT: begin
          found = 0;
          for (int wait_cycle = 0; wait_cycle < 400 && !found; wait_cycle++) begin
            @(posedge clk);
            #1;
            found = up_valid;
          end
          if (found) begin
            flip_output($urandom % ((up_idx == 3) ? 3 : 4), $urandom % CODE_W);
            step(5);
          end
        end
        default: begin
          int slot;
          int k;
          logic [CODE_W-1:0] word;
          longint unsigned corrected;
          slot = $urandom % 32;
          k = $urandom % PAYLOAD_QWORDS;
          #1;
          // a word already one bit off would become a double error
          word  = read_ram(bank_of(slot, k), row_of(slot, k));
          found = (ref_decode(word[QWORD_W-1:0], word[CODE_W-1:QWORD_W], corrected) == 0);
          if (found) begin
            flip_ram(bank_of(slot, k), row_of(slot, k), CODE_W'(1) << ($urandom % CODE_W));
            ram_hits[bank_of(slot, k)]++;
          end
        end
      endcase
      if (found) hits[target]++;
    end
    corrupt_ab_permille = 0;
    corrupt_ba_permille = 0;
    missed = 0;
    for (int i = 0; i < 4; i++) if (new_hits[i] == 0 || ram_hits[i] == 0) missed++;
    for (int e = 0; e < 2; e++) begin
      if (queue_hits[e] == 0 || tail_hits[e] == 0) missed++;
      for (int b = 0; b < 3; b++) if (store_hits[e][b] == 0) missed++;
    end
    if (hits[TARGET_OUTPUT] == 0) missed++;
    $display(
        "payload upset: flips in new beats %0d, replay queue %0d, flit stores %0d, output %0d, ram %0d",
        hits[TARGET_NEW], hits[TARGET_QUEUE], hits[TARGET_STORE], hits[TARGET_OUTPUT],
        hits[TARGET_RAM]);
    check(missed == 0, $sformatf("every payload register and bank flipped, %0d never", missed));
    check(n_replay_correct >= tx_flips, "every flip decoded by the transmitter counted");
    drain();
    check(up_flipped == rx_flips, $sformatf(
          "%0d code words one bit off at the unpacker, %0d flips in the receiver",
          up_flipped,
          rx_flips
          ));
    check(n_loss == 0, "no loss from single flips");
    check(n_replay > 0 && n_scrub_correct > 0, "replays and scrub corrections during the flips");
  endtask

  // A double error in one qword of a new flit, at each beat position. The flit must leave with
  // its crc inverted, the loss must pulse with the uncorrectable count, no DATA flit may follow,
  // and the peer must deliver exactly the flits before it.
  task automatic case_new_double();
    for (int beat = 0; beat < 4; beat++) begin
      int unsigned losses;
      int unsigned inverted;
      int unsigned crc_errors;
      int unsigned seq;
      int unsigned low;
      int unsigned q;
      bit found;
      wait_delivered(100 + $urandom % 100, 20000);
      losses = n_loss;
      inverted = wire_inverted;
      crc_errors = n_crc_error;
      do begin
        found = 0;
        for (int wait_cycle = 0; wait_cycle < 200 && !found; wait_cycle++) begin
          @(posedge clk);
          #1;
          found = u_a_tx.load_new;
        end
        check(found, "new beat taken");
      end while (u_a_tx.load_beat != FLIT_BEAT_W'(beat));
      seq = u_a_tx.win_q.next_seq;
      q   = $urandom % ((beat == 3) ? 3 : 4);
      low = $urandom % 36;
      $display("double error in qword %0d of beat %0d of new flit %0d", q, beat, seq);
      flip_new(q, (CODE_W'(1) << low) | (CODE_W'(1) << (36 + $urandom % 36)));
      found = a_loss;
      for (int wait_cycle = 0; wait_cycle < 20 && !found; wait_cycle++) begin
        @(posedge clk);
        #1;
        found = a_loss;
      end
      check(found && a_ev_uncorrectable, "loss and uncorrectable pulse after the flit");
      step(400);
      check(n_loss == losses + 1, "one loss");
      check(wire_inverted == inverted + 1 && wire_inverted_seq == seq,
            "the flit left with its crc inverted");
      check(n_crc_error > crc_errors, "the peer dropped the flit");
      check(u_a_tx.win_q.loss, "data stopped until the cut");
      check(delivered % 256 == seq, $sformatf("%0d flits delivered before flit %0d", delivered, seq
            ));
      do_cut();
      avail_percent = 100;
    end
    wait_delivered(200, 20000);
    drain();
  endtask

  // wait until beat position of a flit of this kind is on the wire
  task automatic wait_wire(int unsigned position, logic [1:0] kind);
    longint unsigned start;
    start = cycle;
    do begin
      @(posedge clk);
      #1;
    end while (!(u_a_tx.flit_q.beat == FLIT_BEAT_W'(position) && u_a_tx.flit_q.kind == kind) &&
               cycle - start < 20000);
    check(cycle - start < 20000, $sformatf("beat %0d of a flit of kind %0d seen", position, kind));
  endtask

  // cut now, with the lanes running, so the peer takes the flit that the cut ends
  task automatic cut_running(bit mid_flit);
    int unsigned crc_errors;
    int unsigned bad_flits;
    crc_errors = n_crc_error;
    bad_flits  = wire_cut_flits + wire_down_flits;
    cut_pulse();
    check(u_a_tx.win_q.next_seq == 0 && !a_outstanding, "window empty after the cut");
    // the lanes leave the data phase at the next flit boundary, as training does after a cut
    while (!(a_last && b_last)) begin
      @(posedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    a_ready = 1'b0;
    b_ready = 1'b0;
    step(60);
    check(wire_cut_flits + wire_down_flits - bad_flits >= 32'(mid_flit),
          "flit ended by a cut sent");
    check(n_crc_error - crc_errors == wire_cut_flits + wire_down_flits - bad_flits, $sformatf(
          "%0d crc errors at the peer after a cut, %0d bad flits sent",
          n_crc_error - crc_errors,
          wire_cut_flits + wire_down_flits - bad_flits
          ));
    check(!b_tx_nak, "no nak pending at the peer after the cut flit");
    lanes_down(64);
    step(40);
    #1;
    data_en   = 1'b1;
    accept_en = 1'b1;
  endtask

  task automatic case_cut();
    int unsigned mid_cuts;
    mid_cuts = 0;

    // every beat position of new, replayed and idle flits
    for (int kind = 0; kind < 3; kind++) begin
      for (int position = 0; position < 4; position++) begin
        logic [1:0] want;
        wait_delivered(100 + $urandom % 100, 20000);
        want = 2'd1;
        if (kind == 1) begin
          want = 2'd2;
          target_seq = '{int'(8'(next_new + 3))};
          target_left = '{1};
          target_hit = '{0};
        end else if (kind == 2) begin
          want = 2'd0;
          avail_percent = 0;
        end
        wait_wire(position, want);
        $display("cut at cycle %0d, beat %0d of a flit of kind %0d on the wire", cycle, position,
                 want);
        cut_running(position != 3);
        if (position != 3) mid_cuts++;
        avail_percent = 100;
        target_seq.delete();
        target_left.delete();
        target_hit.delete();
      end
    end

    // lanes stalled at a flit boundary, where the lane transmitter stops, with beat 0 of the next
    // flit already loaded but not sent, so the cut ends no flit
    wait_delivered(100 + $urandom % 100, 20000);
    do begin
      @(posedge clk);
      #1;
    end while (!(a_last && b_last));
    @(posedge clk);
    #1;
    a_ready = 1'b0;
    b_ready = 1'b0;
    step(5);
    do_cut();

    wait_delivered(300, 20000);
    drain();
    check(wire_cut_flits == mid_cuts, $sformatf(
          "%0d flits ended by a cut, %0d expected", wire_cut_flits, mid_cuts));
    check(n_loss == 0, "no loss pulse from a cut");
  endtask

  // stop the lanes of both dies at a flit boundary, as they leave the data phase for training, once
  // die A has loaded beat 0 of a flit of this kind
  task automatic stop_at(logic [1:0] kind);
    longint unsigned start;
    start = cycle;
    do begin
      do begin
        @(posedge clk);
        #1;
      end while (!(a_last && b_last));
      @(posedge clk);
      #1;
    end while (u_a_tx.flit_q.kind != kind && cycle - start < 20000);
    a_ready = 1'b0;
    b_ready = 1'b0;
    ab_queue.delete();
    ba_queue.delete();
    check(u_a_tx.flit_q.kind == kind && u_a_tx.flit_q.beat == '0, $sformatf(
          "lanes stopped with beat 0 of a flit of kind %0d loaded", kind));
  endtask

  task automatic cut_pulse();
    cut = 1'b1;
    data_en = 1'b0;
    accept_en = 1'b0;
    @(posedge clk);
    #1;
    cut = 1'b0;
  endtask

  // restart the lanes, start a session and require a good crc on every flit of both new flit streams
  task automatic new_stream(int unsigned wait_cycles);
    int unsigned b_errors;
    int unsigned a_errors;
    int unsigned bad_flits;
    int unsigned inverted;
    int unsigned first;
    b_errors = n_crc_error;
    a_errors = n_a_crc_error;
    bad_flits = wire_cut_flits + wire_down_flits;
    inverted = wire_inverted;
    first = wire_flits;
    step(wait_cycles);
    #1;
    a_ready = 1'b1;
    b_ready = 1'b1;
    step(40);
    #1;
    data_en = 1'b1;
    accept_en = 1'b1;
    avail_percent = 100;
    wait_delivered(50, 20000);
    check(wire_flits - first > 50, "new flit stream sent");
    check(wire_cut_flits + wire_down_flits == bad_flits && wire_inverted == inverted,
          "no flit of the new flit stream sent with an inverted crc");
    check(n_crc_error == b_errors, $sformatf(
          "%0d crc errors at die B in the new flit stream", n_crc_error - b_errors));
    check(n_a_crc_error == a_errors, $sformatf(
          "%0d crc errors at die A in die B's new flit stream", n_a_crc_error - a_errors));
  endtask

  // A cut while the lanes are out of the data phase, with beat 0 of a new, a replayed or an IDLE flit
  // loaded: in the first stopped cycle, later, and in the last one before the lanes run again. Then cuts
  // with the lanes running, whose bad flits end when the lanes stop.
  task automatic case_cut_stopped();
    for (int n = 0; n < 9; n++) begin
      logic [1:0] kind;
      kind = 2'(n % 3);
      wait_delivered(delivered + 50 + $urandom % 50, 20000);
      avail_percent = (kind == 2'd0) ? 0 : 100;
      if (kind == 2'd2) begin
        target_seq  = '{int'(8'(next_new + 3))};
        target_left = '{1};
        target_hit  = '{0};
      end
      stop_at(kind);
      target_seq.delete();
      target_left.delete();
      target_hit.delete();
      $display("cut at cycle %0d, lanes stopped with beat 0 of a flit of kind %0d", cycle, kind);
      if (n / 3 == 0) begin
        cut_pulse();
        new_stream(100);
      end else if (n / 3 == 1) begin
        step(1 + $urandom % 100);
        #1;
        cut_pulse();
        new_stream(60);
      end else begin
        step(100);
        #1;
        cut_pulse();
        new_stream(0);
      end
    end

    for (int position = 1; position < 4; position++) begin
      wait_delivered(delivered + 50 + $urandom % 50, 20000);
      wait_wire(position, 2'd1);
      $display("cut at cycle %0d, beat %0d of a new flit on the wire, lanes stopped after it",
               cycle, position);
      cut_pulse();
      stop_at(2'd0);
      new_stream(100);
    end

    drain();
    check(n_loss == 0, "no loss pulse from a cut");
  endtask

  // An IDLE flit toward die B corrupted right after a DATA flit. Die B NAKs the DATA flit before it and
  // acknowledges the DATA flits that follow while its NAK travels, so its acknowledges reach die A during
  // the replay, in each cycle of a flit over the four return delays.
  task automatic case_ack_replay();
    int unsigned naks;
    naks = 0;
    for (int n = 0; n < 24; n++) begin
      int unsigned corrupted;
      int unsigned received;
      longint unsigned start;
      delay_ba = 12 + n / 6;
      avail_percent = 100;
      wait_delivered(delivered + 10 + $urandom % 10, 20000);

      // one IDLE flit between new DATA flits
      do begin
        @(posedge clk);
        #1;
      end while (!(pk_take && pk_beat_idx == 2'd1));
      corrupted = idle_corrupted;
      received = n_nak_received;
      avail_percent = 0;
      corrupt_idle = 1;
      lose_after_nak = n % 2;
      do begin
        @(posedge clk);
        #1;
      end while (pk_beat != 0);
      avail_percent = 100;
      start = cycle;
      while (idle_corrupted == corrupted && cycle - start < 100) @(posedge clk);
      check(idle_corrupted == corrupted + 1, "IDLE flit after a DATA flit corrupted");
      corrupt_idle = 0;

      step(300);
      lose_after_nak = 0;
      if (n_nak_received > received) naks++;
    end
    drain();
    $display(
        "acknowledges in replays: %0d NAKs of %0d corrupted IDLE flits, %0d replay skips, %0d acknowledges one cycle before a replay choice, %0d in its cycle, %0d of those flits sent",
        naks, idle_corrupted, wire_skips, n_ack_before_choice, n_ack_at_choice, n_sent_at_ack);
    check(naks >= 12, "NAKs of the corrupted IDLE flits");
    check(wire_skips > 0, "replay moved past acknowledged flits without an IDLE flit");
    check(n_ack_before_choice > 0,
          "acknowledge of a read-ahead replay flit one cycle before its choice, which removes it");
    check(n_ack_at_choice > 0 && n_sent_at_ack == n_ack_at_choice,
          "acknowledge of a read-ahead replay flit in the cycle of its choice, which is sent");
    check(n_loss == 0, "no loss");
  endtask

  // One-cycle pulses on the voted net of die A's transmitter while a chosen beat of a DATA or IDLE flit is
  // on the wire, beat 3 of a DATA flit followed by another DATA flit included. The lockstep compare rests
  // until the flit after the one hit has started.
  task automatic case_voted();
    int unsigned pulses;
    int unsigned data_pulses;
    int unsigned bad_before;
    int unsigned differs_before;
    int unsigned data_bad;
    pulses = 0;
    data_pulses = 0;
    data_bad = 0;
    for (int n = 0; n < 48; n++) begin
      logic [1:0] kind;
      int unsigned beat;
      kind = (n % 2 == 0) ? 2'd1 : 2'd0;
      beat = (n / 2) % 4;
      wait_delivered(delivered + 20 + $urandom % 20, 20000);
      avail_percent = (kind == 2'd1) ? 100 : 0;
      wait_wire(beat, kind);
      if (kind == 2'd1) begin
        check(u_a_tx.flit_q.kind == 2'd1 && pk_avail,
              "DATA flit on the wire with another to follow");
      end
      bad_before = n_crc_error;
      differs_before = wire_differs;
      lockstep_hold = 1'b1;
      a_voted_n = 1'b0;
      @(posedge clk);
      #1;
      a_voted_n = 1'b1;
      pulses++;
      repeat (2) begin
        do begin
          @(posedge clk);
          #1;
        end while (u_a_tx.flit_q.beat != '0);
      end
      lockstep_hold = 1'b0;
      avail_percent = 100;
      step(200);
      if (kind == 2'd1) begin
        data_pulses++;
        if (n_crc_error > bad_before && wire_differs > differs_before) data_bad++;
      end
    end
    avail_percent = 100;
    wait_delivered(delivered + 200, 20000);
    drain();
    $display("voted pulses: %0d, %0d on DATA flits, %0d of those failed the crc, %0d changed flits",
             pulses, data_pulses, data_bad, wire_differs);
    check(data_bad == data_pulses, "every pulse on a DATA flit fails the crc of a changed flit");
    check(n_loss == 0, "no loss pulse from a voted net pulse");
  endtask

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "stream";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (u_a_tx.fill_done && u_b_tx.fill_done);
    step(10);
    a_ready <= 1'b1;
    b_ready <= 1'b1;
    step(40);
    data_en   <= 1'b1;
    accept_en <= 1'b1;
    case (test_case)
      "stream": case_stream();
      "errors": case_errors();
      "wrap": case_wrap();
      "midreplay": case_midreplay();
      "ecc": case_ecc();
      "scrub": case_scrub();
      "resume": case_resume();
      "cut": case_cut();
      "cut_stopped": case_cut_stopped();
      "ack_replay": case_ack_replay();
      "upset": case_upset();
      "stress": case_stress();
      "scrub_starve": case_scrub_starve();
      "scrub_race": case_scrub_race();
      "payload_upset": case_payload_upset();
      "new_double": case_new_double();
      "voted": case_voted();
      default: begin
        $error("unknown case %s", test_case);
        errors++;
      end
    endcase
    $display("case %s: %0d cycles, %0d wire flits (%0d data, %0d replayed), %0d delivered",
             test_case, cycle, wire_flits, wire_data, wire_replays, delivered);
    if (nak_latency_max > 0)
      $display("nak to first replayed beat: %0d to %0d cycles", nak_latency_min, nak_latency_max);
    $display(
        "events: replay %0d, nak received %0d, nak sent %0d, crc error %0d, scrub %0d, uncorrectable %0d, replay corrected %0d, loss %0d",
        n_replay, n_nak_received, n_nak_sent, n_crc_error, n_scrub_correct, n_uncorrectable,
        n_replay_correct, n_loss);
    $display("voters: %0d upsets, %0d mismatch pulses, %0d lockstep compares", n_upset,
             n_tmr_mismatch, lockstep_checks);
    check(n_tmr_mismatch == n_upset, "one mismatch pulse for every upset");
    check(up_flipped == rx_flips, "no code word off at the unpacker without a flip");
    check(lockstep_checks > 1000, "lockstep copies compared");
    if (checks < 100) begin
      $error("only %0d checks", checks);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

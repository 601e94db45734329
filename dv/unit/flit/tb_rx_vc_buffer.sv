`include "tb_upset.svh"

module tb_rx_vc_buffer;
  import ptd_pkg::*;

  import "DPI-C" function byte unsigned ref_check_bits(input longint unsigned data);
  import "DPI-C" function int ref_decode(
    input longint unsigned data,
    input byte unsigned check,
    output longint unsigned data_out
  );

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned DATA_CODE_W = 4 * CODE_W;
  localparam int unsigned FLAG_BITS = AXI_STRB_W + 3;

  // stored word layout above the data codes
  localparam int unsigned STREAM_TAG_LSB = DATA_CODE_W;
  localparam int unsigned MS_FLAG_LSB = DATA_CODE_W;
  localparam int unsigned MS_FLAG_CHECK_LSB = MS_FLAG_LSB + FLAG_BITS;
  localparam int unsigned MS_TAG_LSB = MS_FLAG_CHECK_LSB + ECC_W;
  localparam int unsigned MS_TAG_CHECK_LSB = MS_TAG_LSB + 9;
  localparam int unsigned STREAM_TAG_CHECK_LSB = STREAM_TAG_LSB + 8;

  typedef enum int {
    CODE_CLEAN,
    CODE_CORRECTED,
    CODE_FAILED
  } code_status_e;

  // a double error leaves the damaged part of an entry undefined
  typedef enum int {
    COMPARE_ALL,
    COMPARE_NO_DATA,
    COMPARE_NO_SIDE
  } compare_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic      [BUFFERS-1:0]               write;
  rx_entry_t [BUFFERS-1:0]               write_entry;
  logic      [BUFFERS-1:0][CREDIT_W-1:0] freed;
  rx_entry_t [BUFFERS-1:0]               read_entry;
  logic      [BUFFERS-1:0]               read_valid;
  logic      [BUFFERS-1:0]               read_ready;
  logic      [BUFFERS-1:0]               corrected;
  logic      [BUFFERS-1:0]               uncorrectable;
  logic      [BUFFERS-1:0]               mismatch;
  logic      [BUFFERS-1:0]               loss;
  logic                                  fsm_cut = 1'b0;

  // buffer 0 is a stream buffer, buffer 1 a memory-mapped one
  ptd_rx_vc_buffer #(
      .STREAM(1'b1)
  ) u_stream (
      .clk                 (clk),
      .rst_n               ({4{rst_n}}),
      .up_vb_write         (write[0]),
      .up_vb_entry         (write_entry[0]),
      .vb_up_freed         (freed[0]),
      .vb_br_entry         (read_entry[0]),
      .vb_br_valid         (read_valid[0]),
      .br_vb_ready         (read_ready[0]),
      .fsm_cut             (fsm_cut),
      .vb_fsm_loss         (loss[0]),
      .vb_reg_corrected    (corrected[0]),
      .vb_reg_uncorrectable(uncorrectable[0]),
      .vb_reg_mismatch     (mismatch[0])
  );

  ptd_rx_vc_buffer #(
      .STREAM(1'b0)
  ) u_mapped (
      .clk                 (clk),
      .rst_n               ({4{rst_n}}),
      .up_vb_write         (write[1]),
      .up_vb_entry         (write_entry[1]),
      .vb_up_freed         (freed[1]),
      .vb_br_entry         (read_entry[1]),
      .vb_br_valid         (read_valid[1]),
      .br_vb_ready         (read_ready[1]),
      .fsm_cut             (fsm_cut),
      .vb_fsm_loss         (loss[1]),
      .vb_reg_corrected    (corrected[1]),
      .vb_reg_uncorrectable(uncorrectable[1]),
      .vb_reg_mismatch     (mismatch[1])
  );

  int unsigned                       cycle = 0;
  int unsigned                       errors = 0;
  int unsigned                       upsets = 0;
  int unsigned                       write_pct = 0;
  bit                                stream_quiet = 1'b0;
  int unsigned                       ready_pct = 0;
  rx_entry_t                         expected            [    BUFFERS] [$];
  compare_e                          compare_mode        [    BUFFERS] [$];
  int                                ready_budget        [    BUFFERS];
  bit                                last_eop            [    BUFFERS];
  int unsigned                       loss_cycles         [    BUFFERS];
  int unsigned                       checks = 0;
  int unsigned                       written             [    BUFFERS];
  int unsigned                       held                [    BUFFERS];
  int unsigned                       checked             [    BUFFERS];
  int unsigned                       corrected_count     [    BUFFERS];
  int unsigned                       output_singles      [    BUFFERS];
  int unsigned                       uncorrectable_count [    BUFFERS];
  int unsigned                       pops                [    BUFFERS];
  logic        [       CREDIT_W-1:0] freed_model         [    BUFFERS];
  int unsigned                       upset_hits          [BUFFERS * 5] [3];
  int unsigned                       upsets_injected     [    BUFFERS];
  int unsigned                       mismatch_pulses     [    BUFFERS];
  logic        [`TB_UPSET_MAX_W-1:0] tb_upset_word;

  task automatic fail(string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endtask

  function automatic qword_code_t encode(logic [QWORD_W-1:0] data);
    return {ref_check_bits(data), data};
  endfunction

  function automatic code_status_e decode(qword_code_t code, output logic [QWORD_W-1:0] data);
    longint unsigned corrected_data;
    int              status;
    status = ref_decode(code[QWORD_W-1:0], code[CODE_W-1:QWORD_W], corrected_data);
    data   = corrected_data;
    return code_status_e'(status);
  endfunction

  // memory-mapped entries carry whole beats, so last_bytes is all ones there
  function automatic rx_entry_t random_entry(int buffer);
    rx_entry_t   entry;
    rx_tag_t     tag;
    flag_qword_t flag;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) entry.data[q] = encode({$urandom, $urandom});
    tag            = '0;
    tag.sop        = 1'($urandom);
    tag.eop        = 1'($urandom);
    tag.last_bytes = BYTE_CNT_W'($urandom);
    entry.flag     = '0;
    if (buffer == 1) begin
      flag                = '0;
      flag[FLAG_BITS-1:0] = {$urandom, $urandom};
      entry.flag          = encode(flag);
      tag.last_bytes      = '1;
      tag.kind            = 1'($urandom);
      tag.id              = AXI_ID_W'($urandom);
    end
    entry.tag.tag   = tag;
    entry.tag.check = ref_check_bits(QWORD_W'(tag));
    entry.data_bad  = 1'b0;
    entry.tag_bad   = 1'b0;
    return entry;
  endfunction

  // entries are compared after decoding, and a single error still in a delivered code is counted here
  function automatic bit same_entry(int buffer, rx_entry_t got, rx_entry_t want, compare_e mode);
    logic         [QWORD_W-1:0] got_data;
    logic         [QWORD_W-1:0] want_data;
    code_status_e               status;
    bit                         same;
    same = got.data_bad == want.data_bad && got.tag_bad == want.tag_bad;
    if (mode != COMPARE_NO_DATA) begin
      for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
        status = decode(got.data[q], got_data);
        output_singles[buffer] += int'(status == CODE_CORRECTED);
        same = same && status != CODE_FAILED && got_data == want.data[q][QWORD_W-1:0];
      end
      if (buffer == 1) begin
        status = decode(got.flag, got_data);
        output_singles[buffer] += int'(status == CODE_CORRECTED);
        same = same && status != CODE_FAILED && got_data == want.flag[QWORD_W-1:0];
      end
    end
    if (mode != COMPARE_NO_SIDE) begin
      status    = decode({got.tag.check, QWORD_W'(got.tag.tag)}, got_data);
      want_data = QWORD_W'(want.tag.tag);
      output_singles[buffer] += int'(status == CODE_CORRECTED);
      same = same && status != CODE_FAILED && got_data == want_data;
    end
    return same;
  endfunction

  function automatic int unsigned depth(int buffer);
    return (buffer == 0) ? RX_DEPTH - 1 : RX_DEPTH;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int b = 0; b < BUFFERS; b++) begin
        if (freed[b] != freed_model[b]) begin
          fail($sformatf("buffer %0d: freed %0d, model %0d", b, freed[b], freed_model[b]));
          freed_model[b] = freed[b];
        end
        if (read_valid[b] && read_ready[b]) begin
          pops[b]++;
          held[b]--;
          freed_model[b]++;
          if (ready_budget[b] > 0) ready_budget[b]--;
          if (expected[b].size() == 0) begin
            fail($sformatf("buffer %0d: entry with none expected", b));
          end else begin
            checks++;
            if (!same_entry(b, read_entry[b], expected[b][0], compare_mode[b][0])) begin
              fail($sformatf(
                   "buffer %0d: entry differs, got %h bad %b%b want %h bad %b%b",
                   b,
                   read_entry[b].data[0][QWORD_W-1:0],
                   read_entry[b].data_bad,
                   read_entry[b].tag_bad,
                   expected[b][0].data[0][QWORD_W-1:0],
                   expected[b][0].data_bad,
                   expected[b][0].tag_bad
                   ));
            end
            if (b == 1 && (expected[b][0].data_bad || expected[b][0].tag_bad)) begin
              fail("memory-mapped buffer delivered an uncorrectable entry");
            end
            void'(expected[b].pop_front());
            void'(compare_mode[b].pop_front());
            checked[b]++;
          end
        end
        loss_cycles[b] += int'(loss[b]);
        if (write[b]) begin
          written[b]++;
          held[b]++;
        end
        corrected_count[b] += corrected[b];
        mismatch_pulses[b] += int'(mismatch[b]);
        uncorrectable_count[b] += uncorrectable[b];
      end
    end
  end

  // writes within the advertised space, random readers
  always @(posedge clk) begin
    #1;
    for (int b = 0; b < BUFFERS; b++) begin
      write[b] = 1'b0;
      if (held[b] < depth(b) && $urandom_range(99) < write_pct && !(b == 0 && stream_quiet)) begin
        write[b]       = 1'b1;
        write_entry[b] = random_entry(b);
        last_eop[b]    = write_entry[b].tag.tag.eop;
        expected[b].push_back(write_entry[b]);
        compare_mode[b].push_back(COMPARE_ALL);
      end
      read_ready[b] = $urandom_range(99) < ready_pct && ready_budget[b] != 0;
    end
  end

  // flip stored bits of the entry that the next write of a buffer went to
  task automatic flip(int buffer, int unsigned entry_index, int unsigned bit_a, int unsigned bit_b);
    int unsigned address;
    address = entry_index % RX_DEPTH;
    if (buffer == 0) begin
      u_stream.u_ram.g_model.memory_q[address][bit_a] = ~u_stream.u_ram.g_model.memory_q[address][bit_a];
      if (bit_b != bit_a) begin
        u_stream.u_ram.g_model.memory_q[address][bit_b] = ~u_stream.u_ram.g_model.memory_q[address][bit_b];
      end
    end else begin
      u_mapped.u_ram.g_model.memory_q[address][bit_a] = ~u_mapped.u_ram.g_model.memory_q[address][bit_a];
      if (bit_b != bit_a) begin
        u_mapped.u_ram.g_model.memory_q[address][bit_b] = ~u_mapped.u_ram.g_model.memory_q[address][bit_b];
      end
    end
  endtask

  // flip one bit of one copy of a voted register, the vote must hide it
  task automatic upset(int unsigned register, int unsigned copy, int unsigned position);
    case (register)
      0: `TB_UPSET(u_stream.u_wr_ptr, copy, position)
      1: `TB_UPSET(u_stream.u_rd_ptr, copy, position)
      2: `TB_UPSET(u_stream.u_freed, copy, position)
      3: `TB_UPSET(u_stream.u_control, copy, position)
      4: `TB_UPSET(u_stream.u_bad, copy, position)
      5: `TB_UPSET(u_mapped.u_wr_ptr, copy, position)
      6: `TB_UPSET(u_mapped.u_rd_ptr, copy, position)
      7: `TB_UPSET(u_mapped.u_freed, copy, position)
      8: `TB_UPSET(u_mapped.u_control, copy, position)
      default: `TB_UPSET(u_mapped.u_bad, copy, position)
    endcase
    upset_hits[register][copy]++;
    upsets_injected[register/5]++;
    upsets++;
  endtask

  task automatic wait_empty();
    int unsigned pending;
    do begin
      @(posedge clk);
      pending = expected[0].size() + expected[1].size();
    end while (pending != 0);
  endtask

  initial begin
    int unsigned seed;
    int unsigned first;
    int unsigned start_cycle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    write          = '0;
    write_entry    = '0;
    read_ready     = '0;
    freed_model[0] = CREDIT_W'(RX_DEPTH - 1);
    freed_model[1] = CREDIT_W'(RX_DEPTH);
    ready_budget   = '{default: -1};
    last_eop       = '{default: 1'b1};
    loss_cycles    = '{default: 0};
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;

    // random traffic, with upsets in one copy of the voted registers
    write_pct = 60;
    ready_pct = 50;
    repeat (800) begin
      repeat (5) @(posedge clk);
      #3 upset($urandom_range(BUFFERS * 5 - 1), $urandom_range(2), $urandom);
    end
    write_pct = 90;
    ready_pct = 20;
    repeat (1000) @(posedge clk);
    write_pct = 30;
    ready_pct = 90;
    repeat (1000) @(posedge clk);
    write_pct = 0;
    ready_pct = 100;
    wait_empty();

    // full buffer read back to back
    ready_pct = 0;
    write_pct = 100;
    repeat (RX_DEPTH + 16) @(posedge clk);
    write_pct = 0;
    if (held[0] != RX_DEPTH - 1 || held[1] != RX_DEPTH)
      fail("buffers not filled to the advertised depth");
    repeat (5) @(posedge clk);
    ready_pct = 100;
    @(posedge clk);
    pops[0] = 0;
    pops[1] = 0;
    repeat (40) @(posedge clk);
    $display("back to back: %0d and %0d entries in 40 cycles", pops[0], pops[1]);
    if (pops[0] != 40 || pops[1] != 40) fail("one entry per cycle not sustained");
    wait_empty();

    // stored single errors, one entry each: data, side field, check bits
    for (int b = 0; b < BUFFERS; b++) begin
      corrected_count[b]     = 0;
      uncorrectable_count[b] = 0;
      output_singles[b]      = 0;
    end
    ready_pct = 0;
    first     = written[0];
    write_pct = 100;
    repeat (10) @(posedge clk);
    #3 write_pct = 0;
    repeat (20) @(posedge clk);
    if (written[0] - first < 8) fail("too few entries written for the error phase");
    first = written[0] - held[0];
    flip(0, first + 3, 17, 17);
    flip(0, first + 4, STREAM_TAG_LSB + 1, STREAM_TAG_LSB + 1);
    flip(0, first + 5, STREAM_TAG_CHECK_LSB + 2, STREAM_TAG_CHECK_LSB + 2);
    first = written[1] - held[1];
    flip(1, first + 3, 17, 17);
    flip(1, first + 4, MS_FLAG_LSB + 1, MS_FLAG_LSB + 1);
    flip(1, first + 5, MS_TAG_LSB + 3, MS_TAG_LSB + 3);
    flip(1, first + 6, MS_FLAG_CHECK_LSB + 4, MS_FLAG_CHECK_LSB + 4);
    flip(1, first + 7, MS_TAG_CHECK_LSB + 6, MS_TAG_CHECK_LSB + 6);

    // stream double errors are delivered with their flag: data in entry 6, side field in entry 7
    first = written[0] - held[0];
    flip(0, first + 6, CODE_W + 5, CODE_W + 40);
    expected[0][6].data_bad = 1'b1;
    compare_mode[0][6]      = COMPARE_NO_DATA;
    flip(0, first + 7, STREAM_TAG_LSB + 1, STREAM_TAG_LSB + 3);
    expected[0][7].tag_bad = 1'b1;
    compare_mode[0][7]     = COMPARE_NO_SIDE;
    ready_pct              = 100;
    wait_empty();
    repeat (4) @(posedge clk);
    for (int b = 0; b < BUFFERS; b++) begin
      $display("buffer %0d: %0d corrected, %0d uncorrectable, %0d single errors delivered", b,
               corrected_count[b], uncorrectable_count[b], output_singles[b]);
      checks++;
      if (corrected_count[b] != ((b == 0) ? 3 : 5) || uncorrectable_count[b] != ((b == 0) ? 2 : 0))
        fail("error counts differ from the injected errors");
      checks++;
      if (output_singles[b] != 0)
        fail($sformatf("%0d corrected words delivered with their error", output_singles[b]));
      checks++;
      if (loss_cycles[b] != 0) fail("loss request without a memory-mapped double error");
    end

    // memory-mapped double errors: the entry waits at the head, the loss request holds until the cut
    stream_quiet = 1'b1;
    for (int round = 0; round < 3; round++) begin
      uncorrectable_count[1] = 0;
      ready_pct              = 0;
      first                  = written[1];
      write_pct              = 100;
      repeat (10) @(posedge clk);
      #3 write_pct = 0;
      repeat (20) @(posedge clk);
      first = written[1] - held[1];
      if (round == 0) begin
        flip(1, first + 3, CODE_W + 5, CODE_W + 40);
        expected[1][3].data_bad = 1'b1;
      end else if (round == 1) begin
        flip(1, first + 3, MS_TAG_LSB + 2, MS_TAG_CHECK_LSB + 5);
        expected[1][3].tag_bad = 1'b1;
      end else begin
        flip(1, first + 3, MS_FLAG_LSB + 9, MS_FLAG_LSB + 30);
        expected[1][3].data_bad = 1'b1;
      end

      // good head with the bad entry behind it
      ready_budget[1] = 2;
      ready_pct       = 100;
      while (ready_budget[1] != 0) @(posedge clk);
      repeat (6) @(posedge clk);
      #1;
      checks++;
      if (!read_valid[1] || !loss[1])
        fail($sformatf("bad entry behind the head: valid %b loss %b", read_valid[1], loss[1]));
      checks++;
      if (expected[1].size() == 0 || expected[1][0].data_bad || expected[1][0].tag_bad
          || !(expected[1][1].data_bad || expected[1][1].tag_bad))
        fail("bad entry is not second in line");

      // bad entry at the head
      ready_budget[1] = -1;
      loss_cycles[1]  = 0;
      repeat (20) @(posedge clk);
      #1;
      checks++;
      if (read_valid[1] || !loss[1] || expected[1].size() == 0
          || !(expected[1][0].data_bad || expected[1][0].tag_bad))
        fail($sformatf("bad entry at the head: valid %b loss %b", read_valid[1], loss[1]));
      checks++;
      if (loss_cycles[1] < 19) fail($sformatf("loss request held %0d cycles", loss_cycles[1]));
      checks++;
      if (uncorrectable_count[1] != 1)
        fail($sformatf("%0d uncorrectable words counted", uncorrectable_count[1]));

      // the cut discards the buffer and rebases the credits, a stream buffer closes its open packet
      @(posedge clk);
      #1 fsm_cut = 1'b1;
      @(posedge clk);
      #1 fsm_cut = 1'b0;
      expected[1].delete();
      compare_mode[1].delete();
      held[1]        = 0;
      freed_model[1] = CREDIT_W'(RX_DEPTH);
      if (!last_eop[0]) begin
        rx_entry_t marker;
        marker               = '0;
        marker.tag.tag.eop   = 1'b1;
        marker.tag.tag.abort = 1'b1;
        marker.tag.check     = ref_check_bits(QWORD_W'(marker.tag.tag));
        expected[0].push_back(marker);
        compare_mode[0].push_back(COMPARE_ALL);
        held[0]++;
        last_eop[0] = 1'b1;
      end
      freed_model[0] = CREDIT_W'(RX_DEPTH - held[0] - 1);
      @(posedge clk);
      #1;
      checks++;
      if (loss[1] || read_valid[1]) fail("loss request or entry left after the cut");
      wait_empty();
    end
    stream_quiet = 1'b0;

    // traffic goes on after the cuts
    write_pct = 60;
    ready_pct = 60;
    repeat (300) @(posedge clk);
    write_pct = 0;
    ready_pct = 100;
    wait_empty();

    $display("%0d upsets of voted registers", upsets);
    if (upsets < 500) fail("too few upsets injected");
    for (int b = 0; b < BUFFERS; b++) begin
      $display("buffer %0d: %0d upsets, %0d mismatch pulses", b, upsets_injected[b],
               mismatch_pulses[b]);
      if (upsets_injected[b] != mismatch_pulses[b]) fail("mismatch pulses differ from the upsets");
    end
    for (int register = 0; register < BUFFERS * 5; register++) begin
      for (int copy = 0; copy < 3; copy++) begin
        if (upset_hits[register][copy] == 0) fail("a register copy was never upset");
      end
    end
    for (int b = 0; b < BUFFERS; b++) begin
      $display("buffer %0d: %0d entries checked", b, checked[b]);
      if (checked[b] < 1000) fail("too few entries checked");
    end
    $display("%0d checks", checks);
    if (checks < 2000) fail("too few checks");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #1000000;
    $error("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_secded;

  import "DPI-C" function int ref_self_check();
  import "DPI-C" function byte unsigned ref_check_bits(input longint unsigned data);
  import "DPI-C" function int ref_decode(
    input longint unsigned data,
    input byte unsigned check,
    output longint unsigned data_out
  );

  localparam int unsigned RANDOM_WORDS = 300;
  localparam int unsigned EXHAUSTIVE_WORDS = 4;
  localparam int unsigned RANDOM_DOUBLES = 4000;
  localparam int unsigned RANDOM_TRIPLES = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;

  typedef enum int {
    CLEAN = 0,
    CORRECTED = 1,
    UNCORRECTABLE = 2
  } outcome_e;

  logic               clk = 1'b0;
  logic        [63:0] enc_data;
  logic        [71:0] enc_code;
  logic        [71:0] dec_code;
  logic        [63:0] dec_data;
  logic               dec_single;
  logic               dec_double;
  logic        [71:0] fix_code;
  logic        [63:0] fix_data;
  logic               fix_single;
  logic               fix_double;

  int unsigned        checks;
  int unsigned        errors;
  int unsigned        count_single;
  int unsigned        count_double;

  ptd_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  ptd_secded_dec u_dec (
      .code  (dec_code),
      .data  (dec_data),
      .single(dec_single),
      .double(dec_double)
  );

  ptd_secded_fix u_fix (
      .code  (dec_code),
      .fixed (fix_code),
      .data  (fix_data),
      .single(fix_single),
      .double(fix_double)
  );

  always #5 clk = ~clk;

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $error("%s", text);
  endtask

  function automatic logic [63:0] random_data();
    return {$urandom, $urandom};
  endfunction

  // encode with the design, check against the reference
  task automatic encode(input logic [63:0] data, output logic [71:0] code);
    enc_data = data;
    #1 code = enc_code;
    checks++;
    if (code[63:0] !== data || code[71:64] !== ref_check_bits(data)) begin
      fail($sformatf(
           "encode %016x: check %02x, reference %02x", data, code[71:64], ref_check_bits(data)));
    end
  endtask

  // decode a corrupted word against a given or reference outcome
  task automatic decode(input logic [71:0] code, input logic [71:0] flips, input outcome_e expected,
                        input bit use_reference);
    longint unsigned ref_data;
    outcome_e        ref_outcome;
    outcome_e        outcome;

    dec_code = code ^ flips;
    #1;
    ref_outcome = outcome_e'(ref_decode(dec_code[63:0], dec_code[71:64], ref_data));
    outcome = dec_double ? UNCORRECTABLE : dec_single ? CORRECTED : CLEAN;
    if (use_reference) expected = ref_outcome;
    checks++;

    if (dec_single && dec_double) fail("single and double both set");
    if ({fix_data, fix_single, fix_double} !== {dec_data, dec_single, dec_double}) begin
      fail("the correcting decoder differs from the plain decoder");
    end
    if (outcome != expected || ref_outcome != expected) begin
      fail($sformatf(
           "code %018x flips %018x: outcome %s, reference %s, expected %s",
           code,
           flips,
           outcome.name(),
           ref_outcome.name(),
           expected.name()
           ));
    end
    if (expected != UNCORRECTABLE) begin
      if (dec_data !== code[63:0] && !use_reference) fail("data not restored");
      if (fix_code !== code && !use_reference) fail("code word not restored");
      if (dec_data !== ref_data) begin
        fail($sformatf(
             "code %018x flips %018x: data %016x, reference %016x", code, flips, dec_data, ref_data
             ));
      end
    end
    if (outcome == CORRECTED) count_single++;
    if (outcome == UNCORRECTABLE) count_double++;
  endtask

  task automatic check_word(input logic [63:0] data, input bit exhaustive);
    logic [71:0] code;

    encode(data, code);
    decode(code, '0, CLEAN, 1'b0);
    for (int i = 0; i < 72; i++) begin
      decode(code, 72'(1) << i, CORRECTED, 1'b0);
    end
    if (exhaustive) begin
      for (int i = 0; i < 72; i++) begin
        for (int k = i + 1; k < 72; k++) begin
          decode(code, (72'(1) << i) | (72'(1) << k), UNCORRECTABLE, 1'b0);
        end
      end
    end
  endtask

  function automatic logic [71:0] random_flips(input int unsigned bits);
    logic [71:0] flips;
    int unsigned position;
    flips = '0;
    while ($countones(
        flips
    ) < bits) begin
      position = $urandom_range(71);
      flips[position] = 1'b1;
    end
    return flips;
  endfunction

  initial begin
    int unsigned seed;
    logic [71:0] code;
    logic [63:0] data;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;

    if (ref_self_check() != 0) fail($sformatf("reference matrix invalid (%0d)", ref_self_check()));

    // the all-zero word is a code word
    encode('0, code);
    if (code !== '0) fail("zero data does not encode to zero");

    // fixed patterns, every single error, all double errors
    check_word('0, 1'b1);
    check_word('1, 1'b1);
    for (int e = 0; e < EXHAUSTIVE_WORDS - 2; e++) check_word(random_data(), 1'b1);
    for (int b = 0; b < 64; b++) check_word(64'(1) << b, 1'b0);

    // random words, every single error
    for (int w = 0; w < RANDOM_WORDS; w++) check_word(random_data(), 1'b0);

    // random double errors
    for (int n = 0; n < RANDOM_DOUBLES; n++) begin
      encode(random_data(), code);
      decode(code, random_flips(2), UNCORRECTABLE, 1'b0);
    end

    // triple errors, design and reference must agree
    for (int n = 0; n < RANDOM_TRIPLES; n++) begin
      encode(random_data(), code);
      decode(code, random_flips(3), CLEAN, 1'b1);
    end

    $display("%0d checks, %0d errors, %0d corrected, %0d uncorrectable", checks, errors,
             count_single, count_double);
    if (errors == 0 && count_single >= 72 * RANDOM_WORDS &&
        count_double >= RANDOM_DOUBLES + EXHAUSTIVE_WORDS * 2556) begin
      $display("TEST PASSED");
    end else begin
      $error("secded mismatches or too few checks");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

module tb_crc32;

  import "DPI-C" function void crc_ref_reset();
  import "DPI-C" function void crc_ref_byte(input byte unsigned value);
  import "DPI-C" function int unsigned crc_ref_value();

  localparam int unsigned VECTORS = 12000;
  localparam int unsigned MAX_BYTES = 400;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;

  // one instance per step width
  logic [31:0] beat_crc_in;
  logic [255:0] beat_data;
  logic [31:0] beat_crc_out;
  logic [31:0] last_crc_in;
  logic [223:0] last_data;
  logic [31:0] last_crc_out;
  logic [31:0] qword_crc_in;
  logic [63:0] qword_data;
  logic [31:0] qword_crc_out;
  logic [31:0] byte_crc_in;
  logic [7:0] byte_data;
  logic [31:0] byte_crc_out;

  ptd_crc32 #(
      .DATA_W(256)
  ) u_beat (
      .crc_in (beat_crc_in),
      .data   (beat_data),
      .crc_out(beat_crc_out)
  );

  ptd_crc32 #(
      .DATA_W(224)
  ) u_last (
      .crc_in (last_crc_in),
      .data   (last_data),
      .crc_out(last_crc_out)
  );

  ptd_crc32 #(
      .DATA_W(64)
  ) u_qword (
      .crc_in (qword_crc_in),
      .data   (qword_data),
      .crc_out(qword_crc_out)
  );

  ptd_crc32 #(
      .DATA_W(8)
  ) u_byte (
      .crc_in (byte_crc_in),
      .data   (byte_data),
      .crc_out(byte_crc_out)
  );

  byte unsigned message[];
  int unsigned  checks;
  int unsigned  errors;
  int unsigned  steps  [4 ];

  always #5 clk = ~clk;

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  // feed message[pos +: nbytes] through the instance of that width
  task automatic step(input int unsigned pos, input int unsigned nbytes, inout logic [31:0] state);
    case (nbytes)
      32: begin
        for (int k = 0; k < 32; k++) beat_data[8*k+:8] = message[pos+k];
        beat_crc_in = state;
        #1 state = beat_crc_out;
        steps[0]++;
      end
      28: begin
        for (int k = 0; k < 28; k++) last_data[8*k+:8] = message[pos+k];
        last_crc_in = state;
        #1 state = last_crc_out;
        steps[1]++;
      end
      8: begin
        for (int k = 0; k < 8; k++) qword_data[8*k+:8] = message[pos+k];
        qword_crc_in = state;
        #1 state = qword_crc_out;
        steps[2]++;
      end
      default: begin
        byte_data   = message[pos];
        byte_crc_in = state;
        #1 state = byte_crc_out;
        steps[3]++;
      end
    endcase
  endtask

  task automatic check_message(input string what);
    logic [31:0] state;
    int unsigned pos;
    int unsigned rest;
    int unsigned nbytes;
    logic [31:0] expected;

    crc_ref_reset();
    foreach (message[k]) crc_ref_byte(message[k]);
    expected = crc_ref_value();

    // random mix of step widths over the message
    state = 32'hFFFF_FFFF;
    pos = 0;
    while (pos < message.size()) begin
      rest = message.size() - pos;
      case ($urandom_range(
          3
      ))
        0: nbytes = (rest >= 32) ? 32 : (rest >= 28) ? 28 : (rest >= 8) ? 8 : 1;
        1: nbytes = (rest >= 28) ? 28 : (rest >= 8) ? 8 : 1;
        2: nbytes = (rest >= 8) ? 8 : 1;
        default: nbytes = (rest >= 32) ? 32 : 1;
      endcase
      step(pos, nbytes, state);
      pos += nbytes;
    end

    checks++;
    if (~state !== expected) begin
      errors++;
      if (errors <= 10) begin
        $error("%s of %0d bytes: crc %08x, reference %08x", what, message.size(), ~state, expected);
      end
    end
  endtask

  // flit form, three beats and the 28 bytes before the crc
  task automatic check_flit();
    logic [31:0] state;
    logic [31:0] expected;

    crc_ref_reset();
    foreach (message[k]) crc_ref_byte(message[k]);
    expected = crc_ref_value();

    state = 32'hFFFF_FFFF;
    for (int b = 0; b < 3; b++) step(32 * b, 32, state);
    step(96, 28, state);

    checks++;
    if (~state !== expected) begin
      errors++;
      if (errors <= 10) $error("flit: crc %08x, reference %08x", ~state, expected);
    end
  endtask

  initial begin
    int unsigned        seed;
    string              check_text;
    logic        [31:0] state;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;

    // known answer for "123456789"
    check_text = "123456789";
    message = new[9];
    foreach (message[k]) message[k] = check_text[k];
    state = 32'hFFFF_FFFF;
    for (int k = 0; k < 9; k++) step(k, 1, state);
    checks++;
    if (~state !== 32'hCBF4_3926) begin
      errors++;
      $error("known answer: crc %08x, expected cbf43926", ~state);
    end
    check_message("known answer");

    // random messages and flits
    for (int v = 0; v < VECTORS; v++) begin
      if (v % 4 == 0) begin
        message = new[124];
        foreach (message[k]) message[k] = 8'($urandom);
        check_flit();
      end else begin
        message = new[$urandom_range(MAX_BYTES)];
        foreach (message[k]) message[k] = 8'($urandom);
        check_message("message");
      end
    end

    $display("%0d checks, %0d errors, steps 256/224/64/8 bits: %0d/%0d/%0d/%0d", checks, errors,
             steps[0], steps[1], steps[2], steps[3]);
    if (errors == 0 && checks >= VECTORS && steps[0] > 0 && steps[1] > 0 && steps[2] > 0 &&
        steps[3] > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("crc32 mismatches or too few checks");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

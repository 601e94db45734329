`include "tb_upset.svh"

module tb_regs;
  import ptd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 200_000;
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam logic [31:0] ERR_MASK = 32'((1 << NUM_ERR) - 1);
  localparam int unsigned UPSET_TARGETS = 10;

  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_COUNT
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     address;
    access_e access;
    logic [31:0]     reset_value;
    logic [31:0]     mask;
  } reg_spec_t;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           psel_ms = 1'b0;
  logic                           psel_s4 = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic        [  APB_ADDR_W-1:0] paddr = '0;
  logic        [  APB_DATA_W-1:0] pwdata = '0;
  logic        [APB_DATA_W/8-1:0] pstrb = '0;
  logic        [  APB_DATA_W-1:0] prdata_ms;
  logic        [  APB_DATA_W-1:0] prdata_s4;
  logic                           pready_ms;
  logic                           pready_s4;
  logic                           pslverr_ms;
  logic                           pslverr_s4;

  logic                           reg_enable;
  logic                           reg_retrain;
  logic                           reg_scrub_en;
  logic        [     TIMER_W-1:0] reg_watchdog;
  logic        [     TIMER_W-1:0] reg_nak_timeout;
  logic        [     TIMER_W-1:0] reg_replay_timeout;
  logic        [   SEG_LEN_W-1:0] reg_max_seg;
  link_state_e                    fsm_state = LINK_DISABLED;
  logic                           fsm_session = 1'b0;
  logic        [   PHY_LANES-1:0] fsm_tx_mask = '0;
  logic        [   PHY_LANES-1:0] fsm_rx_mask = '0;
  logic        [   ATTEMPT_W-1:0] fsm_attempt = '0;
  logic        [NUM_COUNTERS-1:0] ev_count = '0;
  logic        [     NUM_ERR-1:0] ev_err = '0;
  logic                           irq_ms;
  logic                           irq_s4;

  // lockstep copy of the ms instance, never upset
  logic        [  APB_DATA_W-1:0] prdata_ref;
  logic                           pready_ref;
  logic                           pslverr_ref;
  logic                           ref_enable;
  logic                           ref_retrain;
  logic                           ref_scrub_en;
  logic        [     TIMER_W-1:0] ref_watchdog;
  logic        [     TIMER_W-1:0] ref_nak_timeout;
  logic        [     TIMER_W-1:0] ref_replay_timeout;
  logic        [   SEG_LEN_W-1:0] ref_max_seg;
  logic                           irq_ref;
  logic        [NUM_COUNTERS-1:0] ev_count_ref;
  logic        [     NUM_ERR-1:0] ev_err_ref;
  logic                           upset_now = 1'b0;

  ptd_regs #(
      .BUILD_S4(1'b0)
  ) u_ms (
      .clk               (clk),
      .rst_n             ({4{rst_n}}),
      .apb_psel          (psel_ms),
      .apb_penable       (penable),
      .apb_pwrite        (pwrite),
      .apb_paddr         (paddr),
      .apb_pwdata        (pwdata),
      .apb_pstrb         (pstrb),
      .apb_prdata        (prdata_ms),
      .apb_pready        (pready_ms),
      .apb_pslverr       (pslverr_ms),
      .reg_enable        (reg_enable),
      .reg_retrain       (reg_retrain),
      .reg_scrub_en      (reg_scrub_en),
      .reg_watchdog      (reg_watchdog),
      .reg_nak_timeout   (reg_nak_timeout),
      .reg_replay_timeout(reg_replay_timeout),
      .reg_max_seg       (reg_max_seg),
      .fsm_reg_state     (fsm_state),
      .fsm_reg_session   (fsm_session),
      .fsm_reg_tx_mask   (fsm_tx_mask),
      .fsm_reg_rx_mask   (fsm_rx_mask),
      .fsm_reg_attempt   (fsm_attempt),
      .ev_reg_count      (ev_count),
      .ev_reg_err        (ev_err),
      .irq               (irq_ms)
  );

  // second build, only its identification and its own apb select differ
  ptd_regs #(
      .BUILD_S4(1'b1)
  ) u_s4 (
      .clk               (clk),
      .rst_n             ({4{rst_n}}),
      .apb_psel          (psel_s4),
      .apb_penable       (penable),
      .apb_pwrite        (pwrite),
      .apb_paddr         (paddr),
      .apb_pwdata        (pwdata),
      .apb_pstrb         (pstrb),
      .apb_prdata        (prdata_s4),
      .apb_pready        (pready_s4),
      .apb_pslverr       (pslverr_s4),
      .reg_enable        (),
      .reg_retrain       (),
      .reg_scrub_en      (),
      .reg_watchdog      (),
      .reg_nak_timeout   (),
      .reg_replay_timeout(),
      .reg_max_seg       (),
      .fsm_reg_state     (fsm_state),
      .fsm_reg_session   (fsm_session),
      .fsm_reg_tx_mask   (fsm_tx_mask),
      .fsm_reg_rx_mask   (fsm_rx_mask),
      .fsm_reg_attempt   (fsm_attempt),
      .ev_reg_count      ('0),
      .ev_reg_err        ('0),
      .irq               (irq_s4)
  );

  // the reference sees each upset as an outside upset event of the same cycle
  assign ev_count_ref = ev_count | (NUM_COUNTERS'(upset_now) << CNT_UPSET);
  assign ev_err_ref   = ev_err | (NUM_ERR'(upset_now) << ERR_UPSET);

  ptd_regs #(
      .BUILD_S4(1'b0)
  ) u_ref (
      .clk               (clk),
      .rst_n             ({4{rst_n}}),
      .apb_psel          (psel_ms),
      .apb_penable       (penable),
      .apb_pwrite        (pwrite),
      .apb_paddr         (paddr),
      .apb_pwdata        (pwdata),
      .apb_pstrb         (pstrb),
      .apb_prdata        (prdata_ref),
      .apb_pready        (pready_ref),
      .apb_pslverr       (pslverr_ref),
      .reg_enable        (ref_enable),
      .reg_retrain       (ref_retrain),
      .reg_scrub_en      (ref_scrub_en),
      .reg_watchdog      (ref_watchdog),
      .reg_nak_timeout   (ref_nak_timeout),
      .reg_replay_timeout(ref_replay_timeout),
      .reg_max_seg       (ref_max_seg),
      .fsm_reg_state     (fsm_state),
      .fsm_reg_session   (fsm_session),
      .fsm_reg_tx_mask   (fsm_tx_mask),
      .fsm_reg_rx_mask   (fsm_rx_mask),
      .fsm_reg_attempt   (fsm_attempt),
      .ev_reg_count      (ev_count_ref),
      .ev_reg_err        (ev_err_ref),
      .irq               (irq_ref)
  );

  always #5 clk = ~clk;

  // register model
  reg_spec_t                         spec             [            $];
  logic        [               31:0] model_value      [logic           [11:0]];
  logic        [               31:0] model_count      [ NUM_COUNTERS];
  logic        [               31:0] model_err;
  logic        [               31:0] model_int_enable;
  int                                errors;
  int                                checks;
  int                                cycles;
  int                                retrain_pulses;
  int unsigned                       seed;
  logic        [`TB_UPSET_MAX_W-1:0] tb_upset_word;
  bit                                upset_run;
  bit                                event_run;
  int                                upsets;
  int                                upset_hits       [UPSET_TARGETS];
  int                                copy_hits        [            3];
  int                                lockstep_checks;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endtask

  task automatic add_reg(string name, logic [11:0] address, access_e access,
                         logic [31:0] reset_value, logic [31:0] mask);
    reg_spec_t entry;
    entry.name        = name;
    entry.address     = address;
    entry.access      = access;
    entry.reset_value = reset_value;
    entry.mask        = mask;
    spec.push_back(entry);
  endtask

  task automatic build_map();
    add_reg("ID", 12'h000, ACCESS_RO, 32'h5054_4432, '0);
    add_reg("VERSION", 12'h004, ACCESS_RO, 32'h0000_0001, '0);
    add_reg("CTRL", 12'h008, ACCESS_RW, 32'h0000_0005, 32'h0000_0005);
    add_reg("WATCHDOG", 12'h00C, ACCESS_RW, 32'd1024, 32'h0000_FFFF);
    add_reg("NAK_TIMEOUT", 12'h010, ACCESS_RW, 32'd256, 32'h0000_FFFF);
    add_reg("REPLAY_TIMEOUT", 12'h014, ACCESS_RW, 32'd384, 32'h0000_FFFF);
    add_reg("MAX_SEGMENT", 12'h018, ACCESS_RW, 32'd8, 32'h0000_000F);
    add_reg("STATUS", 12'h020, ACCESS_RO, 32'h0, '0);
    add_reg("TX_LANES", 12'h024, ACCESS_RO, 32'h0, '0);
    add_reg("RX_LANES", 12'h028, ACCESS_RO, 32'h0, '0);
    add_reg("ERR_STATUS", 12'h030, ACCESS_W1C, 32'h0, ERR_MASK);
    add_reg("INT_ENABLE", 12'h034, ACCESS_RW, 32'h0, ERR_MASK);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      add_reg($sformatf("COUNT%0d", i), 12'h100 + 12'(4 * i), ACCESS_COUNT, 32'h0, '0);
    end
  endtask

  function automatic logic [31:0] status_value();
    return {20'h0, fsm_attempt, 3'b000, fsm_session, 4'(fsm_state)};
  endfunction

  // expected read of a mapped address
  function automatic logic [31:0] expected(reg_spec_t entry);
    case (entry.name)
      "STATUS": return status_value();
      "TX_LANES": return 32'(fsm_tx_mask);
      "RX_LANES": return 32'(fsm_rx_mask);
      "ERR_STATUS": return model_err;
      "INT_ENABLE": return model_int_enable;
      default: begin
        if (entry.access == ACCESS_COUNT) return model_count[(entry.address-12'h100)>>2];
        if (entry.access == ACCESS_RW) return model_value[entry.address];
        return entry.reset_value;
      end
    endcase
  endfunction

  function automatic logic [31:0] lane_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[b*8+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // model of one write
  function automatic void model_write(reg_spec_t entry, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] lanes = lane_mask(strobe);
    case (entry.access)
      ACCESS_RW: begin
        if (entry.name == "INT_ENABLE") begin
          model_int_enable = ((model_int_enable & ~lanes) | (data & lanes)) & entry.mask;
        end else begin
          model_value[entry.address] = ((model_value[entry.address] & ~lanes) | (data & lanes)) &
              entry.mask;
        end
      end
      ACCESS_W1C: model_err = model_err & ~(data & lanes & entry.mask);
      ACCESS_COUNT: model_count[(entry.address-12'h100)>>2] = '0;
      default: ;
    endcase
  endfunction

  // apb transfer, setup then access, ends at the edge that sees PREADY
  task automatic apb(bit s4, bit write, logic [11:0] address, logic [31:0] data, logic [3:0] strobe,
                     output logic [31:0] read_data, output logic error);
    @(posedge clk);
    #1;
    psel_ms = !s4;
    psel_s4 = s4;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? data : 32'hDEAD_BEEF;
    pstrb   = write ? strobe : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (s4 ? pready_s4 : pready_ms) break;
    end
    read_data = s4 ? prdata_s4 : prdata_ms;
    error = s4 ? pslverr_s4 : pslverr_ms;
    #1;
    psel_ms = 1'b0;
    psel_s4 = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_check(reg_spec_t entry, string phase);
    logic [31:0] data;
    logic        error;
    apb(1'b0, 1'b0, entry.address, '0, '0, data, error);
    check(!error && data === expected(entry), $sformatf(
          "%s: %s read %h error %b, expected %h", phase, entry.name, data, error, expected(entry)));
  endtask

  task automatic read_all(string phase);
    foreach (spec[i]) read_check(spec[i], phase);
  endtask

  task automatic write_reg(reg_spec_t entry, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] unused;
    logic        error;
    apb(1'b0, 1'b1, entry.address, data, strobe, unused, error);
    check(!error, $sformatf("%s: write error", entry.name));
    model_write(entry, data, strobe);
  endtask

  function automatic reg_spec_t find(string name);
    foreach (spec[i]) if (spec[i].name == name) return spec[i];
    $fatal(1, "no register %s", name);
  endfunction

  task automatic check_outputs(string phase);
    logic [3:0] segment = model_value[12'h018][3:0];
    logic [3:0] clamped = (segment == 0) ? 4'd1 : (segment > 8) ? 4'd8 : segment;
    check(
        reg_enable === model_value[12'h008][0] && reg_scrub_en === model_value[12'h008][2] &&
              reg_watchdog === model_value[12'h00C][15:0] &&
              reg_nak_timeout === model_value[12'h010][15:0] &&
              reg_replay_timeout === model_value[12'h014][15:0] && reg_max_seg === clamped,
        $sformatf(
        "%s: control outputs %b %b %h %h %h %0d",
        phase,
        reg_enable,
        reg_scrub_en,
        reg_watchdog,
        reg_nak_timeout,
        reg_replay_timeout,
        reg_max_seg
        ));
  endtask

  // one-cycle events, counted by the model at the same edge
  task automatic pulse(logic [NUM_COUNTERS-1:0] counts, logic [NUM_ERR-1:0] errs);
    @(posedge clk);
    #1;
    ev_count = counts;
    ev_err   = errs;
    @(posedge clk);
    #1;
    ev_count = '0;
    ev_err   = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (counts[i] && model_count[i] != COUNT_MAX) model_count[i]++;
    end
    model_err |= 32'(errs);
  endtask

  task automatic check_irq(string phase);
    repeat (2) @(posedge clk);
    #1;
    check(irq_ms === |(model_err & model_int_enable), $sformatf(
          "%s: irq %b, status %h enable %h", phase, irq_ms, model_err, model_int_enable));
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n && reg_retrain) retrain_pulses <= retrain_pulses + 1;
    if (cycles > CYCLE_LIMIT) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  // lockstep compare, mid-cycle while an upset copy is held
  always @(negedge clk) begin
    if (rst_n) begin
      lockstep_checks++;
      if (prdata_ms !== prdata_ref || pready_ms !== pready_ref || pslverr_ms !== pslverr_ref ||
          reg_enable !== ref_enable || reg_retrain !== ref_retrain ||
          reg_scrub_en !== ref_scrub_en || reg_watchdog !== ref_watchdog ||
          reg_nak_timeout !== ref_nak_timeout || reg_replay_timeout !== ref_replay_timeout ||
          reg_max_seg !== ref_max_seg || irq_ms !== irq_ref) begin
        fail($sformatf(
             "lockstep: prdata %h/%h pready %b/%b pslverr %b/%b irq %b/%b at %h",
             prdata_ms,
             prdata_ref,
             pready_ms,
             pready_ref,
             pslverr_ms,
             pslverr_ref,
             irq_ms,
             irq_ref,
             paddr
             ));
      end
    end
  end

  // one upset at most per cycle, in a random copy of a random voted register
  always @(posedge clk) begin
    #1 upset_now = 1'b0;
    if (upset_run && $urandom_range(0, 2) == 0) begin
      int target;
      int copy;
      int position;
      target   = $urandom_range(0, UPSET_TARGETS - 1);
      copy     = $urandom_range(0, 2);
      position = $urandom_range(0, 31);
      #1;
      case (target)
        0: `TB_UPSET(u_ms.u_ready_reg, copy, position)
        1: `TB_UPSET(u_ms.u_ctrl_reg, copy, position)
        2: `TB_UPSET(u_ms.u_retrain_reg, copy, position)
        3: `TB_UPSET(u_ms.u_watchdog_reg, copy, position)
        4: `TB_UPSET(u_ms.u_nak_timeout_reg, copy, position)
        5: `TB_UPSET(u_ms.u_replay_timeout_reg, copy, position)
        6: `TB_UPSET(u_ms.u_max_segment_reg, copy, position)
        7: `TB_UPSET(u_ms.u_int_enable_reg, copy, position)
        8: `TB_UPSET(u_ms.u_err_status_reg, copy, position)
        default: `TB_UPSET(u_ms.u_irq_reg, copy, position)
      endcase
      upset_now = 1'b1;
      upsets++;
      upset_hits[target]++;
      copy_hits[copy]++;
    end
  end

  // random events beside the upsets, never the upset counter or bit
  always @(posedge clk) begin
    if (event_run) begin
      #1;
      ev_count = ($urandom_range(0, 3) == 0) ? NUM_COUNTERS'($urandom) : '0;
      ev_err = ($urandom_range(0, 7) == 0) ? NUM_ERR'($urandom) : '0;
      ev_count[CNT_UPSET] = 1'b0;
      ev_err[ERR_UPSET] = 1'b0;
    end
  end

  initial begin
    logic [31:0] data;
    logic        error;
    logic [11:0] unmapped[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycles = 0;
    retrain_pulses = 0;
    upsets = 0;
    lockstep_checks = 0;
    upset_run = 1'b0;
    event_run = 1'b0;
    upset_hits = '{default: 0};
    copy_hits = '{default: 0};
    model_err = '0;
    model_int_enable = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) model_count[i] = '0;
    build_map();
    foreach (spec[i]) model_value[spec[i].address] = spec[i].reset_value;

    // pready low in reset
    repeat (3) @(posedge clk);
    check(pready_ms === 1'b0 && pready_s4 === 1'b0, "PREADY high in reset");
    #1 rst_n = 1'b1;

    // reset values and outputs
    read_all("reset");
    check_outputs("reset");
    apb(1'b1, 1'b0, 12'h004, '0, '0, data, error);
    check(!error && data === 32'h0000_0101, $sformatf("S4 VERSION %h", data));
    apb(1'b1, 1'b0, 12'h000, '0, '0, data, error);
    check(!error && data === 32'h5054_4432, $sformatf("S4 ID %h", data));

    // status inputs
    for (int round = 0; round < 8; round++) begin
      fsm_state   = link_state_e'($urandom_range(0, 8));
      fsm_session = 1'($urandom);
      fsm_tx_mask = 18'($urandom);
      fsm_rx_mask = 18'($urandom);
      fsm_attempt = 4'($urandom);
      read_check(find("STATUS"), "status");
      read_check(find("TX_LANES"), "status");
      read_check(find("RX_LANES"), "status");
    end

    // every rw register, full and partial strobes
    for (int round = 0; round < 12; round++) begin
      foreach (spec[i]) begin
        if (spec[i].access == ACCESS_RW && spec[i].name != "CTRL") begin
          write_reg(spec[i], $urandom, (round < 4) ? 4'hF : 4'($urandom));
          read_check(spec[i], "rw");
          check_outputs("rw");
        end
      end
    end

    // read-only registers ignore writes
    foreach (spec[i]) begin
      if (spec[i].access == ACCESS_RO) begin
        apb(1'b0, 1'b1, spec[i].address, 32'hFFFF_FFFF, 4'hF, data, error);
        check(!error, $sformatf("%s: write error", spec[i].name));
      end
    end
    read_all("read-only writes");

    // max segment clamp
    for (int value = 0; value < 16; value++) begin
      write_reg(find("MAX_SEGMENT"), 32'(value), 4'h1);
      read_check(find("MAX_SEGMENT"), "max segment");
      check_outputs("max segment");
    end

    // ctrl and the retrain pulse
    write_reg(find("CTRL"), 32'h0, 4'h1);
    check_outputs("ctrl off");
    write_reg(find("CTRL"), 32'h7, 4'h1);
    check_outputs("ctrl on");
    read_check(find("CTRL"), "ctrl");
    write_reg(find("CTRL"), 32'h2, 4'h2);
    write_reg(find("CTRL"), 32'h7, 4'h1);
    check_outputs("retrain");
    read_check(find("CTRL"), "retrain");
    write_reg(find("CTRL"), 32'h3, 4'h1);
    check_outputs("retrain");
    read_check(find("CTRL"), "retrain");
    check(retrain_pulses == 3, $sformatf("retrain pulses %0d, expected 3", retrain_pulses));
    write_reg(find("CTRL"), 32'h5, 4'hF);

    // unmapped addresses
    unmapped = '{
        12'h01C,
        12'h02C,
        12'h038,
        12'h0FC,
        12'h100 + 12'(4 * NUM_COUNTERS),
        12'h104 + 12'(4 * NUM_COUNTERS),
        12'h200,
        12'hFFC,
        12'h001,
        12'h00A,
        12'h102,
        12'h103
    };
    foreach (unmapped[i]) begin
      apb(1'b0, 1'b0, unmapped[i], '0, '0, data, error);
      check(error === 1'b1 && data === '0, $sformatf(
            "read of %h: error %b data %h", unmapped[i], error, data));
      apb(1'b0, 1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, data, error);
      check(error === 1'b1, $sformatf("write of %h: no error", unmapped[i]));
    end
    read_all("after unmapped writes");

    // sticky status, write one to clear, per byte lane
    pulse('0, '1);
    read_check(find("ERR_STATUS"), "w1c set");
    write_reg(find("ERR_STATUS"), 32'h0000_0105, 4'hF);
    read_check(find("ERR_STATUS"), "w1c clear");
    write_reg(find("ERR_STATUS"), 32'h0000_0300, 4'h1);
    read_check(find("ERR_STATUS"), "w1c strobe");
    write_reg(find("ERR_STATUS"), 32'h0000_0300, 4'h2);
    read_check(find("ERR_STATUS"), "w1c strobe");
    for (int round = 0; round < 20; round++) begin
      pulse('0, NUM_ERR'($urandom));
      write_reg(find("ERR_STATUS"), $urandom, 4'($urandom));
      read_check(find("ERR_STATUS"), "w1c random");
    end

    // interrupt
    write_reg(find("ERR_STATUS"), 32'hFFFF_FFFF, 4'hF);
    write_reg(find("INT_ENABLE"), 32'h0, 4'hF);
    check_irq("irq clear");
    pulse('0, NUM_ERR'(1 << ERR_KEEP));
    check_irq("irq disabled");
    write_reg(find("INT_ENABLE"), 32'h0000_0040, 4'hF);
    check_irq("irq enabled");
    write_reg(find("ERR_STATUS"), 32'h0000_0040, 4'hF);
    check_irq("irq cleared");
    for (int round = 0; round < 20; round++) begin
      write_reg(find("INT_ENABLE"), $urandom, 4'hF);
      pulse('0, NUM_ERR'($urandom));
      check_irq("irq random");
      write_reg(find("ERR_STATUS"), $urandom, 4'hF);
      check_irq("irq random");
    end

    // counters
    for (int round = 0; round < 200; round++) begin
      pulse(NUM_COUNTERS'($urandom), '0);
    end
    read_all("counters");
    for (int i = 0; i < NUM_COUNTERS; i += 3) begin
      write_reg(spec[12+i], $urandom, 4'($urandom));
    end
    read_all("counter clear");

    // saturation
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      u_ms.count_q[i]  = COUNT_MAX - 32'(i % 4);
      u_ref.count_q[i] = COUNT_MAX - 32'(i % 4);
      model_count[i]   = COUNT_MAX - 32'(i % 4);
    end
    for (int round = 0; round < 6; round++) pulse('1, '0);
    read_all("saturation");
    foreach (spec[i]) if (spec[i].access == ACCESS_COUNT) write_reg(spec[i], '0, 4'h0);
    read_all("clear after saturation");

    // a clear and an event in one cycle leave one count
    pulse(NUM_COUNTERS'(1) << 3, '0);
    @(posedge clk);
    #1;
    psel_ms = 1'b1;
    pwrite  = 1'b1;
    paddr   = 12'h10C;
    pwdata  = '0;
    pstrb   = 4'hF;
    @(posedge clk);
    #1;
    penable  = 1'b1;
    ev_count = NUM_COUNTERS'(1) << 3;
    @(posedge clk);
    #1;
    psel_ms = 1'b0;
    penable = 1'b0;
    ev_count = '0;
    model_count[3] = 1;
    read_check(spec[15], "clear with event");

    // upsets under apb traffic and events
    write_reg(find("ERR_STATUS"), 32'hFFFF_FFFF, 4'hF);
    write_reg(spec[12+CNT_UPSET], '0, 4'hF);
    upsets = 0;
    event_run = 1'b1;
    upset_run = 1'b1;
    for (int round = 0; round < 2000; round++) begin
      reg_spec_t entry;
      logic [31:0] value;
      bit write;
      entry = spec[$urandom_range(0, spec.size()-1)];
      value = $urandom;
      write = $urandom_range(0, 1);
      if (entry.address == 12'h100 + 12'(4 * CNT_UPSET)) write = 1'b0;
      apb(1'b0, write, entry.address, value, 4'($urandom), data, error);
    end
    write_reg(find("ERR_STATUS"), 32'hFFFF_FFFF, 4'hF);
    repeat (20) @(posedge clk);
    upset_run = 1'b0;
    event_run = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    ev_count = '0;
    ev_err   = '0;
    repeat (2) @(posedge clk);
    apb(1'b0, 1'b0, 12'h100 + 12'(4 * CNT_UPSET), '0, '0, data, error);
    check(!error && data == 32'(upsets), $sformatf("upset count %0d, %0d upsets", data, upsets));
    apb(1'b0, 1'b0, 12'h030, '0, '0, data, error);
    check(!error && data[ERR_UPSET], $sformatf("upset bit not set, status %h", data));
    write_reg(find("ERR_STATUS"), 32'hFFFF_FFFF, 4'hF);
    check(upsets > 1000, $sformatf("only %0d upsets", upsets));
    for (int i = 0; i < UPSET_TARGETS; i++) begin
      check(upset_hits[i] > 0, $sformatf("voted register %0d never upset", i));
    end
    for (int i = 0; i < 3; i++) begin
      check(copy_hits[i] > 0, $sformatf("copy %0d never upset", i));
    end
    check(lockstep_checks > 5000, $sformatf("only %0d lockstep checks", lockstep_checks));
    $display("%0d upsets, %0d lockstep cycles", upsets, lockstep_checks);

    if (checks < 300) fail($sformatf("only %0d checks", checks));
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

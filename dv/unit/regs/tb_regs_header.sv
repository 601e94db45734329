module tb_regs_header;
  import ptd_pkg::*;

  import "DPI-C" function int ptd_header_value(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int ptd_header_count();

  int errors = 0;
  int checks = 0;

  task automatic compare(string name, longint unsigned expected);
    int unsigned value;
    checks++;
    if (ptd_header_value(name, value) == 0) begin
      errors++;
      $error("header lacks %s", name);
    end else if (64'(value) != expected) begin
      errors++;
      $error("header %s = 0x%0h, package gives 0x%0h", name, value, expected);
    end
  endtask

  initial begin
    compare("REG_ID", REG_ID);
    compare("REG_VERSION", REG_VERSION);
    compare("REG_CTRL", REG_CTRL);
    compare("REG_WATCHDOG", REG_WATCHDOG);
    compare("REG_NAK_TIMEOUT", REG_NAK_TIMEOUT);
    compare("REG_REPLAY_TIMEOUT", REG_REPLAY_TIMEOUT);
    compare("REG_MAX_SEGMENT", REG_MAX_SEGMENT);
    compare("REG_STATUS", REG_STATUS);
    compare("REG_TX_LANES", REG_TX_LANES);
    compare("REG_RX_LANES", REG_RX_LANES);
    compare("REG_ERR_STATUS", REG_ERR_STATUS);
    compare("REG_INT_ENABLE", REG_INT_ENABLE);
    compare("REG_COUNT_BASE", REG_COUNT_BASE);
    compare("REG_COUNT_LAST", REG_COUNT_BASE + 4 * (NUM_COUNTERS - 1));
    compare("ID_VALUE", ID_VALUE);
    compare("VERSION_VALUE", VERSION_VALUE);
    compare("VERSION_BUILD_MASK", 1 << 8);
    compare("CTRL_RESET", 5);
    compare("CTRL_RETRAIN_MASK", 2);
    compare("WATCHDOG_DEFAULT", WATCHDOG_DEFAULT);
    compare("NAK_TIMEOUT_DEFAULT", NAK_TIMEOUT_DEFAULT);
    compare("REPLAY_TIMEOUT_DEFAULT", REPLAY_TIMEOUT_DEFAULT);
    compare("MAX_SEG_BEATS", MAX_SEG_BEATS);
    compare("STATUS_ATTEMPT_MASK", ((1 << ATTEMPT_W) - 1) << 8);
    compare("LANES_MASK", (1 << PHY_LANES) - 1);
    compare("LINK_ACTIVE", LINK_ACTIVE);
    compare("LINK_FAILED", LINK_FAILED);
    compare("ERR_LOSS", ERR_LOSS);
    compare("ERR_LINK_FAILED", ERR_LINK_FAILED);
    compare("ERR_UNCORRECTABLE", ERR_UNCORRECTABLE);
    compare("ERR_CRC", ERR_CRC);
    compare("ERR_TMR", ERR_TMR);
    compare("ERR_SIDEBAND", ERR_SIDEBAND);
    compare("ERR_KEEP", ERR_KEEP);
    compare("ERR_LINK_UP", ERR_LINK_UP);
    compare("ERR_RETRAIN", ERR_RETRAIN);
    compare("ERR_CORRECTED", ERR_CORRECTED);
    compare("ERR_UPSET", ERR_UPSET);
    compare("NUM_ERR", NUM_ERR);
    compare("ERR_MASK", (1 << NUM_ERR) - 1);
    compare("CNT_CRC_ERROR", CNT_CRC_ERROR);
    compare("CNT_NAK_SENT", CNT_NAK_SENT);
    compare("CNT_NAK_RECEIVED", CNT_NAK_RECEIVED);
    compare("CNT_REPLAY", CNT_REPLAY);
    compare("CNT_RETRAIN", CNT_RETRAIN);
    compare("CNT_LANE_REPAIR", CNT_LANE_REPAIR);
    compare("CNT_SCRUB_CORRECT", CNT_SCRUB_CORRECT);
    compare("CNT_UNCORRECTABLE", CNT_UNCORRECTABLE);
    compare("CNT_TMR_MISMATCH0", CNT_TMR_MISMATCH0);
    compare("CNT_TMR_MISMATCH1", CNT_TMR_MISMATCH1);
    compare("CNT_TMR_MISMATCH2", CNT_TMR_MISMATCH2);
    compare("CNT_SB_ERROR", CNT_SB_ERROR);
    compare("CNT_LOSS_VC0", CNT_LOSS_VC0);
    compare("CNT_LOSS_VC1", CNT_LOSS_VC1);
    compare("CNT_LOSS_VC2", CNT_LOSS_VC2);
    compare("CNT_LOSS_VC3", CNT_LOSS_VC3);
    compare("CNT_REPLAY_CORRECT", CNT_REPLAY_CORRECT);
    compare("CNT_TRAIN_ATTEMPT", CNT_TRAIN_ATTEMPT);
    compare("CNT_FLIT_SENT", CNT_FLIT_SENT);
    compare("CNT_FLIT_RECEIVED", CNT_FLIT_RECEIVED);
    compare("CNT_BUFFER_CORRECT", CNT_BUFFER_CORRECT);
    compare("CNT_UPSET", CNT_UPSET);
    compare("NUM_COUNTERS", NUM_COUNTERS);

    // every header entry is compared
    checks++;
    if (ptd_header_count() != checks - 1) begin
      errors++;
      $error("header lists %0d values, %0d compared", ptd_header_count(), checks - 1);
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// a failed link without a session
localparam int unsigned FAIL_BEATS = 8;
localparam int unsigned FAIL_DEADLINE = 5_000;

// Round robin serves one transaction of every other id at most before a given one, each in at
// most FAIL_BEATS beats and an idle cycle, with RREADY and BREADY held high. The rest covers the
// address handshake and the registered drain candidate.
localparam int unsigned FAIL_BOUND = (IDS - 1) * (FAIL_BEATS + 1) + FAIL_BEATS + 16;

txn_c fail_txns[$];
int unsigned fail_worst = 0;

function automatic longint unsigned fail_latency(txn_c t, longint unsigned failed_at);
  longint unsigned from;
  from = t.taken_at;
  if (t.write && t.data_at > from) from = t.data_at;
  if (failed_at > from) from = failed_at;
  return t.done_at - from;
endfunction

// up to 8 reads and 8 writes outstanding, with the ids of the list half of the time
task automatic fail_traffic(int unsigned cycles, bit [AXI_ID_W-1:0] ids[$]);
  longint unsigned stop;
  stop = cycle + 64'(cycles);
  while (cycle < stop) begin
    int unsigned reads, writes;
    reads  = 0;
    writes = 0;
    foreach (fail_txns[k]) begin
      if (!fail_txns[k].done) begin
        if (fail_txns[k].write) writes++;
        else reads++;
      end
    end
    for (int kind = 0; kind < 2; kind++) begin
      if ((kind == 0 ? reads : writes) < 8) begin
        txn_c t;
        t = make_txn(kind == 1, pick(rng_gen, NORMAL_PAGES), FAIL_BEATS);
        t.id = AXI_ID_W'(pick(rng_gen, IDS));
        if (ids.size() > 0 && pick(rng_gen, 2) == 0) t.id = ids[pick(rng_gen, ids.size())];
        issue(t);
        fail_txns.push_back(t);
      end
    end
    @(posedge clk);
  end
endtask

// every transaction of the phase completes with SLVERR within the bound
task automatic fail_finish(longint unsigned failed_at, string name);
  longint unsigned deadline;
  int unsigned open_count;
  deadline = cycle + FAIL_DEADLINE;
  do begin
    @(posedge clk);
    open_count = 0;
    foreach (fail_txns[k]) if (!fail_txns[k].done) open_count++;
  end while (open_count != 0 && cycle < deadline);
  if (open_count != 0) begin
    foreach (fail_txns[k]) begin
      if (!fail_txns[k].done) begin
        $display("open: %s id %0d len %0d taken at %0d", fail_txns[k].write ? "write" : "read",
                 fail_txns[k].id, fail_txns[k].len, fail_txns[k].taken_at);
      end
    end
    fail($sformatf(
         "%s: %0d transactions open %0d cycles after the traffic ended",
         name,
         open_count,
         FAIL_DEADLINE
         ));
    $display("TEST FAILED");
    $finish;
  end
  fail_worst = 0;
  foreach (fail_txns[k]) begin
    longint unsigned latency;
    if (!fail_txns[k].must_fail) fail($sformatf("%s: transaction not failed", name));
    latency = fail_latency(fail_txns[k], failed_at);
    if (latency > fail_worst) fail_worst = int'(latency);
    if (latency > FAIL_BOUND) begin
      fail($sformatf(
           "%s: %s of id %0d completed %0d cycles after it could, bound %0d",
           name,
           fail_txns[k].write ? "write" : "read",
           fail_txns[k].id,
           latency,
           FAIL_BOUND
           ));
    end
  end
endtask

// the link returns, and nothing of the phase reaches the far fabric
task automatic fail_recover(int unsigned requests_before, string name);
  wait_cycles(50);
  fsm_failed = 1'b0;
  wait_cycles(100);
  fsm_link_up = 1'b1;
  wait_cycles(500);
  wait_quiet();
  if (mem_requests != requests_before)
    fail($sformatf(
         "%s: %0d failed requests reached the far fabric", name, mem_requests - requests_before));
  resync();
  ready_hold = 1'b0;
  fail_txns.delete();
endtask

// Requests are taken while the link trains, and the link then fails without a session. They and
// every request taken while failed, of the same ids among others, complete with SLVERR.
task automatic run_fail_training();
  bit [AXI_ID_W-1:0] ids[$];
  bit [AXI_ID_W-1:0] read_ids[4];
  bit [AXI_ID_W-1:0] write_ids[2];
  int unsigned requests_before;
  longint unsigned failed_at;
  read_ids = '{56, 30, 48, 35};
  write_ids = '{57, 13};
  ready_hold = 1'b1;
  fsm_link_up = 1'b0;
  requests_before = mem_requests;
  fail_txns.delete();
  foreach (read_ids[k]) begin
    txn_c t;
    t = make_txn(1'b0, pick(rng_gen, NORMAL_PAGES), FAIL_BEATS);
    t.id = read_ids[k];
    issue(t);
    fail_txns.push_back(t);
    ids.push_back(read_ids[k]);
  end
  foreach (write_ids[k]) begin
    txn_c t;
    t = make_txn(1'b1, pick(rng_gen, NORMAL_PAGES), FAIL_BEATS);
    t.id = write_ids[k];
    issue(t);
    fail_txns.push_back(t);
    ids.push_back(write_ids[k]);
  end
  while (aw_queue.size() != 0 || ar_queue.size() != 0 || w_queue.size() != 0) @(posedge clk);
  wait_cycles(100);
  foreach (fail_txns[k]) if (fail_txns[k].done) fail("request completed while the link trained");
  @(negedge clk);
  fsm_failed = 1'b1;
  failed_at  = cycle;
  foreach (fail_txns[k]) fail_txns[k].must_fail = 1'b1;
  fail_traffic(1500, ids);
  fail_finish(failed_at, "training");
  $display("training case done at cycle %0d, %0d requests, worst %0d cycles", cycle,
           fail_txns.size(), fail_worst);
  fail_recover(requests_before, "training");
endtask

// The link fails without a session before any request, and the manager keeps reads and writes of
// random ids outstanding. Every one completes within the bound, whatever the other ids do.
task automatic run_fail_fair();
  bit [AXI_ID_W-1:0] none[$];
  int unsigned requests_before;
  longint unsigned failed_at;
  ready_hold = 1'b1;
  requests_before = mem_requests;
  fail_txns.delete();
  @(negedge clk);
  fsm_link_up = 1'b0;
  fsm_failed  = 1'b1;
  failed_at   = cycle;
  fail_traffic(2500, none);
  fail_finish(failed_at, "fair");
  $display("fair case done at cycle %0d, %0d requests, worst %0d cycles", cycle, fail_txns.size(),
           fail_worst);
  fail_recover(requests_before, "fair");
endtask

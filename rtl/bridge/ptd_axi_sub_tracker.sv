module ptd_axi_sub_tracker
  import ptd_pkg::*;
#(
    parameter int unsigned SLOTS  = AXI_OUTSTANDING,
    parameter int unsigned INFO_W = 9
) (
    input  logic                                       clk,
    input  ptd_pkg::rst_tree_t                         rst_n,
    input  logic                                       cut,
    // allocation
    input  logic                                       alloc_valid,
    input  logic               [         AXI_ID_W-1:0] alloc_id,
    input  logic               [           INFO_W-1:0] alloc_info,
    input  logic                                       held_next,
    output logic                                       room_q,
    // lookup by id
    input  logic               [         AXI_ID_W-1:0] look_id,
    output logic                                       look_busy,
    output logic                                       look_doomed,
    output logic               [           INFO_W-1:0] look_info,
    // error completion candidate
    input  logic               [(1 << AXI_ID_W) - 1:0] drain_mask,
    output logic                                       drain_valid,
    output logic               [         AXI_ID_W-1:0] drain_id,
    output logic               [           INFO_W-1:0] drain_info,
    // head update, of the drain candidate or of the looked-up id
    input  logic                                       update_valid,
    input  logic                                       update_drain,
    input  logic                                       update_pop,
    input  logic               [           INFO_W-1:0] update_info,
    output logic               [  $clog2(SLOTS+1)-1:0] total_q,
    output logic                                       reg_mismatch
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned TRACK_W = $clog2(SLOTS + 1);

  typedef struct packed {
    logic [TRACK_W-1:0] total;
    logic               room;
  } total_t;

  typedef struct packed {
    logic                  valid;
    logic [AXI_ID_W-1:0]   id;
    logic [SLOT_IDX_W-1:0] slot;
    logic [AXI_ID_W-1:0]   start;
  } drain_t;

  // slot and id tables, all voted
  logic [SLOTS-1:0] slot_busy_q, slot_busy_d;
  logic [SLOTS-1:0][SLOT_IDX_W-1:0] slot_next_q, slot_next_d;
  logic [SLOTS-1:0][INFO_W-1:0] slot_info_q, slot_info_d;
  logic [IDS-1:0][SLOT_IDX_W-1:0] head_q, head_d;
  logic [IDS-1:0][SLOT_IDX_W-1:0] tail_q, tail_d;
  logic [IDS-1:0][TRACK_W-1:0] count_q, count_d;
  logic [IDS-1:0][TRACK_W-1:0] doomed_q, doomed_d;
  total_t total_state_q, total_state_d;
  drain_t drain_q, drain_d;
  logic slot_busy_en, slot_next_en, slot_info_en, head_en, count_en, doomed_en;
  logic [2:0] slot_busy_mismatch, slot_next_mismatch, slot_info_mismatch, drain_mismatch;
  logic [2:0] head_mismatch, tail_mismatch, count_mismatch, doomed_mismatch, total_mismatch;

  logic [SLOT_IDX_W-1:0] alloc_slot;
  logic [  AXI_ID_W-1:0] update_id;
  logic [  AXI_ID_W-1:0] drain_first;
  logic [  AXI_ID_W-1:0] drain_first_late;
  logic [SLOT_IDX_W-1:0] update_slot;
  logic [   TRACK_W-1:0] update_count;
  logic [   TRACK_W-1:0] update_doomed;
  logic                  do_pop;
  logic                  same_id;
  logic [TRACK_W-1:0] alloc_count_next, pop_count_next;
  logic [TRACK_W-1:0] alloc_doomed_next, pop_doomed_next;
  logic [TRACK_W-1:0] total_next;
  logic [    IDS-1:0] drain_ready;
  logic [    IDS-1:0] drain_late;

  // free slot
  always_comb begin
    alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) alloc_slot = SLOT_IDX_W'(s);
    end
  end

  // the drain candidate is registered, so both sides of the update are read early and the
  // late choice only selects
  assign update_id = update_drain ? drain_q.id : look_id;
  assign update_slot = update_drain ? drain_q.slot : head_q[look_id];
  assign update_count = update_drain ? count_q[drain_q.id] : count_q[look_id];
  assign update_doomed = update_drain ? doomed_q[drain_q.id] : doomed_q[look_id];
  assign do_pop = update_valid && update_pop;

  // lookups
  assign look_busy = count_q[look_id] != '0;
  assign look_doomed = doomed_q[look_id] != '0;
  assign look_info = slot_info_q[head_q[look_id]];

  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      drain_ready[i] = (doomed_q[i] != '0) && !drain_mask[i];
    end
  end

  // round robin from the id after the last one drained
  // An id then waits for at most one transaction of each other id, whatever ids keep arriving.
  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      drain_late[i] = drain_ready[i] && AXI_ID_W'(i) >= drain_q.start;
    end
  end

  always_comb begin
    drain_first = '0;
    drain_first_late = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (drain_ready[i]) drain_first = AXI_ID_W'(i);
      if (drain_late[i]) drain_first_late = AXI_ID_W'(i);
    end
  end

  // drain candidate, one cycle behind the doomed counts
  // it is dropped for a cycle after each error completion that pops, because it may name the
  // id just popped with its old head or with no doomed transaction left
  always_comb begin
    drain_d.valid = (|drain_ready) && !(do_pop && update_drain);
    drain_d.id = (|drain_late) ? drain_first_late : drain_first;
    drain_d.slot = head_q[drain_d.id];
    drain_d.start = drain_q.start;
    if (do_pop && update_drain) drain_d.start = drain_q.id + 1'b1;
  end

  ptd_tmr_reg #(
      .WIDTH($bits(drain_t))
  ) u_drain (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (drain_d),
      .q       (drain_q),
      .mismatch(drain_mismatch)
  );

  assign drain_valid = drain_q.valid;
  assign drain_id = drain_q.id;
  assign drain_info = slot_info_q[drain_q.slot];

  // per-id counts, only the allocated and the completed id change
  always_comb begin
    same_id = update_drain ? alloc_id == drain_q.id : alloc_id == look_id;
    total_next = total_q + TRACK_W'(alloc_valid) - TRACK_W'(do_pop);
    alloc_count_next = count_q[alloc_id] + 1'b1 - TRACK_W'(do_pop && same_id);
    pop_count_next = update_count - 1'b1 + TRACK_W'(alloc_valid && same_id);
    alloc_doomed_next = doomed_q[alloc_id];
    if (do_pop && same_id && update_doomed != '0) alloc_doomed_next = alloc_doomed_next - 1'b1;
    pop_doomed_next = update_doomed;
    if (update_doomed != '0) pop_doomed_next = pop_doomed_next - 1'b1;
    if (cut) begin
      alloc_doomed_next = alloc_count_next;
      pop_doomed_next   = pop_count_next;
    end
  end

  // per-id counts
  always_comb begin
    count_d  = count_q;
    doomed_d = doomed_q;
    if (cut) doomed_d = count_q;
    if (do_pop) begin
      count_d[update_id]  = pop_count_next;
      doomed_d[update_id] = pop_doomed_next;
    end
    if (alloc_valid) begin
      count_d[alloc_id]  = alloc_count_next;
      doomed_d[alloc_id] = alloc_doomed_next;
    end
  end

  assign count_en  = do_pop || alloc_valid;
  assign doomed_en = cut || do_pop || alloc_valid;

  always_comb begin
    total_state_d.total = total_next;
    total_state_d.room  = total_next + TRACK_W'(held_next) < TRACK_W'(SLOTS);
  end

  assign total_q = total_state_q.total;
  assign room_q  = total_state_q.room;

  // slot state
  always_comb begin
    slot_busy_d = slot_busy_q;
    if (alloc_valid) slot_busy_d[alloc_slot] = 1'b1;
    if (do_pop) slot_busy_d[update_slot] = 1'b0;
  end

  assign slot_busy_en = alloc_valid || do_pop;

  // list links and slot payload
  always_comb begin
    slot_info_d = slot_info_q;
    slot_next_d = slot_next_q;
    tail_d = tail_q;
    head_d = head_q;
    if (alloc_valid) begin
      slot_info_d[alloc_slot] = alloc_info;
      if (alloc_count_next != TRACK_W'(1)) slot_next_d[tail_q[alloc_id]] = alloc_slot;
      tail_d[alloc_id] = alloc_slot;
    end
    if (update_valid && !update_pop) slot_info_d[update_slot] = update_info;
    if (do_pop) head_d[update_id] = slot_next_q[update_slot];
    if (alloc_valid && alloc_count_next == TRACK_W'(1)) head_d[alloc_id] = alloc_slot;
  end

  assign slot_info_en = alloc_valid || (update_valid && !update_pop);
  assign slot_next_en = alloc_valid && alloc_count_next != TRACK_W'(1);
  assign head_en = do_pop || alloc_valid;

  // voted registers
  ptd_tmr_reg #(
      .WIDTH(IDS * TRACK_W)
  ) u_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (count_en),
      .d       (count_d),
      .q       (count_q),
      .mismatch(count_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(IDS * TRACK_W)
  ) u_doomed (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (doomed_en),
      .d       (doomed_d),
      .q       (doomed_q),
      .mismatch(doomed_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(total_t))
  ) u_total (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (total_state_d),
      .q       (total_state_q),
      .mismatch(total_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(SLOTS)
  ) u_slot_busy (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (slot_busy_en),
      .d       (slot_busy_d),
      .q       (slot_busy_q),
      .mismatch(slot_busy_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(SLOTS * SLOT_IDX_W)
  ) u_slot_next (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (slot_next_en),
      .d       (slot_next_d),
      .q       (slot_next_q),
      .mismatch(slot_next_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(SLOTS * INFO_W)
  ) u_slot_info (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (slot_info_en),
      .d       (slot_info_d),
      .q       (slot_info_q),
      .mismatch(slot_info_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(IDS * SLOT_IDX_W)
  ) u_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (head_en),
      .d       (head_d),
      .q       (head_q),
      .mismatch(head_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(IDS * SLOT_IDX_W)
  ) u_tail (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (alloc_valid),
      .d       (tail_d),
      .q       (tail_q),
      .mismatch(tail_mismatch)
  );

  assign reg_mismatch = |{
      count_mismatch,
      doomed_mismatch,
      total_mismatch,
      drain_mismatch,
      slot_busy_mismatch,
      slot_next_mismatch,
      slot_info_mismatch,
      head_mismatch,
      tail_mismatch
  };

endmodule

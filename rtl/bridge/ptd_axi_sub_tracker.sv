module ptd_axi_sub_tracker
  import ptd_pkg::*;
#(
    parameter int unsigned SLOTS  = AXI_OUTSTANDING,
    parameter int unsigned INFO_W = 9
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         fsm_cut,
    // allocation
    input  logic                         alloc_valid,
    input  logic [         AXI_ID_W-1:0] alloc_id,
    input  logic [           INFO_W-1:0] alloc_info,
    input  logic                         alloc_doomed,
    input  logic                         held_next,
    output logic                         room_q,
    // lookup by id
    input  logic [         AXI_ID_W-1:0] look_id,
    output logic                         look_busy,
    output logic                         look_doomed,
    output logic [           INFO_W-1:0] look_info,
    // error completion candidate
    input  logic [(1 << AXI_ID_W) - 1:0] drain_mask,
    output logic                         drain_valid,
    output logic [         AXI_ID_W-1:0] drain_id,
    output logic [           INFO_W-1:0] drain_info,
    // head update
    input  logic                         update_valid,
    input  logic [         AXI_ID_W-1:0] update_id,
    input  logic                         update_pop,
    input  logic [           INFO_W-1:0] update_info,
    output logic [  $clog2(SLOTS+1)-1:0] total_q
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned TRACK_W = $clog2(SLOTS + 1);

  logic [     SLOTS-1:0] slot_busy_q;
  logic [SLOT_IDX_W-1:0] slot_next_q [SLOTS];
  logic [    INFO_W-1:0] slot_info_q [SLOTS];
  logic [SLOT_IDX_W-1:0] head_q      [  IDS];
  logic [SLOT_IDX_W-1:0] tail_q      [  IDS];
  logic [   TRACK_W-1:0] count_q     [  IDS];
  logic [   TRACK_W-1:0] doomed_q    [  IDS];

  logic [SLOT_IDX_W-1:0] alloc_slot;
  logic [SLOT_IDX_W-1:0] update_slot;
  logic                  do_pop;
  logic                  same_id;
  logic [TRACK_W-1:0] alloc_count_next, pop_count_next;
  logic [TRACK_W-1:0] alloc_doomed_next, pop_doomed_next;
  logic [TRACK_W-1:0] total_next;
  logic [    IDS-1:0] drain_ready;

  // free slot
  always_comb begin
    alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) alloc_slot = SLOT_IDX_W'(s);
    end
  end

  assign update_slot = head_q[update_id];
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

  always_comb begin
    drain_id = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (drain_ready[i]) drain_id = AXI_ID_W'(i);
    end
  end

  assign drain_valid = |drain_ready;
  assign drain_info  = slot_info_q[head_q[drain_id]];

  // per-id counts, only the allocated and the completed id change
  always_comb begin
    same_id = alloc_id == update_id;
    total_next = total_q + TRACK_W'(alloc_valid) - TRACK_W'(do_pop);
    alloc_count_next = count_q[alloc_id] + 1'b1 - TRACK_W'(do_pop && same_id);
    pop_count_next = count_q[update_id] - 1'b1 + TRACK_W'(alloc_valid && same_id);
    alloc_doomed_next = doomed_q[alloc_id] + TRACK_W'(alloc_doomed);
    if (do_pop && same_id && doomed_q[update_id] != '0)
      alloc_doomed_next = alloc_doomed_next - 1'b1;
    pop_doomed_next = doomed_q[update_id];
    if (doomed_q[update_id] != '0) pop_doomed_next = pop_doomed_next - 1'b1;
    if (alloc_valid && same_id && alloc_doomed) pop_doomed_next = pop_doomed_next + 1'b1;
    if (fsm_cut) begin
      alloc_doomed_next = alloc_count_next;
      pop_doomed_next   = pop_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
      room_q  <= 1'b0;
      for (int i = 0; i < IDS; i++) begin
        count_q[i]  <= '0;
        doomed_q[i] <= '0;
      end
    end else begin
      total_q <= total_next;
      room_q  <= total_next + TRACK_W'(held_next) < TRACK_W'(SLOTS);
      if (fsm_cut) begin
        for (int i = 0; i < IDS; i++) doomed_q[i] <= count_q[i];
      end
      if (do_pop) begin
        count_q[update_id]  <= pop_count_next;
        doomed_q[update_id] <= pop_doomed_next;
      end
      if (alloc_valid) begin
        count_q[alloc_id]  <= alloc_count_next;
        doomed_q[alloc_id] <= alloc_doomed_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      if (alloc_valid) slot_busy_q[alloc_slot] <= 1'b1;
      if (do_pop) slot_busy_q[update_slot] <= 1'b0;
    end
  end

  // list links and slot payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_info_q[s] <= '0;
        slot_next_q[s] <= '0;
      end
      for (int i = 0; i < IDS; i++) begin
        head_q[i] <= '0;
        tail_q[i] <= '0;
      end
    end else begin
      if (alloc_valid) begin
        slot_info_q[alloc_slot] <= alloc_info;
        if (alloc_count_next != TRACK_W'(1)) slot_next_q[tail_q[alloc_id]] <= alloc_slot;
        tail_q[alloc_id] <= alloc_slot;
      end
      if (update_valid && !update_pop) slot_info_q[update_slot] <= update_info;
      if (do_pop) head_q[update_id] <= slot_next_q[update_slot];
      if (alloc_valid && alloc_count_next == TRACK_W'(1)) head_q[alloc_id] <= alloc_slot;
    end
  end

endmodule

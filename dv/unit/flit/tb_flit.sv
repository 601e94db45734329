`include "tb_upset.svh"

module tb_flit;
  import ptd_pkg::*;

  import "DPI-C" function byte unsigned ref_check_bits(input longint unsigned data);
  import "DPI-C" function int ref_decode(
    input longint unsigned data,
    input byte unsigned check,
    output longint unsigned data_out
  );

  localparam int unsigned CREDIT_DELAY = 36;
  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned STALL_LIMIT = 6000;
  localparam int unsigned LINK_DOWN_CYCLES = 80;
  localparam int unsigned MAX_PACKET_BEATS = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // design under test
  txc_offer_t [     NUM_VC-1:0]                br_ta_offer;
  logic       [     NUM_VC-1:0]                ta_br_grant;
  logic       [     NUM_VC-1:0][SEG_LEN_W-1:0] ta_br_grant_len;
  logic                                        rr_ta_credit_valid;
  logic       [       VC_W-1:0]                rr_ta_credit_vc;
  logic       [   CREDIT_W-1:0]                rr_ta_credit_count;
  seg_desc_t                                   ta_pk_desc;
  logic                                        ta_pk_valid;
  logic                                        pk_ta_ready;
  txc_beat_t  [     NUM_VC-1:0]                br_pk_beat;
  logic       [     NUM_VC-1:0]                pk_br_pop;
  logic                                        pk_rt_avail;
  logic                                        rt_pk_take;
  logic       [FLIT_BEAT_W-1:0]                rt_pk_beat_idx;
  beat_code_t                                  pk_rt_payload;
  beat_code_t                                  rr_up_payload;
  logic                                        rr_up_valid;
  logic       [FLIT_BEAT_W-1:0]                rr_up_beat_idx;
  logic       [     NUM_VC-1:0]                up_vb_write;
  rx_entry_t                                   up_vb_entry;
  logic       [     NUM_VC-1:0][ CREDIT_W-1:0] vb_up_freed;
  logic       [       VC_W-1:0]                cr_rt_vc;
  logic       [   CREDIT_W-1:0]                cr_rt_count;
  logic                                        rt_cr_sent;
  rx_entry_t  [     NUM_VC-1:0]                vb_br_entry;
  logic       [     NUM_VC-1:0]                vb_br_valid;
  logic       [     NUM_VC-1:0]                br_vb_ready;
  logic       [     NUM_VC-1:0]                vb_reg_corrected;
  logic       [     NUM_VC-1:0]                vb_reg_uncorrectable;
  logic       [     NUM_VC-1:0]                vb_fsm_loss;
  logic                                        fsm_cut;
  logic                                        fsm_link_up;
  logic       [  SEG_LEN_W-1:0]                reg_ta_max_seg;
  logic                                        ta_reg_mismatch;
  logic                                        pk_reg_mismatch;
  logic                                        up_reg_mismatch;
  logic                                        up_reg_corrected;
  logic                                        up_fsm_loss;
  logic       [     NUM_VC-1:0]                vb_reg_mismatch;

  ptd_tx_arbiter u_tx_arbiter (
      .clk               (clk),
      .rst_n             ({4{rst_n}}),
      .br_ta_offer       (br_ta_offer),
      .ta_br_grant       (ta_br_grant),
      .ta_br_grant_len   (ta_br_grant_len),
      .rr_ta_credit_valid(rr_ta_credit_valid),
      .rr_ta_credit_vc   (rr_ta_credit_vc),
      .rr_ta_credit_count(rr_ta_credit_count),
      .ta_pk_desc        (ta_pk_desc),
      .ta_pk_valid       (ta_pk_valid),
      .pk_ta_ready       (pk_ta_ready),
      .fsm_cut           (fsm_cut),
      .reg_ta_max_seg    (reg_ta_max_seg),
      .ta_reg_mismatch   (ta_reg_mismatch)
  );

  ptd_flit_packer u_flit_packer (
      .clk            (clk),
      .rst_n          ({4{rst_n}}),
      .ta_pk_desc     (ta_pk_desc),
      .ta_pk_valid    (ta_pk_valid),
      .pk_ta_ready    (pk_ta_ready),
      .br_pk_beat     (br_pk_beat),
      .pk_br_pop      (pk_br_pop),
      .pk_rt_avail    (pk_rt_avail),
      .rt_pk_take     (rt_pk_take),
      .rt_pk_beat_idx (rt_pk_beat_idx),
      .pk_rt_payload  (pk_rt_payload),
      .fsm_cut        (fsm_cut),
      .pk_reg_mismatch(pk_reg_mismatch)
  );

  ptd_flit_unpacker u_flit_unpacker (
      .clk             (clk),
      .rst_n           ({4{rst_n}}),
      .rr_up_payload   (rr_up_payload),
      .rr_up_valid     (rr_up_valid),
      .rr_up_beat_idx  (rr_up_beat_idx),
      .up_vb_write     (up_vb_write),
      .up_vb_entry     (up_vb_entry),
      .vb_up_freed     (vb_up_freed),
      .cr_rt_vc        (cr_rt_vc),
      .cr_rt_count     (cr_rt_count),
      .rt_cr_sent      (rt_cr_sent),
      .fsm_cut         (fsm_cut),
      .fsm_link_up     (fsm_link_up),
      .up_reg_corrected(up_reg_corrected),
      .up_fsm_loss     (up_fsm_loss),
      .up_reg_mismatch (up_reg_mismatch)
  );

  // channels 0 and 1 are memory-mapped, 2 and 3 are streams
  function automatic bit is_stream(int vc);
    return vc >= 2;
  endfunction

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_buffer
    ptd_rx_vc_buffer #(
        .STREAM(vc >= 2)
    ) u_rx_vc_buffer (
        .clk                 (clk),
        .rst_n               ({4{rst_n}}),
        .up_vb_write         (up_vb_write[vc]),
        .up_vb_entry         (up_vb_entry),
        .vb_up_freed         (vb_up_freed[vc]),
        .vb_br_entry         (vb_br_entry[vc]),
        .vb_br_valid         (vb_br_valid[vc]),
        .br_vb_ready         (br_vb_ready[vc]),
        .fsm_cut             (fsm_cut),
        .vb_fsm_loss         (vb_fsm_loss[vc]),
        .vb_reg_corrected    (vb_reg_corrected[vc]),
        .vb_reg_uncorrectable(vb_reg_uncorrectable[vc]),
        .vb_reg_mismatch     (vb_reg_mismatch[vc])
    );
  end

  // lockstep copy on the same inputs, never upset
  logic       [  NUM_VC-1:0]                shadow_ta_br_grant;
  logic       [  NUM_VC-1:0][SEG_LEN_W-1:0] shadow_ta_br_grant_len;
  seg_desc_t                                shadow_ta_pk_desc;
  logic                                     shadow_ta_pk_valid;
  logic                                     shadow_pk_ta_ready;
  logic       [  NUM_VC-1:0]                shadow_pk_br_pop;
  logic                                     shadow_pk_rt_avail;
  beat_code_t                               shadow_pk_rt_payload;
  logic       [  NUM_VC-1:0]                shadow_up_vb_write;
  rx_entry_t                                shadow_up_vb_entry;
  logic       [  NUM_VC-1:0][ CREDIT_W-1:0] shadow_vb_up_freed;
  logic       [    VC_W-1:0]                shadow_cr_rt_vc;
  logic       [CREDIT_W-1:0]                shadow_cr_rt_count;
  rx_entry_t  [  NUM_VC-1:0]                shadow_vb_br_entry;
  logic       [  NUM_VC-1:0]                shadow_vb_br_valid;
  logic       [  NUM_VC-1:0]                shadow_vb_reg_corrected;
  logic       [  NUM_VC-1:0]                shadow_vb_reg_uncorrectable;
  logic       [  NUM_VC-1:0]                shadow_vb_fsm_loss;
  logic                                     shadow_ta_reg_mismatch;
  logic                                     shadow_pk_reg_mismatch;
  logic                                     shadow_up_reg_mismatch;
  logic                                     shadow_up_reg_corrected;
  logic                                     shadow_up_fsm_loss;
  logic       [  NUM_VC-1:0]                shadow_vb_reg_mismatch;

  ptd_tx_arbiter u_shadow_tx_arbiter (
      .clk               (clk),
      .rst_n             ({4{rst_n}}),
      .br_ta_offer       (br_ta_offer),
      .ta_br_grant       (shadow_ta_br_grant),
      .ta_br_grant_len   (shadow_ta_br_grant_len),
      .rr_ta_credit_valid(rr_ta_credit_valid),
      .rr_ta_credit_vc   (rr_ta_credit_vc),
      .rr_ta_credit_count(rr_ta_credit_count),
      .ta_pk_desc        (shadow_ta_pk_desc),
      .ta_pk_valid       (shadow_ta_pk_valid),
      .pk_ta_ready       (shadow_pk_ta_ready),
      .fsm_cut           (fsm_cut),
      .reg_ta_max_seg    (reg_ta_max_seg),
      .ta_reg_mismatch   (shadow_ta_reg_mismatch)
  );

  ptd_flit_packer u_shadow_flit_packer (
      .clk            (clk),
      .rst_n          ({4{rst_n}}),
      .ta_pk_desc     (shadow_ta_pk_desc),
      .ta_pk_valid    (shadow_ta_pk_valid),
      .pk_ta_ready    (shadow_pk_ta_ready),
      .br_pk_beat     (br_pk_beat),
      .pk_br_pop      (shadow_pk_br_pop),
      .pk_rt_avail    (shadow_pk_rt_avail),
      .rt_pk_take     (rt_pk_take),
      .rt_pk_beat_idx (rt_pk_beat_idx),
      .pk_rt_payload  (shadow_pk_rt_payload),
      .fsm_cut        (fsm_cut),
      .pk_reg_mismatch(shadow_pk_reg_mismatch)
  );

  ptd_flit_unpacker u_shadow_flit_unpacker (
      .clk             (clk),
      .rst_n           ({4{rst_n}}),
      .rr_up_payload   (rr_up_payload),
      .rr_up_valid     (rr_up_valid),
      .rr_up_beat_idx  (rr_up_beat_idx),
      .up_vb_write     (shadow_up_vb_write),
      .up_vb_entry     (shadow_up_vb_entry),
      .vb_up_freed     (shadow_vb_up_freed),
      .cr_rt_vc        (shadow_cr_rt_vc),
      .cr_rt_count     (shadow_cr_rt_count),
      .rt_cr_sent      (rt_cr_sent),
      .fsm_cut         (fsm_cut),
      .fsm_link_up     (fsm_link_up),
      .up_reg_corrected(shadow_up_reg_corrected),
      .up_fsm_loss     (shadow_up_fsm_loss),
      .up_reg_mismatch (shadow_up_reg_mismatch)
  );

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_shadow_buffer
    ptd_rx_vc_buffer #(
        .STREAM(vc >= 2)
    ) u_rx_vc_buffer (
        .clk                 (clk),
        .rst_n               ({4{rst_n}}),
        .up_vb_write         (shadow_up_vb_write[vc]),
        .up_vb_entry         (shadow_up_vb_entry),
        .vb_up_freed         (shadow_vb_up_freed[vc]),
        .vb_br_entry         (shadow_vb_br_entry[vc]),
        .vb_br_valid         (shadow_vb_br_valid[vc]),
        .br_vb_ready         (br_vb_ready[vc]),
        .fsm_cut             (fsm_cut),
        .vb_fsm_loss         (shadow_vb_fsm_loss[vc]),
        .vb_reg_corrected    (shadow_vb_reg_corrected[vc]),
        .vb_reg_uncorrectable(shadow_vb_reg_uncorrectable[vc]),
        .vb_reg_mismatch     (shadow_vb_reg_mismatch[vc])
    );
  end

  // test controls
  int unsigned cycle = 0;
  int unsigned arrive_pct     [NUM_VC];
  int unsigned ready_pct      [NUM_VC];
  bit          generate_on    [NUM_VC];
  int unsigned idle_pct = 0;
  int unsigned gap_pct = 0;
  int unsigned stall_pct = 0;
  int unsigned drop_pct = 0;
  int unsigned flag_pct = 15;
  bit          long_packets   [NUM_VC];
  bit          link_up = 1'b0;
  int unsigned errors = 0;

  // upsets in one copy of a voted register
  localparam int unsigned UPSET_REGISTERS = 31;
  localparam int unsigned UNITS = 3 + NUM_VC;

  logic        [`TB_UPSET_MAX_W-1:0] tb_upset_word;
  bit                                upset_on = 1'b0;
  int unsigned                       upset_pct = 0;
  int unsigned                       upset_hits          [UPSET_REGISTERS] [3];
  int unsigned                       upsets_injected     [          UNITS];
  int unsigned                       mismatch_pulses     [          UNITS];
  int unsigned                       lockstep_checks = 0;

  // units: arbiter, packer, unpacker with its credit report, then the buffers
  function automatic int unsigned unit_of(int unsigned register);
    if (register < 5) return 0;
    if (register < 6) return 1;
    if (register < 11) return 2;
    return 3 + (register - 11) / 5;
  endfunction

  task automatic upset(int unsigned register, int unsigned copy, int unsigned position);
    case (register)
      0: `TB_UPSET(u_tx_arbiter.u_last_vc, copy, position)
      1: `TB_UPSET(u_tx_arbiter.u_consumed, copy, position)
      2: `TB_UPSET(u_tx_arbiter.u_reported, copy, position)
      3: `TB_UPSET(u_tx_arbiter.u_queue_count, copy, position)
      4: `TB_UPSET(u_tx_arbiter.u_queue, copy, position)
      5: `TB_UPSET(u_flit_packer.u_state, copy, position)
      6: `TB_UPSET(u_flit_unpacker.u_in_state, copy, position)
      7: `TB_UPSET(u_flit_unpacker.u_parse, copy, position)
      8: `TB_UPSET(u_flit_unpacker.u_write, copy, position)
      9: `TB_UPSET(u_flit_unpacker.u_tag, copy, position)
      10: `TB_UPSET(u_flit_unpacker.u_credit_report.u_state, copy, position)
      11: `TB_UPSET(g_buffer[0].u_rx_vc_buffer.u_wr_ptr, copy, position)
      12: `TB_UPSET(g_buffer[0].u_rx_vc_buffer.u_rd_ptr, copy, position)
      13: `TB_UPSET(g_buffer[0].u_rx_vc_buffer.u_freed, copy, position)
      14: `TB_UPSET(g_buffer[0].u_rx_vc_buffer.u_control, copy, position)
      15: `TB_UPSET(g_buffer[0].u_rx_vc_buffer.u_bad, copy, position)
      16: `TB_UPSET(g_buffer[1].u_rx_vc_buffer.u_wr_ptr, copy, position)
      17: `TB_UPSET(g_buffer[1].u_rx_vc_buffer.u_rd_ptr, copy, position)
      18: `TB_UPSET(g_buffer[1].u_rx_vc_buffer.u_freed, copy, position)
      19: `TB_UPSET(g_buffer[1].u_rx_vc_buffer.u_control, copy, position)
      20: `TB_UPSET(g_buffer[1].u_rx_vc_buffer.u_bad, copy, position)
      21: `TB_UPSET(g_buffer[2].u_rx_vc_buffer.u_wr_ptr, copy, position)
      22: `TB_UPSET(g_buffer[2].u_rx_vc_buffer.u_rd_ptr, copy, position)
      23: `TB_UPSET(g_buffer[2].u_rx_vc_buffer.u_freed, copy, position)
      24: `TB_UPSET(g_buffer[2].u_rx_vc_buffer.u_control, copy, position)
      25: `TB_UPSET(g_buffer[2].u_rx_vc_buffer.u_bad, copy, position)
      26: `TB_UPSET(g_buffer[3].u_rx_vc_buffer.u_wr_ptr, copy, position)
      27: `TB_UPSET(g_buffer[3].u_rx_vc_buffer.u_rd_ptr, copy, position)
      28: `TB_UPSET(g_buffer[3].u_rx_vc_buffer.u_freed, copy, position)
      29: `TB_UPSET(g_buffer[3].u_rx_vc_buffer.u_control, copy, position)
      default: `TB_UPSET(g_buffer[3].u_rx_vc_buffer.u_bad, copy, position)
    endcase
  endtask

  always @(posedge clk) begin
    int unsigned register;
    int unsigned copy;
    #3;
    if (upset_on && rst_n && chance(upset_pct) == 1) begin
      register = $urandom_range(UPSET_REGISTERS - 1);
      copy     = $urandom_range(2);
      upset(register, copy, $urandom);
      upset_hits[register][copy]++;
      upsets_injected[unit_of(register)]++;
    end
  end

  // lockstep compare of every unit output, and the mismatch pulses; payload flips reach only the payload
  // and the decoder events, and an uncorrectable header ends the compare
  bit lockstep_on = 1'b1;
  bit payload_on = 1'b0;

  function automatic string lockstep_difference();
    if (ta_br_grant !== shadow_ta_br_grant || ta_br_grant_len !== shadow_ta_br_grant_len)
      return "grant";
    if (ta_pk_desc !== shadow_ta_pk_desc || ta_pk_valid !== shadow_ta_pk_valid) return "descriptor";
    if (pk_ta_ready !== shadow_pk_ta_ready || pk_br_pop !== shadow_pk_br_pop)
      return "packer handshake";
    if (pk_rt_avail !== shadow_pk_rt_avail || (!payload_on && pk_rt_payload !== shadow_pk_rt_payload))
      return "payload";
    // the entry registers have no reset, so an entry is compared only while it is written or valid
    if (up_vb_write !== shadow_up_vb_write || (up_vb_write != '0 &&
        (up_vb_entry.tag !== shadow_up_vb_entry.tag || (!payload_on && up_vb_entry !== shadow_up_vb_entry))))
      return "buffer write";
    if (cr_rt_vc !== shadow_cr_rt_vc || cr_rt_count !== shadow_cr_rt_count) return "credit report";
    if (vb_up_freed !== shadow_vb_up_freed) return "freed counter";
    if (vb_br_valid !== shadow_vb_br_valid) return "buffer output";
    for (int vc = 0; vc < NUM_VC; vc++)
    if (!payload_on && vb_br_valid[vc] && vb_br_entry[vc] !== shadow_vb_br_entry[vc])
      return "buffer output";
    if ((!payload_on && (vb_reg_corrected !== shadow_vb_reg_corrected
        || up_reg_corrected !== shadow_up_reg_corrected))
        || vb_reg_uncorrectable !== shadow_vb_reg_uncorrectable || vb_fsm_loss !== shadow_vb_fsm_loss
        || up_fsm_loss !== shadow_up_fsm_loss)
      return "decoder events";
    if (shadow_ta_reg_mismatch || shadow_pk_reg_mismatch || shadow_up_reg_mismatch
        || shadow_vb_reg_mismatch != '0)
      return "mismatch of the copy never upset";
    return "";
  endfunction

  always @(posedge clk) begin
    string difference;
    if (rst_n && lockstep_on) begin
      difference = lockstep_difference();
      if (difference != "") fail($sformatf("lockstep: %s differs", difference));
      lockstep_checks++;
      mismatch_pulses[0] += int'(ta_reg_mismatch);
      mismatch_pulses[1] += int'(pk_reg_mismatch);
      mismatch_pulses[2] += int'(up_reg_mismatch);
      for (int vc = 0; vc < NUM_VC; vc++) mismatch_pulses[3+vc] += int'(vb_reg_mismatch[vc]);
    end
  end

  task automatic check_upsets();
    int unsigned total;
    int unsigned missed;
    total  = 0;
    missed = 0;
    $display("%0d lockstep checks", lockstep_checks);
    if (lockstep_checks == 0) fail("no lockstep compare");
    for (int unit = 0; unit < UNITS; unit++) begin
      $display("unit %0d: %0d upsets, %0d mismatch pulses", unit, upsets_injected[unit],
               mismatch_pulses[unit]);
      if (upsets_injected[unit] != mismatch_pulses[unit])
        fail($sformatf("unit %0d: mismatch pulses differ from the upsets", unit));
      total += upsets_injected[unit];
    end
    if (upset_pct != 0) begin
      for (int register = 0; register < UPSET_REGISTERS; register++) begin
        for (int copy = 0; copy < 3; copy++) missed += int'(upset_hits[register][copy] == 0);
      end
      $display("%0d upsets, %0d register copies never hit", total, missed);
      if (total < 1000) fail("too few upsets");
      if (missed != 0) fail("a register copy was never upset");
    end
  endtask

  // payload flips, one code word at a time on each side so that every flip is seen once
  localparam int unsigned PAYLOAD_TARGETS = 5 + 2 * NUM_VC;
  localparam int unsigned PAYLOAD_TIMEOUT = 5000;
  localparam int unsigned FLAG_BITS = AXI_STRB_W + 3;

  typedef enum int {
    TARGET_RESIDUE,
    TARGET_INPUT,
    TARGET_ASSEMBLY,
    TARGET_ENTRY_DATA,
    TARGET_ENTRY_FLAG,
    TARGET_RAM,
    TARGET_OUTPUT = TARGET_RAM + NUM_VC
  } payload_target_e;

  logic           [(14 * CODE_W)-1:0] tb_residue_word;
  beat_code_t                         tb_beat_word;
  qword_code_t                        tb_qword_word;
  rx_code_entry_t [              1:0] tb_output_word;
  int unsigned                        payload_pct = 0;
  int unsigned                        payload_hits            [PAYLOAD_TARGETS];
  int unsigned                        transmit_flips = 0;
  int unsigned                        transmit_events = 0;
  int unsigned                        receive_flips = 0;
  int unsigned                        receive_events = 0;
  int unsigned                        transmit_since = 0;
  int unsigned                        receive_since = 0;
  bit                                 transmit_pending = 1'b0;
  bit                                 receive_pending = 1'b0;
  bit                                 wait_design = 1'b0;
  bit                                 wait_output = 1'b0;
  bit                                 output_stalled          [         NUM_VC];
  int unsigned                        singles_seen = 0;
  int unsigned                        header_checks = 0;
  int unsigned                        output_singles = 0;
  int unsigned                        packer_singles = 0;
  int unsigned                        flip_position;

  // parse phase encodings of the unpacker
  localparam int unsigned PHASE_DATA = 1;
  localparam int unsigned PHASE_FLAG = 2;

  // a flag qword keeps only its strobe, response and last bits in a memory-mapped buffer
  function automatic int unsigned stored_bit();
    int unsigned position;
    position = $urandom_range(FLAG_BITS + ECC_W - 1);
    return (position < FLAG_BITS) ? position : QWORD_W + position - FLAG_BITS;
  endfunction

  function automatic int unsigned live_words(int vc);
    case (vc)
      0: return 8'(g_buffer[0].u_rx_vc_buffer.wr_ptr_q - g_buffer[0].u_rx_vc_buffer.rd_ptr_q);
      1: return 8'(g_buffer[1].u_rx_vc_buffer.wr_ptr_q - g_buffer[1].u_rx_vc_buffer.rd_ptr_q);
      2: return 8'(g_buffer[2].u_rx_vc_buffer.wr_ptr_q - g_buffer[2].u_rx_vc_buffer.rd_ptr_q);
      default: return 8'(g_buffer[3].u_rx_vc_buffer.wr_ptr_q - g_buffer[3].u_rx_vc_buffer.rd_ptr_q);
    endcase
  endfunction

  function automatic int unsigned ram_address(int vc, int unsigned offset);
    case (vc)
      0: return (g_buffer[0].u_rx_vc_buffer.rd_ptr_q + offset) % RX_DEPTH;
      1: return (g_buffer[1].u_rx_vc_buffer.rd_ptr_q + offset) % RX_DEPTH;
      2: return (g_buffer[2].u_rx_vc_buffer.rd_ptr_q + offset) % RX_DEPTH;
      default: return (g_buffer[3].u_rx_vc_buffer.rd_ptr_q + offset) % RX_DEPTH;
    endcase
  endfunction

  function automatic int unsigned output_count(int vc);
    case (vc)
      0: return g_buffer[0].u_rx_vc_buffer.out_count_q;
      1: return g_buffer[1].u_rx_vc_buffer.out_count_q;
      2: return g_buffer[2].u_rx_vc_buffer.out_count_q;
      default: return g_buffer[3].u_rx_vc_buffer.out_count_q;
    endcase
  endfunction

  // RAM words are written directly, as a macro holds no force point
  task automatic flip_ram(int vc, int unsigned address);
    int unsigned position;
    case (vc)
      0: begin
        position = $urandom_range($bits(g_buffer[0].u_rx_vc_buffer.u_ram.g_model.memory_q[0]) - 1);
        g_buffer[0].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position] =
            ~g_buffer[0].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position];
      end
      1: begin
        position = $urandom_range($bits(g_buffer[1].u_rx_vc_buffer.u_ram.g_model.memory_q[0]) - 1);
        g_buffer[1].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position] =
            ~g_buffer[1].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position];
      end
      2: begin
        position = $urandom_range($bits(g_buffer[2].u_rx_vc_buffer.u_ram.g_model.memory_q[0]) - 1);
        g_buffer[2].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position] =
            ~g_buffer[2].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position];
      end
      default: begin
        position = $urandom_range($bits(g_buffer[3].u_rx_vc_buffer.u_ram.g_model.memory_q[0]) - 1);
        g_buffer[3].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position] =
            ~g_buffer[3].u_rx_vc_buffer.u_ram.g_model.memory_q[address][position];
      end
    endcase
  endtask

  // one bit of a live output stage entry: a data code, the tag code, or the flag code of a memory-mapped one
  // the index is drawn before the assignment, which a simulator may otherwise evaluate twice
  function automatic rx_entry_t flip_entry(int vc, rx_entry_t entry);
    int unsigned field;
    int unsigned position;
    field = $urandom_range(is_stream(vc) ? QWORDS_PER_BEAT : QWORDS_PER_BEAT + 1);
    if (field < QWORDS_PER_BEAT) begin
      position = $urandom_range(CODE_W - 1);
      entry.data[field][position] = ~entry.data[field][position];
    end else if (field == QWORDS_PER_BEAT) begin
      position = $urandom_range($bits(rx_tag_code_t) - 1);
      entry.tag[position] = ~entry.tag[position];
    end else begin
      position = $urandom_range(CODE_W - 1);
      entry.flag[position] = ~entry.flag[position];
    end
    return entry;
  endfunction

  // the output stage holds the code words of an entry without its bad marks
  function automatic rx_code_entry_t flip_stage(int vc, rx_code_entry_t word);
    rx_entry_t entry;
    entry = '{data: word.data, flag: word.flag, tag: word.tag, data_bad: 1'b0, tag_bad: 1'b0};
    entry = flip_entry(vc, entry);
    return '{data: entry.data, flag: entry.flag, tag: entry.tag};
  endfunction

  // the head is left alone while it waits to be taken, because its checker requires it to hold steady
  task automatic flip_output(int vc, output bit done);
    int unsigned index;
    index = $urandom_range(output_count(vc) - 1);
    done  = !(index == 0 && output_stalled[vc]);
    if (!done) return;
    case (vc)
      0: begin
        tb_output_word        = g_buffer[0].u_rx_vc_buffer.out_q;
        tb_output_word[index] = flip_stage(0, tb_output_word[index]);
        force g_buffer[0].u_rx_vc_buffer.out_q = tb_output_word;
        #1 release g_buffer[0].u_rx_vc_buffer.out_q;
      end
      1: begin
        tb_output_word        = g_buffer[1].u_rx_vc_buffer.out_q;
        tb_output_word[index] = flip_stage(1, tb_output_word[index]);
        force g_buffer[1].u_rx_vc_buffer.out_q = tb_output_word;
        #1 release g_buffer[1].u_rx_vc_buffer.out_q;
      end
      2: begin
        tb_output_word        = g_buffer[2].u_rx_vc_buffer.out_q;
        tb_output_word[index] = flip_stage(2, tb_output_word[index]);
        force g_buffer[2].u_rx_vc_buffer.out_q = tb_output_word;
        #1 release g_buffer[2].u_rx_vc_buffer.out_q;
      end
      default: begin
        tb_output_word        = g_buffer[3].u_rx_vc_buffer.out_q;
        tb_output_word[index] = flip_stage(3, tb_output_word[index]);
        force g_buffer[3].u_rx_vc_buffer.out_q = tb_output_word;
        #1 release g_buffer[3].u_rx_vc_buffer.out_q;
      end
    endcase
  endtask

  // returns 1 when the chosen register or word held a live code word and took the flip
  task automatic flip_payload(payload_target_e target, output bit done);
    int unsigned lanes;
    int unsigned slot;
    int vc;
    done = 1'b0;
    if (target == TARGET_RESIDUE) begin
      if (transmit_pending || u_flit_packer.count_q == 0) return;
      slot = $urandom_range(u_flit_packer.count_q - 1);
      tb_residue_word = u_flit_packer.residue_q;
      flip_position = slot * CODE_W + $urandom_range(CODE_W - 1);
      tb_residue_word[flip_position] = ~tb_residue_word[flip_position];
      force u_flit_packer.residue_q = tb_residue_word;
      #1 release u_flit_packer.residue_q;
      done = 1'b1;
      return;
    end
    if (receive_pending) return;
    case (target)
      TARGET_INPUT: begin
        if (!u_flit_unpacker.in_valid_q) return;
        lanes = (u_flit_unpacker.in_beat_idx_q == BEATS_PER_FLIT - 1) ? QWORDS_PER_BEAT - 1 : QWORDS_PER_BEAT;
        slot = $urandom_range(lanes - 1);
        tb_beat_word = u_flit_unpacker.in_payload_q;
        flip_position = stored_bit();
        tb_beat_word[slot][flip_position] = ~tb_beat_word[slot][flip_position];
        force u_flit_unpacker.in_payload_q = tb_beat_word;
        #1 release u_flit_unpacker.in_payload_q;
        done = 1'b1;
      end
      TARGET_ASSEMBLY: begin
        if (int'(u_flit_unpacker.phase_q) == PHASE_FLAG) lanes = QWORDS_PER_BEAT;
        else if (int'(u_flit_unpacker.phase_q) == PHASE_DATA) lanes = u_flit_unpacker.slot_q;
        else lanes = 0;
        if (lanes == 0) return;
        slot = $urandom_range(lanes - 1);
        tb_beat_word = u_flit_unpacker.assembly_q;
        flip_position = $urandom_range(CODE_W - 1);
        tb_beat_word[slot][flip_position] = ~tb_beat_word[slot][flip_position];
        force u_flit_unpacker.assembly_q = tb_beat_word;
        #1 release u_flit_unpacker.assembly_q;
        done = 1'b1;
      end
      TARGET_ENTRY_DATA: begin
        if (u_flit_unpacker.write_q == '0) return;
        tb_beat_word = u_flit_unpacker.entry_data_q;
        slot = $urandom_range(QWORDS_PER_BEAT - 1);
        flip_position = $urandom_range(CODE_W - 1);
        tb_beat_word[slot][flip_position] = ~tb_beat_word[slot][flip_position];
        force u_flit_unpacker.entry_data_q = tb_beat_word;
        #1 release u_flit_unpacker.entry_data_q;
        done = 1'b1;
      end
      TARGET_ENTRY_FLAG: begin
        if (u_flit_unpacker.write_q[1:0] == '0) return;
        tb_qword_word = u_flit_unpacker.entry_flag_q;
        flip_position = stored_bit();
        tb_qword_word[flip_position] = ~tb_qword_word[flip_position];
        force u_flit_unpacker.entry_flag_q = tb_qword_word;
        #1 release u_flit_unpacker.entry_flag_q;
        done = 1'b1;
      end
      default: begin
        if (target < TARGET_OUTPUT) begin
          vc = target - TARGET_RAM;
          if (live_words(vc) == 0) return;
          flip_ram(vc, ram_address(vc, $urandom_range(live_words(vc) - 1)));
        end else begin
          vc = target - TARGET_OUTPUT;
          if (output_count(vc) == 0) return;
          flip_output(vc, done);
          return;
        end
        done = 1'b1;
      end
    endcase
  endtask

  always @(posedge clk) begin
    payload_target_e target;
    bit              done;
    #3;
    if (payload_on && rst_n && chance(payload_pct) == 1) begin
      target = payload_target_e'($urandom_range(PAYLOAD_TARGETS - 1));
      flip_payload(target, done);
      if (done) begin
        payload_hits[target]++;
        if (target == TARGET_RESIDUE) begin
          transmit_flips++;
          transmit_pending = 1'b1;
          transmit_since   = cycle;
        end else begin
          receive_flips++;
          receive_pending = 1'b1;
          receive_since   = cycle;
          wait_design     = target < TARGET_OUTPUT;
          wait_output     = target >= TARGET_OUTPUT;
        end
      end
    end
    for (int vc = 0; vc < NUM_VC; vc++) output_stalled[vc] = vb_br_valid[vc] && !br_vb_ready[vc];
  end

  // each flip must come back as exactly one corrected word, where the design or the bridge decodes it;
  // sampled after the models of the edge and before the next flip
  always @(posedge clk) begin
    int unsigned events;
    #2;
    if (rst_n && payload_on) begin
      if (packer_singles != 0) begin
        if (!transmit_pending || packer_singles > 1)
          fail("single error from the packer without a flip");
        transmit_events += packer_singles;
        transmit_pending = 1'b0;
        packer_singles   = 0;
      end
      // a header is corrected in the unpacker, any other word at the buffer read, which passes the
      // corrected code on, and a flip in the output stage only at the bridge
      events = int'(up_reg_corrected);
      for (int vc = 0; vc < NUM_VC; vc++) events += int'(vb_reg_corrected[vc]);
      if (events != 0) begin
        if (!wait_design || events > 1) fail($sformatf("%0d corrections without a flip", events));
        wait_design = 1'b0;
      end
      events = output_singles - singles_seen;
      singles_seen = output_singles;
      if (events != 0) begin
        if (!wait_output || events > 1)
          fail($sformatf("%0d single errors delivered without a flip", events));
        wait_output = 1'b0;
      end
      if (receive_pending && !wait_design && !wait_output) begin
        receive_events++;
        receive_pending = 1'b0;
      end
      if (transmit_pending && cycle - transmit_since > PAYLOAD_TIMEOUT)
        fail("packer flip never left");
      if (receive_pending && cycle - receive_since > PAYLOAD_TIMEOUT)
        fail("receive flip never corrected");
    end
  end

  // bridge models
  int unsigned                  packet_beats              [NUM_VC];
  int unsigned                  packet_granted            [NUM_VC];
  int unsigned                  packet_arrived            [NUM_VC];
  bit                           packet_active             [NUM_VC];
  logic        [  AXI_ID_W-1:0] packet_id                 [NUM_VC];
  logic                         packet_kind               [NUM_VC];
  logic        [BYTE_CNT_W-1:0] packet_last_bytes         [NUM_VC];
  txc_beat_t                    packet_beat               [NUM_VC] [$];
  bit                           packet_flag               [NUM_VC] [$];
  txc_beat_t                    committed                 [NUM_VC] [$];

  // scoreboard
  rx_entry_t                    expected                  [NUM_VC] [$];
  int unsigned                  written                   [NUM_VC];
  int unsigned                  received                  [NUM_VC];
  int unsigned                  checked                   [NUM_VC];
  int unsigned                  aborts_seen               [NUM_VC];
  bit                           last_eop                  [NUM_VC];
  logic        [  CREDIT_W-1:0] freed_model               [NUM_VC];
  bit                           withhold_model            [NUM_VC];
  int unsigned                  last_progress = 0;
  int unsigned                  withheld_cuts = 0;

  // retry transmitter model
  int unsigned                  flit_pos = 0;
  bit                           flit_data = 1'b0;
  bit                           flit_idle_choice = 1'b0;
  logic        [   QWORD_W-1:0] flit_words                [     $];
  logic        [   QWORD_W-1:0] flight                    [     $];
  int unsigned                  data_flits = 0;
  int unsigned                  idle_flits = 0;

  // retry receiver model
  int unsigned                  feed_beat = 0;
  bit                           header_double_sent = 1'b0;

  // credit return path
  typedef struct {
    int unsigned         due;
    logic [VC_W-1:0]     vc;
    logic [CREDIT_W-1:0] count;
  } report_t;
  report_t                    reports            [     $];
  logic        [CREDIT_W-1:0] header_reported    [NUM_VC];
  int unsigned                headers_waiting    [NUM_VC];
  int unsigned                reports_sent       [NUM_VC];

  // efficiency window
  bit                         measure = 1'b0;
  int unsigned                measure_cycles = 0;
  int unsigned                measure_beats = 0;
  int unsigned                measure_pad = 0;
  int unsigned                measure_idle = 0;

  // copies of the model state, changed only after the clock edge
  int unsigned                drive_pos = 0;
  bit                         drive_data = 1'b0;
  bit                         drive_idle = 1'b0;
  bit                         drive_link = 1'b0;
  bit                         drive_stall = 1'b0;

  // the lane transmitter may stall a flit between its beats 0 and 1
  assign rt_pk_take = drive_link && !fsm_cut && !drive_stall
      && ((drive_pos == 0) ? (pk_rt_avail && !drive_idle) : drive_data);
  assign rt_pk_beat_idx = FLIT_BEAT_W'(drive_pos);
  assign rt_cr_sent = drive_link && !fsm_cut && drive_pos == BEATS_PER_FLIT - 1;

  function automatic int unsigned chance(int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic logic [QWORD_W-1:0] random_qword();
    return {$urandom, $urandom};
  endfunction

  function automatic qword_code_t encode(logic [QWORD_W-1:0] data);
    return {ref_check_bits(data), data};
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable
  function automatic int decode(qword_code_t code, output logic [QWORD_W-1:0] data);
    longint unsigned corrected_data;
    int              status;
    status = ref_decode(code[QWORD_W-1:0], code[CODE_W-1:QWORD_W], corrected_data);
    data   = corrected_data;
    return status;
  endfunction

  function automatic flag_qword_t implied_flag(bit last);
    flag_qword_t flag;
    flag      = '0;
    flag.strb = '1;
    flag.resp = RESP_OKAY;
    flag.last = last;
    return flag;
  endfunction

  task automatic fail(string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endtask

  // new packet on a channel, its entries go to the scoreboard
  task automatic new_packet(int vc);
    int unsigned beats;
    rx_entry_t   entry;
    txc_beat_t   beat;
    flag_qword_t flag;
    bit          needs_flag;
    beats = $urandom_range(MAX_PACKET_BEATS, 1);
    if (chance(30)) beats = $urandom_range(3, 1);
    if (long_packets[vc]) beats = 200;
    packet_beats[vc]      = beats;
    packet_granted[vc]    = 0;
    packet_arrived[vc]    = 0;
    packet_active[vc]     = 1'b1;
    packet_id[vc]         = is_stream(vc) ? '0 : AXI_ID_W'($urandom);
    packet_kind[vc]       = is_stream(vc) ? 1'b0 : 1'($urandom);
    packet_last_bytes[vc] = is_stream(vc) ? BYTE_CNT_W'($urandom) : '1;
    packet_beat[vc].delete();
    packet_flag[vc].delete();
    for (int unsigned b = 0; b < beats; b++) begin
      for (int q = 0; q < QWORDS_PER_BEAT; q++) beat.data[q] = encode(random_qword());
      needs_flag = !is_stream(vc) && chance(flag_pct);
      flag = implied_flag(b == beats - 1);
      if (needs_flag) begin
        flag.strb = AXI_STRB_W'({$urandom, $urandom});
        flag.resp = 2'($urandom);
      end
      beat.flag = encode(flag);
      packet_beat[vc].push_back(beat);
      packet_flag[vc].push_back(needs_flag);
      entry                    = '0;
      entry.data               = beat.data;
      entry.flag               = is_stream(vc) ? '0 : beat.flag;
      entry.tag.tag.sop        = b == 0;
      entry.tag.tag.eop        = b == beats - 1;
      entry.tag.tag.last_bytes = packet_last_bytes[vc];
      entry.tag.tag.kind       = packet_kind[vc];
      entry.tag.tag.id         = packet_id[vc];
      entry.tag.check          = ref_check_bits(QWORD_W'(entry.tag.tag));
      expected[vc].push_back(entry);
    end
  endtask

  function automatic txc_offer_t make_offer(int vc);
    txc_offer_t  offer;
    int unsigned held;
    offer = '0;
    if (packet_active[vc]) begin
      held = packet_arrived[vc] - packet_granted[vc];
      if (held > MAX_SEG_BEATS) held = MAX_SEG_BEATS;
      offer.held = SEG_LEN_W'(held);
      offer.eop_held   = packet_arrived[vc] == packet_beats[vc]
                         && packet_beats[vc] - packet_granted[vc] == held;
      offer.sop = packet_granted[vc] == 0;
      offer.id = packet_id[vc];
      offer.kind = packet_kind[vc];
      offer.last_bytes = packet_last_bytes[vc];
      for (int unsigned j = 0; j < held; j++)
      offer.flag_mask[j] = packet_flag[vc][packet_granted[vc]+j];
    end
    return offer;
  endfunction

  // the bridge decodes at its pins, so the entry is compared after decoding and its single errors counted
  function automatic bit same_entry(int vc, rx_entry_t got, rx_entry_t want);
    logic    [QWORD_W-1:0] got_data;
    rx_tag_t               got_tag;
    rx_tag_t               want_tag;
    int                    status;
    bit                    same;
    same = !got.data_bad && !got.tag_bad;
    for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
      status = decode(got.data[q], got_data);
      output_singles += int'(status == 1);
      same = same && status != 2 && got_data == want.data[q][QWORD_W-1:0];
    end
    status = decode({got.tag.check, QWORD_W'(got.tag.tag)}, got_data);
    output_singles += int'(status == 1);
    got_tag = rx_tag_t'(got_data[$bits(rx_tag_t)-1:0]);
    want_tag = want.tag.tag;
    same = same && status != 2 && got_data[QWORD_W-1:$bits(rx_tag_t)] == '0 && got_tag.sop ==
        want_tag.sop && got_tag.eop == want_tag.eop && got_tag.abort == want_tag.abort;
    if (want_tag.eop && !want_tag.abort) same = same && got_tag.last_bytes == want_tag.last_bytes;
    if (!is_stream(vc)) begin
      status = decode(got.flag, got_data);
      output_singles += int'(status == 1);
      same = same && status != 2 && got_data == want.flag[QWORD_W-1:0] && got_tag.kind == want_tag.kind
             && got_tag.id == want_tag.id;
    end
    return same;
  endfunction

  // one cycle of every model, in the order the hardware sees it
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // freed counters against the model
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (vb_up_freed[vc] != freed_model[vc]) begin
          fail($sformatf(
               "vc %0d: freed counter %0d, model %0d", vc, vb_up_freed[vc], freed_model[vc]));
          freed_model[vc] = vb_up_freed[vc];
        end
      end

      // no stored word takes a double error here, so no buffer may ask for a cut
      if (vb_fsm_loss != '0) fail($sformatf("loss request %b without a damaged word", vb_fsm_loss));
      if (up_fsm_loss && !header_double_sent)
        fail("unpacker loss request without a damaged header");
      if (!payload_on && (up_reg_corrected || vb_reg_corrected != '0))
        fail("correction reported without a flipped bit");

      // receive buffer readers
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (vb_br_valid[vc] && br_vb_ready[vc]) begin
          received[vc]++;
          last_progress = cycle;
          if (expected[vc].size() == 0) begin
            fail($sformatf("vc %0d: entry received with none expected", vc));
          end else begin
            if (!same_entry(vc, vb_br_entry[vc], expected[vc][0])) begin
              fail($sformatf(
                   "vc %0d: entry %0d differs: got data %h sop %b eop %b abort %b lb %0d, want %h %b %b %b %0d",
                   vc,
                   received[vc],
                   vb_br_entry[vc].data[0][QWORD_W-1:0],
                   vb_br_entry[vc].tag.tag.sop,
                   vb_br_entry[vc].tag.tag.eop,
                   vb_br_entry[vc].tag.tag.abort,
                   vb_br_entry[vc].tag.tag.last_bytes,
                   expected[vc][0].data[0][QWORD_W-1:0],
                   expected[vc][0].tag.tag.sop,
                   expected[vc][0].tag.tag.eop,
                   expected[vc][0].tag.tag.abort,
                   expected[vc][0].tag.tag.last_bytes
                   ));
            end
            if (expected[vc][0].tag.tag.abort) aborts_seen[vc]++;
            last_eop[vc] = expected[vc][0].tag.tag.eop;
            void'(expected[vc].pop_front());
            checked[vc]++;
          end
          if (withhold_model[vc]) withhold_model[vc] = 1'b0;
          else freed_model[vc]++;
        end
        if (up_vb_write[vc]) written[vc]++;
      end
      if (measure) begin
        measure_cycles++;
        for (int vc = 0; vc < NUM_VC; vc++) measure_beats += up_vb_write[vc];
      end

      // session cut: what each buffer keeps, and its rebased credits
      if (fsm_cut) begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          int unsigned keep;
          int unsigned held;
          bit          open;
          rx_entry_t   marker;
          keep = written[vc] - received[vc];
          if (!is_stream(vc)) keep = 0;
          if (keep > expected[vc].size()) begin
            fail($sformatf("vc %0d: more entries written than sent", vc));
            keep = expected[vc].size();
          end
          open = (keep > 0) ? !expected[vc][keep-1].tag.tag.eop : !last_eop[vc];
          while (expected[vc].size() > keep) void'(expected[vc].pop_back());
          held = keep;
          if (is_stream(vc) && open) begin
            marker               = '0;
            marker.tag.tag.eop   = 1'b1;
            marker.tag.tag.abort = 1'b1;
            marker.tag.check     = ref_check_bits(QWORD_W'(marker.tag.tag));
            expected[vc].push_back(marker);
            held++;
          end
          if (!is_stream(vc)) begin
            freed_model[vc]    = CREDIT_W'(RX_DEPTH);
            withhold_model[vc] = 1'b0;
            last_eop[vc]       = 1'b1;
          end else begin
            freed_model[vc]    = (held >= RX_DEPTH) ? '0 : CREDIT_W'(RX_DEPTH - held - 1);
            withhold_model[vc] = held >= RX_DEPTH;
            if (held >= RX_DEPTH) withheld_cuts++;
          end
          written[vc]  = held;
          received[vc] = 0;
          committed[vc].delete();
          packet_active[vc] = 1'b0;
        end
        flight.delete();
        flit_words.delete();
        reports.delete();
        feed_beat = 0;
        flit_pos  = 0;
        flit_data = 1'b0;
      end else begin

        // bridges: grants and pops seen in the cycle that ends now
        for (int vc = 0; vc < NUM_VC; vc++) begin
          if (pk_br_pop[vc]) begin
            if (committed[vc].size() == 0)
              fail($sformatf("vc %0d: pop with nothing committed", vc));
            else void'(committed[vc].pop_front());
          end
          if (ta_br_grant[vc]) begin
            int unsigned len;
            len = ta_br_grant_len[vc];
            if (!packet_active[vc] || len == 0 || packet_granted[vc] + len > packet_arrived[vc]) begin
              fail($sformatf("vc %0d: grant of %0d beats not held", vc, len));
            end else begin
              for (int unsigned b = 0; b < len; b++)
              committed[vc].push_back(packet_beat[vc][packet_granted[vc]+b]);
              packet_granted[vc] += len;
              if (packet_granted[vc] == packet_beats[vc]) packet_active[vc] = 1'b0;
            end
          end
        end

        // retry transmitter: payload of the flit in progress, decoded as in its CRC step
        if (rt_pk_take) begin
          for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
            if (flit_pos < BEATS_PER_FLIT - 1 || q < QWORDS_PER_BEAT - 1) begin
              logic [QWORD_W-1:0] word;
              int                 status;
              status = decode(pk_rt_payload[q], word);
              if (status == 2) fail("uncorrectable qword from the packer");
              if (status == 1) packer_singles++;
              flit_words.push_back(word);
            end
          end
        end
        if (rt_cr_sent) begin
          report_t report;
          for (int vc = 0; vc < NUM_VC; vc++) begin
            if (vc == cr_rt_vc) begin
              headers_waiting[vc] = 0;
            end else if (vb_up_freed[vc] != header_reported[vc]) begin
              headers_waiting[vc]++;
              if (headers_waiting[vc] > NUM_VC) begin
                fail($sformatf(
                     "vc %0d: credits changed but not reported for %0d headers",
                     vc,
                     headers_waiting[vc]
                     ));
              end
            end else begin
              headers_waiting[vc] = 0;
            end
          end
          header_reported[cr_rt_vc] = cr_rt_count;
          reports_sent[cr_rt_vc]++;
          if (cr_rt_count != vb_up_freed[cr_rt_vc])
            fail("credit report differs from the freed counter");
          if (!chance(drop_pct)) begin
            report.due   = cycle + CREDIT_DELAY;
            report.vc    = cr_rt_vc;
            report.count = cr_rt_count;
            reports.push_back(report);
          end
        end
        if (link_up && !drive_stall) begin
          if (flit_pos == 0) begin
            flit_data = rt_pk_take;
            if (rt_pk_take) data_flits++;
            else idle_flits++;
            if (measure && !rt_pk_take) measure_idle++;
          end
          if (flit_pos == BEATS_PER_FLIT - 1) begin
            if (flit_data) begin
              if (flit_words.size() != PAYLOAD_QWORDS) fail("DATA flit without 15 payload qwords");
              foreach (flit_words[i]) begin
                flight.push_back(flit_words[i]);
                if (measure && flit_words[i] == '0) measure_pad++;
              end
            end
            flit_words.delete();
            flit_data = 1'b0;
            flit_pos = 0;
            flit_idle_choice = chance(idle_pct);
          end else begin
            flit_pos++;
          end
        end

        // retry receiver: beat accepted in the cycle that ends now
        if (rr_up_valid) begin
          int unsigned count;
          count = (feed_beat == BEATS_PER_FLIT - 1) ? QWORDS_PER_BEAT - 1 : QWORDS_PER_BEAT;
          repeat (count) void'(flight.pop_front());
          feed_beat = (feed_beat + 1) % BEATS_PER_FLIT;
        end

        // packets arriving at the bridges
        for (int vc = 0; vc < NUM_VC; vc++) begin
          if (!packet_active[vc] && generate_on[vc]) new_packet(vc);
          if (packet_active[vc] && packet_arrived[vc] < packet_beats[vc]
              && packet_arrived[vc] - packet_granted[vc] + committed[vc].size() < INGRESS_DEPTH
              && chance(
                  arrive_pct[vc]
              )) begin
            packet_arrived[vc]++;
          end
        end
      end

      if (cycle - last_progress > STALL_LIMIT) begin
        fail("no entry delivered for too long");
        last_progress = cycle;
      end
    end
  end

  // inputs to the design change after the clock edge
  always @(posedge clk) begin
    #1;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      br_ta_offer[vc] = make_offer(vc);
      br_pk_beat[vc]  = (committed[vc].size() != 0) ? committed[vc][0] : '0;
      br_vb_ready[vc] = chance(ready_pct[vc]);
    end
    rr_ta_credit_valid = 1'b0;
    if (reports.size() != 0 && reports[0].due <= cycle) begin
      rr_ta_credit_valid = 1'b1;
      rr_ta_credit_vc    = reports[0].vc;
      rr_ta_credit_count = reports[0].count;
      void'(reports.pop_front());
    end
    rr_up_valid = 1'b0;
    // gaps only while the receiver is at most two flits behind, as on a link of fixed rate
    if (flight.size() >= PAYLOAD_QWORDS - 4 * feed_beat && !fsm_cut
        && !(flight.size() <= 2 * PAYLOAD_QWORDS && chance(
            gap_pct
        ))) begin
      rr_up_valid = 1'b1;
      rr_up_beat_idx = FLIT_BEAT_W'(feed_beat);
      for (int q = 0; q < QWORDS_PER_BEAT; q++) begin
        rr_up_payload[q] = {$urandom, $urandom, $urandom};
        if (feed_beat < BEATS_PER_FLIT - 1 || q < QWORDS_PER_BEAT - 1)
          rr_up_payload[q] = encode(flight[q]);
      end
    end
    fsm_link_up = link_up;
    drive_pos   = flit_pos;
    drive_data  = flit_data;
    drive_idle  = flit_idle_choice;
    drive_link  = link_up;
    drive_stall = link_up && flit_pos == 1 && chance(stall_pct);
  end

  task automatic set_traffic(int unsigned arrive, int unsigned ready);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      arrive_pct[vc]  = (arrive == 0) ? $urandom_range(100, 20) : arrive;
      ready_pct[vc]   = (ready == 0) ? $urandom_range(100, 30) : ready;
      generate_on[vc] = 1'b1;
    end
  endtask

  task automatic cut_session();
    @(posedge clk);
    #2;
    fsm_cut = 1'b1;
    link_up = 1'b0;
    @(posedge clk);
    #2;
    fsm_cut = 1'b0;
    repeat (LINK_DOWN_CYCLES) @(posedge clk);
    #2;
    link_up = 1'b1;
  endtask

  task automatic wait_drained();
    int unsigned pending;
    for (int vc = 0; vc < NUM_VC; vc++) generate_on[vc] = 1'b0;
    do begin
      @(posedge clk);
      pending = 0;
      for (int vc = 0; vc < NUM_VC; vc++) pending += expected[vc].size();
    end while (pending != 0 && errors == 0);
  endtask

  // flips under traffic, then a header with two flipped bits
  task automatic payload_phases();
    int unsigned waited;
    $display("phase: payload flips");
    idle_pct  = 10;
    stall_pct = 20;
    gap_pct   = 10;
    flag_pct  = 30;
    for (int round = 0; round < 6; round++) begin
      #2 reg_ta_max_seg = (round % 3 == 1) ? 4'd3 : SEG_LEN_W'(MAX_SEG_BEATS);
      if (round % 2 == 0) set_traffic(0, 0);
      else set_traffic(100, 35);
      repeat (3000) @(posedge clk);
    end
    payload_pct = 0;
    waited = 0;
    while ((transmit_pending || receive_pending) && waited < PAYLOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    wait_drained();
    repeat (4) @(posedge clk);

    $display("phase: uncorrectable segment header");
    set_traffic(100, 100);
    repeat (200) @(posedge clk);
    do begin
      @(posedge clk);
      #3;
    end while (!(u_flit_unpacker.in_valid_q && int'(u_flit_unpacker.phase_q) == 0 &&
                 u_flit_unpacker.in_payload_q[0][QWORD_W-1:0] != '0));
    header_double_sent = 1'b1;
    lockstep_on = 1'b0;
    tb_beat_word = u_flit_unpacker.in_payload_q;
    tb_beat_word[0][2] = ~tb_beat_word[0][2];
    tb_beat_word[0][41] = ~tb_beat_word[0][41];
    force u_flit_unpacker.in_payload_q = tb_beat_word;
    #1 release u_flit_unpacker.in_payload_q;
    @(posedge clk);
    #2;
    header_checks++;
    if (!up_fsm_loss) fail("no loss request after an uncorrectable header");
    for (int wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
      @(posedge clk);
      #2;
      header_checks++;
      if (!up_fsm_loss) fail("loss request dropped before the cut");
      header_checks++;
      if (up_vb_write != '0) fail("entry written after an uncorrectable header");
    end
    cut_session();
    #2;
    header_checks++;
    if (up_fsm_loss) fail("loss request held after the cut");
    header_double_sent = 1'b0;
    set_traffic(0, 0);
    repeat (3000) @(posedge clk);
  endtask

  task automatic check_payload_flips();
    int unsigned missed;
    missed = 0;
    for (int target = 0; target < PAYLOAD_TARGETS; target++) begin
      $display("payload target %0d: %0d flips", target, payload_hits[target]);
      missed += int'(payload_hits[target] < 3);
    end
    $display("packer: %0d flips, %0d single errors at the retry transmitter", transmit_flips,
             transmit_events);
    $display("receive side: %0d flips, %0d corrections", receive_flips, receive_events);
    $display("uncorrectable header: %0d checks", header_checks);
    if (missed != 0) fail("a payload register or array was hit fewer than three times");
    if (transmit_flips + receive_flips < 300) fail("too few payload flips");
    if (transmit_flips != transmit_events) fail("packer flips and single errors differ");
    if (receive_flips != receive_events) fail("receive flips and corrections differ");
    if (transmit_pending || receive_pending) fail("a flip was still pending at the end");
    if (header_checks == 0) fail("uncorrectable header case not checked");
  endtask

  initial begin
    int unsigned seed;
    real         efficiency;
    int unsigned reports_before[NUM_VC];
    int unsigned cuts_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($test$plusargs("upset")) begin
      upset_on  = 1'b1;
      upset_pct = 20;
    end
    if ($test$plusargs("payload")) begin
      payload_on  = 1'b1;
      payload_pct = 30;
    end
    fsm_cut            = 1'b0;
    fsm_link_up        = 1'b0;
    reg_ta_max_seg     = SEG_LEN_W'(MAX_SEG_BEATS);
    rr_ta_credit_valid = 1'b0;
    rr_ta_credit_vc    = '0;
    rr_ta_credit_count = '0;
    rr_up_valid        = 1'b0;
    rr_up_beat_idx     = '0;
    rr_up_payload      = '0;
    br_ta_offer        = '0;
    br_pk_beat         = '0;
    br_vb_ready        = '0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      freed_model[vc]     = is_stream(vc) ? CREDIT_W'(RX_DEPTH - 1) : CREDIT_W'(RX_DEPTH);
      header_reported[vc] = '0;
      last_eop[vc]        = 1'b1;
      generate_on[vc]     = 1'b0;
    end
    repeat (5) @(posedge clk);
    #2;
    rst_n   = 1'b1;
    link_up = 1'b1;

    if (payload_on) begin
      payload_phases();
    end else begin
      // mixed traffic, random rates, idle flits, gaps and lost reports
      $display("phase: mixed traffic");
      idle_pct  = 10;
      stall_pct = 20;
      gap_pct   = 20;
      drop_pct  = 3;
      set_traffic(0, 0);
      repeat (3000) @(posedge clk);
      #2 reg_ta_max_seg = 4'd3;
      set_traffic(0, 0);
      repeat (2000) @(posedge clk);
      #2 reg_ta_max_seg = 4'd0;
      repeat (1000) @(posedge clk);
      #2 reg_ta_max_seg = 4'd15;
      set_traffic(0, 0);
      repeat (3000) @(posedge clk);

      // every channel busy, no idle flits, no gaps
      $display("phase: efficiency");
      idle_pct  = 0;
      stall_pct = 0;
      gap_pct   = 0;
      drop_pct  = 0;
      flag_pct  = 0;
      set_traffic(100, 100);
      repeat (500) @(posedge clk);
      measure = 1'b1;
      repeat (4000) @(posedge clk);
      measure = 1'b0;
      efficiency = real'(measure_beats) / real'(measure_cycles);
      $display("window: %0d idle flits, %0d padding qwords", measure_idle, measure_pad);
      $display("payload efficiency: %0d beats in %0d cycles, %0.3f beats per cycle", measure_beats,
               measure_cycles, efficiency);
      if (efficiency < 0.85) fail("payload efficiency below 0.85 beats per cycle");

      flag_pct = 15;

      // design review case R1: two channels free credits in the same cycles
      $display("phase: two busy channels");
      for (int vc = 0; vc < NUM_VC; vc++) reports_before[vc] = reports_sent[vc];
      generate_on[0] = 1'b0;
      generate_on[1] = 1'b0;
      repeat (3000) @(posedge clk);
      for (int vc = 2; vc < NUM_VC; vc++) begin
        $display("vc %0d: %0d reports in the phase", vc, reports_sent[vc] - reports_before[vc]);
        if (reports_sent[vc] - reports_before[vc] < 100)
          fail($sformatf("vc %0d: too few credit reports", vc));
      end

      // cut in the middle of traffic
      $display("phase: cut mid-stream");
      idle_pct  = 10;
      stall_pct = 20;
      gap_pct   = 10;
      set_traffic(0, 0);
      repeat (1500) @(posedge clk);
      cut_session();
      repeat (3000) @(posedge clk);

      // cut with a full stream buffer
      $display("phase: cut with a full stream buffer");
      set_traffic(100, 100);
      ready_pct[2]    = 0;
      long_packets[2] = 1'b1;
      repeat (1500) @(posedge clk);
      cut_session();
      repeat (200) @(posedge clk);
      ready_pct[2]    = 100;
      long_packets[2] = 1'b0;
      repeat (3000) @(posedge clk);

      // two cuts with a stalled sink: the reserve must be back before the second one
      $display("phase: two cuts with a stalled sink");
      cuts_before     = withheld_cuts;
      ready_pct[2]    = 0;
      long_packets[2] = 1'b1;
      repeat (1500) @(posedge clk);
      cut_session();
      for (int round = 0; round < 3; round++) begin
        #2 ready_pct[2] = 100;
        @(posedge clk);
        #2 ready_pct[2] = 0;
        repeat (20) @(posedge clk);
      end
      repeat (1500) @(posedge clk);
      cut_session();
      repeat (200) @(posedge clk);
      if (withheld_cuts - cuts_before < 2) fail("the second cut did not find a full stream buffer");
      ready_pct[2]    = 100;
      long_packets[2] = 1'b0;
      repeat (3000) @(posedge clk);
    end

    wait_drained();
    upset_on = 1'b0;
    repeat (3) @(posedge clk);
    check_upsets();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      $display("vc %0d: %0d entries checked, %0d abort markers", vc, checked[vc], aborts_seen[vc]);
      if (checked[vc] < 2000) fail($sformatf("vc %0d: too few entries checked", vc));
    end
    if (payload_on) begin
      check_payload_flips();
    end else begin
      if (aborts_seen[2] + aborts_seen[3] == 0) fail("no abort marker seen");
      $display("%0d cuts found a full stream buffer", withheld_cuts);
      if (withheld_cuts == 0) fail("no cut found a full stream buffer");
      if (output_singles + packer_singles != 0)
        fail("single errors delivered without a flipped bit");
    end
    $display("%0d DATA flits, %0d IDLE flits", data_flits, idle_flits);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(MAX_CYCLES * 10);
    $error("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule

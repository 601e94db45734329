module ptd_axi_mgr
  import ptd_pkg::*;
(
    input logic clk,
    input ptd_pkg::rst_tree_t rst_n,
    // axi manager port
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic [3:0] m_axi_awregion,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic [3:0] m_axi_arregion,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    // outgoing channel port (responses)
    output txc_offer_t br_ta_offer,
    output txc_beat_t br_pk_beat,
    input logic ta_br_grant,
    input logic [SEG_LEN_W-1:0] ta_br_grant_len,
    input logic pk_br_pop,
    // incoming receive buffer (requests)
    // verilator lint_off UNUSEDSIGNAL
    input rx_entry_t vb_br_entry,  // stream fields of the tag do not apply
    // verilator lint_on UNUSEDSIGNAL
    input logic vb_br_valid,
    output logic br_vb_ready,
    // control
    input logic fsm_cut,
    input logic fsm_rx_restart,
    input logic fsm_link_up,
    // verilator lint_off UNUSEDSIGNAL
    input logic fsm_failed,
    // verilator lint_on UNUSEDSIGNAL
    output logic [1:0] br_reg_corrected,
    output logic [1:0] br_reg_uncorrectable,
    output logic br_fsm_loss,
    output logic br_reg_mismatch
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned TRACK_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned BURST_W = 9;
  localparam int unsigned RSP_DEPTH = INGRESS_DEPTH;
  localparam int unsigned HDR_WORDS = 2;
  localparam int unsigned FLAG_USED_W = AXI_STRB_W + 3;
  localparam int unsigned DATA_CODE_W = QWORDS_PER_BEAT * CODE_W;
  localparam int unsigned IN_CODE_W = DATA_CODE_W + ECC_W + FLAG_USED_W;
  localparam int unsigned W_WORDS = QWORDS_PER_BEAT + 1;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic loss;
    logic lost;
  } ecc_t;

  typedef struct packed {
    logic valid;
    logic last;
  } w_port_t;

  typedef struct packed {
    logic select_r;
    logic rready;
    logic bready;
  } rsp_port_t;

  localparam rsp_port_t RSP_PORT_RESET = '{select_r: 1'b1, rready: 1'b0, bready: 1'b0};

  // outstanding and orphaned count of one id
  typedef struct packed {
    logic [TRACK_W-1:0] count;
    logic [TRACK_W-1:0] orphan;
  } track_t;

  // request ingress
  logic in_valid, in_pop, in_bad, in_report, in_head_corrected, in_push_corrected;
  logic in_sop, in_kind;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic in_eop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXI_ID_W-1:0] in_id;
  logic [7:0] in_len;
  logic [IN_CODE_W-1:0] in_head_code;
  logic in_reg_mismatch;

  // address and write data in code words
  logic [HDR_WORDS*CODE_W-1:0] ar_code_q, aw_code_q;
  logic [IN_CODE_W-1:0] w_code_q;
  logic [W_WORDS*CODE_W-1:0] w_full;
  logic [HDR_WORDS*QWORD_W-1:0] ar_data, aw_data;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved, response and last bits of the flag
  logic [W_WORDS*QWORD_W-1:0] w_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HDR_WORDS-1:0] ar_single, ar_double, aw_single, aw_double;
  logic [W_WORDS-1:0] w_single, w_double;
  /* verilator lint_off UNUSEDSIGNAL */  // only the address channel fields are driven
  mm_hdr_t ar_hdr, aw_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_take, aw_take, w_take, port_single, port_double;
  ecc_t ecc_q, ecc_d;
  logic rsp_corrected, rsp_uncorrectable, rsp_loss;

  // address and write ports
  logic ar_valid_d, aw_valid_d, ar_valid_en, aw_valid_en;
  w_port_t w_port_q, w_port_d;
  logic w_port_en;

  // write packet toward the fabric
  logic w_open_q, filler_q, w_open_d, filler_d, w_packet_en;
  logic [BURST_W-1:0] w_left_q, w_left_d;

  // outstanding and orphaned transactions
  track_t [IDS-1:0] read_track_q, read_track_d, write_track_q, write_track_d;
  logic read_track_en, write_track_en;
  logic [TRACK_W-1:0] read_total_q, write_total_q, write_orphan_total_q;
  logic [TRACK_W-1:0] read_total_next, write_total_next, write_orphan_total_next;

  logic hold, ar_free, aw_free, w_free;
  logic session_q, session_d;
  logic ar_load, aw_load, w_load, fill_load;
  logic r_take, b_take, r_orphan, b_orphan, r_done;
  rsp_port_t rsp_port_q, rsp_port_d;
  logic rsp_room_next;

  // upset reports
  logic [2:0] ar_valid_mismatch, aw_valid_mismatch, w_port_mismatch;
  logic [2:0] w_open_mismatch, w_left_mismatch, filler_mismatch, rsp_port_mismatch;
  logic [2:0] session_mismatch;
  logic [2:0] read_track_mismatch, write_track_mismatch;
  logic [2:0] read_total_mismatch, write_total_mismatch, write_orphan_total_mismatch;
  logic [2:0] ar_id_mismatch, aw_id_mismatch, ecc_mismatch;
  logic rsp_reg_mismatch;

  ptd_axi_mgr_req #(
      .DEPTH    (IN_DEPTH),
      .CODE_BITS(IN_CODE_W)
  ) u_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .vb_br_entry   (vb_br_entry),
      .vb_br_valid   (vb_br_valid),
      .br_vb_ready   (br_vb_ready),
      .pop           (in_pop),
      .head_valid    (in_valid),
      .head_sop      (in_sop),
      .head_eop      (in_eop),
      .head_kind     (in_kind),
      .head_id       (in_id),
      .head_len      (in_len),
      .head_code     (in_head_code),
      .head_bad      (in_bad),
      .head_report   (in_report),
      .head_corrected(in_head_corrected),
      .fsm_cut       (fsm_rx_restart),
      .push_corrected(in_push_corrected),
      .reg_mismatch  (in_reg_mismatch)
  );

  // Requests taken in LINK_UP wait for the session to start, because a LINK_UP step that ends without one
  // takes them back, and their responses must not reach the next session.
  assign session_d = fsm_link_up || (session_q && !fsm_cut);

  ptd_tmr_reg u_session (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (session_d),
      .q       (session_q),
      .mismatch(session_mismatch)
  );

  // dispatch by kind, new requests wait for every orphaned write
  assign hold = fsm_rx_restart || !session_q || filler_q || write_orphan_total_q != '0 || in_bad;
  assign ar_free = !m_axi_arvalid || m_axi_arready;
  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign w_free = !m_axi_wvalid || m_axi_wready;

  assign ar_load = in_valid && !hold && in_kind == KIND_READ && ar_free &&
      read_total_q < TRACK_W'(AXI_OUTSTANDING);
  assign aw_load = in_valid && !hold && in_kind == KIND_WRITE && in_sop && !w_open_q &&
      aw_free && write_total_q < TRACK_W'(AXI_OUTSTANDING);
  assign w_load = in_valid && !hold && in_kind == KIND_WRITE && !in_sop && w_open_q && w_free;
  assign fill_load = filler_q && w_free;
  assign in_pop = ar_load || aw_load || w_load;

  // address channels
  assign ar_valid_d = ar_load;
  assign ar_valid_en = ar_load || m_axi_arready;

  ptd_tmr_reg u_ar_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (ar_valid_en),
      .d       (ar_valid_d),
      .q       (m_axi_arvalid),
      .mismatch(ar_valid_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(AXI_ID_W)
  ) u_ar_id (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (ar_load),
      .d       (in_id),
      .q       (m_axi_arid),
      .mismatch(ar_id_mismatch)
  );

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_code_q <= in_head_code[HDR_WORDS*CODE_W-1:0];
    end
  end

  assign ar_hdr = mm_hdr_t'({(BEAT_W - HDR_WORDS * QWORD_W)'(0), ar_data});
  assign m_axi_araddr = ar_hdr.addr;
  assign m_axi_arlen = ar_hdr.len;
  assign m_axi_arsize = ar_hdr.size;
  assign m_axi_arburst = ar_hdr.burst;
  assign m_axi_arlock = ar_hdr.lock;
  assign m_axi_arcache = ar_hdr.cache;
  assign m_axi_arprot = ar_hdr.prot;
  assign m_axi_arqos = ar_hdr.qos;
  assign m_axi_arregion = ar_hdr.region;

  assign aw_valid_d = aw_load;
  assign aw_valid_en = aw_load || m_axi_awready;

  ptd_tmr_reg u_aw_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (aw_valid_en),
      .d       (aw_valid_d),
      .q       (m_axi_awvalid),
      .mismatch(aw_valid_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(AXI_ID_W)
  ) u_aw_id (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (aw_load),
      .d       (in_id),
      .q       (m_axi_awid),
      .mismatch(aw_id_mismatch)
  );

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_code_q <= in_head_code[HDR_WORDS*CODE_W-1:0];
    end
  end

  assign aw_hdr = mm_hdr_t'({(BEAT_W - HDR_WORDS * QWORD_W)'(0), aw_data});
  assign m_axi_awaddr = aw_hdr.addr;
  assign m_axi_awlen = aw_hdr.len;
  assign m_axi_awsize = aw_hdr.size;
  assign m_axi_awburst = aw_hdr.burst;
  assign m_axi_awlock = aw_hdr.lock;
  assign m_axi_awcache = aw_hdr.cache;
  assign m_axi_awprot = aw_hdr.prot;
  assign m_axi_awqos = aw_hdr.qos;
  assign m_axi_awregion = aw_hdr.region;

  for (genvar q = 0; q < HDR_WORDS; q++) begin : g_addr_ecc
    ptd_secded_dec u_ar_dec (
        .code  (ar_code_q[q*CODE_W+:CODE_W]),
        .data  (ar_data[q*QWORD_W+:QWORD_W]),
        .single(ar_single[q]),
        .double(ar_double[q])
    );

    ptd_secded_dec u_aw_dec (
        .code  (aw_code_q[q*CODE_W+:CODE_W]),
        .data  (aw_data[q*QWORD_W+:QWORD_W]),
        .single(aw_single[q]),
        .double(aw_double[q])
    );
  end

  // write data, zero-strobe beats finish a burst cut short
  always_comb begin
    w_port_d.valid = fill_load || w_load;
    w_port_d.last  = w_port_q.last;
    if (fill_load || w_load) w_port_d.last = w_left_q == BURST_W'(1);
  end

  assign w_port_en = fill_load || w_load || m_axi_wready;
  assign m_axi_wvalid = w_port_q.valid;
  assign m_axi_wlast = w_port_q.last;

  ptd_tmr_reg #(
      .WIDTH($bits(w_port_t))
  ) u_w_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (w_port_en),
      .d       (w_port_d),
      .q       (w_port_q),
      .mismatch(w_port_mismatch)
  );

  // the all-zero word is a code word, so a filler beat needs no encoder
  always_ff @(posedge clk) begin
    if (fill_load) begin
      w_code_q <= '0;
    end else if (w_load) begin
      w_code_q <= in_head_code;
    end
  end

  assign w_full = {
    w_code_q[IN_CODE_W-1-:ECC_W],
    {(QWORD_W - FLAG_USED_W) {1'b0}},
    w_code_q[DATA_CODE_W+:FLAG_USED_W],
    w_code_q[DATA_CODE_W-1:0]
  };

  for (genvar q = 0; q < W_WORDS; q++) begin : g_w_ecc
    ptd_secded_dec u_dec (
        .code  (w_full[q*CODE_W+:CODE_W]),
        .data  (w_data[q*QWORD_W+:QWORD_W]),
        .single(w_single[q]),
        .double(w_double[q])
    );
  end

  // An uncorrectable W beat goes out with null strobes, so it writes nothing. The value on the
  // pins then changes under WVALID, which is still better than writing corrupted bytes.
  assign m_axi_wdata = w_data[BEAT_W-1:0];
  assign m_axi_wstrb = |w_double ? '0 : w_data[BEAT_W+:AXI_STRB_W];

  // write packet and filler state
  always_comb begin
    w_open_d = w_open_q;
    w_left_d = w_left_q;
    filler_d = filler_q;
    if (aw_load) begin
      w_open_d = 1'b1;
      w_left_d = BURST_W'(in_len) + 1'b1;
    end else if (w_load || fill_load) begin
      w_open_d = w_left_q != BURST_W'(1);
      w_left_d = w_left_q - 1'b1;
    end
    if (fill_load && w_left_q == BURST_W'(1)) begin
      filler_d = 1'b0;
    end else if (fsm_rx_restart && (w_open_q || aw_load)) begin
      filler_d = 1'b1;
    end
  end

  assign w_packet_en = aw_load || w_load || fill_load || fsm_rx_restart;

  ptd_tmr_reg u_w_open (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (w_packet_en),
      .d       (w_open_d),
      .q       (w_open_q),
      .mismatch(w_open_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(BURST_W)
  ) u_w_left (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (w_packet_en),
      .d       (w_left_d),
      .q       (w_left_q),
      .mismatch(w_left_mismatch)
  );

  ptd_tmr_reg u_filler (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (w_packet_en),
      .d       (filler_d),
      .q       (filler_q),
      .mismatch(filler_mismatch)
  );

  // fabric responses, one channel per cycle
  assign r_take   = m_axi_rvalid && m_axi_rready;
  assign b_take   = m_axi_bvalid && m_axi_bready;
  assign r_orphan = read_track_q[m_axi_rid].orphan != '0;
  assign b_orphan = write_track_q[m_axi_bid].orphan != '0;
  assign r_done   = r_take && m_axi_rlast;

  always_comb begin
    rsp_port_d.select_r = rsp_port_q.select_r;
    if (rsp_port_q.select_r) begin
      if ((r_take || !m_axi_rvalid) && m_axi_bvalid) rsp_port_d.select_r = 1'b0;
    end else begin
      if ((b_take || !m_axi_bvalid) && m_axi_rvalid) rsp_port_d.select_r = 1'b1;
    end
    rsp_port_d.rready = 1'b0;
    rsp_port_d.bready = 1'b0;
    if (rsp_room_next) begin
      if (rsp_port_q.select_r) begin
        rsp_port_d.rready = !((r_take || !m_axi_rvalid) && m_axi_bvalid);
        rsp_port_d.bready = (r_take || !m_axi_rvalid) && m_axi_bvalid;
      end else begin
        rsp_port_d.bready = !((b_take || !m_axi_bvalid) && m_axi_rvalid);
        rsp_port_d.rready = (b_take || !m_axi_bvalid) && m_axi_rvalid;
      end
    end
  end

  assign m_axi_rready = rsp_port_q.rready;
  assign m_axi_bready = rsp_port_q.bready;

  ptd_tmr_reg #(
      .WIDTH($bits(rsp_port_t)),
      .RESET(RSP_PORT_RESET)
  ) u_rsp_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (rsp_port_d),
      .q       (rsp_port_q),
      .mismatch(rsp_port_mismatch)
  );

  // queued responses restart with the transmit side at the cut, the request side with the receive side
  ptd_axi_mgr_rsp #(
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       ((r_take && !r_orphan) || (b_take && !b_orphan)),
      .push_b           (b_take),
      .push_id          (b_take ? m_axi_bid : m_axi_rid),
      .push_data        (m_axi_rdata),
      .push_resp        (b_take ? m_axi_bresp : m_axi_rresp),
      .push_last        (m_axi_rlast),
      .room_next        (rsp_room_next),
      .br_ta_offer      (br_ta_offer),
      .br_pk_beat       (br_pk_beat),
      .ta_br_grant      (ta_br_grant),
      .ta_br_grant_len  (ta_br_grant_len),
      .pk_br_pop        (pk_br_pop),
      .fsm_cut          (fsm_cut),
      .reg_corrected    (rsp_corrected),
      .reg_uncorrectable(rsp_uncorrectable),
      .reg_loss         (rsp_loss),
      .reg_mismatch     (rsp_reg_mismatch)
  );

  // outstanding counts per id, no request is loaded in the cut cycle
  always_comb begin
    read_total_next = read_total_q + TRACK_W'(ar_load) - TRACK_W'(r_done);
    write_total_next = write_total_q + TRACK_W'(aw_load) - TRACK_W'(b_take);
    write_orphan_total_next = write_orphan_total_q - TRACK_W'(b_take && b_orphan);
    if (fsm_rx_restart) write_orphan_total_next = write_total_next;
  end

  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      logic ar_hit, r_hit, aw_hit, b_hit;
      ar_hit = ar_load && in_id == AXI_ID_W'(i);
      r_hit = r_done && m_axi_rid == AXI_ID_W'(i);
      aw_hit = aw_load && in_id == AXI_ID_W'(i);
      b_hit = b_take && m_axi_bid == AXI_ID_W'(i);
      read_track_d[i].count = read_track_q[i].count + TRACK_W'(ar_hit) - TRACK_W'(r_hit);
      read_track_d[i].orphan = read_track_q[i].orphan -
          TRACK_W'(r_hit && read_track_q[i].orphan != '0);
      if (fsm_rx_restart) read_track_d[i].orphan = read_track_d[i].count;
      write_track_d[i].count = write_track_q[i].count + TRACK_W'(aw_hit) - TRACK_W'(b_hit);
      write_track_d[i].orphan = write_track_q[i].orphan -
          TRACK_W'(b_hit && write_track_q[i].orphan != '0);
      if (fsm_rx_restart) write_track_d[i].orphan = write_track_d[i].count;
    end
  end

  assign read_track_en  = fsm_rx_restart || ar_load || r_done;
  assign write_track_en = fsm_rx_restart || aw_load || b_take;

  ptd_tmr_reg #(
      .WIDTH(TRACK_W)
  ) u_read_total (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (read_total_next),
      .q       (read_total_q),
      .mismatch(read_total_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(TRACK_W)
  ) u_write_total (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (write_total_next),
      .q       (write_total_q),
      .mismatch(write_total_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH(TRACK_W)
  ) u_write_orphan_total (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (write_orphan_total_next),
      .q       (write_orphan_total_q),
      .mismatch(write_orphan_total_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(read_track_q))
  ) u_read_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (read_track_en),
      .d       (read_track_d),
      .q       (read_track_q),
      .mismatch(read_track_mismatch)
  );

  ptd_tmr_reg #(
      .WIDTH($bits(write_track_q))
  ) u_write_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (write_track_en),
      .d       (write_track_d),
      .q       (write_track_q),
      .mismatch(write_track_mismatch)
  );

  // ecc events of the request side, an uncorrectable word holds dispatch until the cut
  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign port_single = (ar_take && |ar_single) || (aw_take && |aw_single) || (w_take && |w_single);
  assign port_double = (ar_take && |ar_double) || (aw_take && |aw_double) || (w_take && |w_double);

  always_comb begin
    ecc_d.corrected = (in_pop && in_head_corrected) || in_push_corrected || port_single;
    ecc_d.uncorrectable = (in_report && !ecc_q.lost) || port_double;
    ecc_d.loss = (in_report || port_double) && !ecc_q.lost;
    ecc_d.lost = !fsm_rx_restart && (ecc_q.lost || in_report || port_double);
  end

  ptd_tmr_reg #(
      .WIDTH($bits(ecc_t))
  ) u_ecc (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (1'b1),
      .d       (ecc_d),
      .q       (ecc_q),
      .mismatch(ecc_mismatch)
  );

  // request and response sides are separate decoders, and the counters add them
  assign br_reg_corrected = {rsp_corrected, ecc_q.corrected};
  assign br_reg_uncorrectable = {rsp_uncorrectable, ecc_q.uncorrectable};
  assign br_fsm_loss = ecc_q.loss || rsp_loss;

  assign br_reg_mismatch = |{ar_valid_mismatch, aw_valid_mismatch, w_port_mismatch,
      w_open_mismatch, w_left_mismatch, filler_mismatch, session_mismatch, rsp_port_mismatch,
      read_total_mismatch, write_total_mismatch, write_orphan_total_mismatch, read_track_mismatch,
      write_track_mismatch, ar_id_mismatch, aw_id_mismatch, ecc_mismatch} || in_reg_mismatch ||
      rsp_reg_mismatch;

endmodule

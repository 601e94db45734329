  import tb_pkg::*;
  import ptd_pkg::*;

  localparam int CodeBits = 72;
  localparam int FlagBits = 35;
  localparam int CheckBits = 8;
  localparam int ResidueQwords = 14;
  localparam int ParseData = 1;
  localparam int ParseFlag = 2;

  // sites of both builds, then four per stream channel, then the memory-mapped ones
  localparam int SiteResidue = 0;
  localparam int SiteStore = 1;
  localparam int SiteStoreTail = 2;
  localparam int SiteDelivery = 3;
  localparam int SiteUnpackerInput = 4;
  localparam int SiteAssembly = 5;
  localparam int SiteEntryData = 6;
  localparam int SiteOutputStage = 7;
  localparam int SiteStream = 11;
  localparam int StreamTxHead = 0;
  localparam int StreamTxTail = 1;
  localparam int StreamRxOut = 2;
  localparam int StreamRxSkid = 3;
  localparam int SiteEntryFlag = SiteStream + 4 * Streams;
  localparam int SiteArCode = SiteEntryFlag + 1;
  localparam int SiteAwCode = SiteEntryFlag + 2;
  localparam int SiteWCode = SiteEntryFlag + 3;
  localparam int SiteStageHead = SiteEntryFlag + 4;
  localparam int SiteStageTail = SiteEntryFlag + 5;
  localparam int SiteRCode = SiteEntryFlag + 6;
  localparam int Sites = HasAxi ? SiteEntryFlag + 7 : SiteEntryFlag;
  localparam int MaxSites = 32;

  typedef struct packed {
    beat_code_t   data;
    rx_tag_code_t tag;
  } output_word_t;

  typedef struct packed {
    logic [7:0] flag_check;
    logic [2:0] flag;
    beat_code_t data;
  } stage_word_t;

  logic [1:0][MaxSites-1:0] live;

  // one request at a time per die
  event flip_go[2];
  int flip_site[2];
  int unsigned flip_pick[2];
  int unsigned flip_bit[2];
  int taken[2] = '{0, 0};

  function automatic string site_name(input int site);
    if (site >= SiteStream && site < SiteEntryFlag)
      case ((site - SiteStream) % 4)
        StreamTxHead: return $sformatf("axis_tx%0d stage head", (site - SiteStream) / 4);
        StreamTxTail: return $sformatf("axis_tx%0d stage tail", (site - SiteStream) / 4);
        StreamRxOut: return $sformatf("axis_rx%0d output", (site - SiteStream) / 4);
        default: return $sformatf("axis_rx%0d skid", (site - SiteStream) / 4);
      endcase
    if (site >= SiteOutputStage && site < SiteStream)
      return $sformatf("rx_vc_buffer%0d output stage", site - SiteOutputStage);
    case (site)
      SiteResidue: return "packer residue";
      SiteStore: return "retry_rx flit store";
      SiteStoreTail: return "retry_rx tail store";
      SiteDelivery: return "retry_rx delivery";
      SiteUnpackerInput: return "unpacker input";
      SiteAssembly: return "unpacker assembly";
      SiteEntryData: return "unpacker entry data";
      SiteEntryFlag: return "unpacker entry flag";
      SiteArCode: return "axi_mgr AR code";
      SiteAwCode: return "axi_mgr AW code";
      SiteWCode: return "axi_mgr W code";
      SiteStageHead: return "axi_mgr response stage head";
      SiteStageTail: return "axi_mgr response stage tail";
      SiteRCode: return "axi_sub R code";
      default: return "?";
    endcase
  endfunction

  // words before the retry transmitter are counted there, all others by a buffer or bridge decoder
  function automatic int site_counter(input int site);
    if (site >= SiteStream && site < SiteEntryFlag)
      return (site - SiteStream) % 4 <= StreamTxTail ? CountReplayCorrect : CountBufferCorrect;
    if (site == SiteResidue || site == SiteStageHead || site == SiteStageTail)
      return CountReplayCorrect;
    return CountBufferCorrect;
  endfunction

  // A flag qword keeps only its strobe, response and last bits in a memory-mapped buffer and in the
  // manager's input array, so a word that may be a flag is flipped in those bits or its check bits.
  function automatic int code_bit(input int unsigned draw, input bit stored_only);
    int position;
    if (!stored_only) return int'(draw % CodeBits);
    position = int'(draw % (FlagBits + CheckBits));
    return position < FlagBits ? position : 64 + position - FlagBits;
  endfunction

  function automatic output_word_t flip_output_word(
      input output_word_t word, input int unsigned pick, input int unsigned draw);
    int qword;
    qword = int'(pick % (QWORDS_PER_BEAT + 1));
    if (qword == QWORDS_PER_BEAT) word.tag[draw%$bits(rx_tag_code_t)] ^= 1'b1;
    else word.data[qword][draw%CodeBits] ^= 1'b1;
    return word;
  endfunction

  // a data code or the tag, and on a memory-mapped channel also the flag
  function automatic rx_entry_t flip_entry(input rx_entry_t entry, input bit mapped,
                                           input int unsigned pick, input int unsigned draw);
    int field;
    field = int'(pick % (mapped ? QWORDS_PER_BEAT + 2 : QWORDS_PER_BEAT + 1));
    if (field < QWORDS_PER_BEAT) entry.data[field][draw%CodeBits] ^= 1'b1;
    else if (field == QWORDS_PER_BEAT) entry.tag[draw%$bits(rx_tag_code_t)] ^= 1'b1;
    else entry.flag[code_bit(draw, 1'b1)] ^= 1'b1;
    return entry;
  endfunction

  // inverts one bit of a live word of the site until the design next writes it, called on a falling edge
  task automatic flip(input int die, input int site, input int unsigned pick,
                      input int unsigned draw);
    int prior;
    prior = taken[die];
    flip_site[die] = site;
    flip_pick[die] = pick;
    flip_bit[die] = draw;
    ->flip_go[die];
    #2;
    if (taken[die] != prior + 1) $error("die %0d: %s took no flip", die, site_name(site));
  endtask

  `define TB_PAYLOAD_FORCE(PATH, WORD) \
  force g_die[d].u_dut.PATH = WORD; \
  #1 release g_die[d].u_dut.PATH;

  for (genvar d = 0; d < 2; d++) begin : g_payload
    qword_code_t [ResidueQwords-1:0] residue_word;
    logic [1:0][2:0][QWORDS_PER_BEAT-1:0][CodeBits-1:0] store_word;
    logic [1:0][2:0][CodeBits-1:0] tail_word;
    beat_code_t delivery_word;
    beat_code_t input_word;
    beat_code_t assembly_word;
    beat_code_t entry_word;
    logic store_active;
    logic [1:0] store_first;
    logic store_sel;
    int lanes;
    int beat;
    int qword;

    // flit under delivery, or the flit accepted for delivery in this cycle
    assign store_active = g_die[d].u_dut.u_link_core.u_retry_rx.dl_q.active ||
        g_die[d].u_dut.u_link_core.u_retry_rx.deliver;
    assign store_first = g_die[d].u_dut.u_link_core.u_retry_rx.dl_q.active ?
        g_die[d].u_dut.u_link_core.u_retry_rx.dl_q.next : 2'd0;
    assign store_sel = g_die[d].u_dut.u_link_core.u_retry_rx.dl_q.active ?
        g_die[d].u_dut.u_link_core.u_retry_rx.dl_q.sel :
        g_die[d].u_dut.u_link_core.u_retry_rx.chk_q.sel;

    assign live[d][SiteResidue] = g_die[d].u_dut.u_link_core.u_flit_packer.count_q != 0;
    assign live[d][SiteStore] = store_active && store_first <= 2'd2;
    assign live[d][SiteStoreTail] = store_active;
    assign live[d][SiteDelivery] = g_die[d].u_dut.u_link_core.u_retry_rx.rr_up_valid;
    assign live[d][SiteUnpackerInput] = g_die[d].u_dut.u_link_core.u_flit_unpacker.in_valid_q;
    assign live[d][SiteAssembly] =
        int'(g_die[d].u_dut.u_link_core.u_flit_unpacker.phase_q) == ParseFlag ||
        (int'(g_die[d].u_dut.u_link_core.u_flit_unpacker.phase_q) == ParseData &&
         g_die[d].u_dut.u_link_core.u_flit_unpacker.slot_q != 0);
    assign live[d][SiteEntryData] = g_die[d].u_dut.u_link_core.u_flit_unpacker.write_q != 0;

    initial
      if ($bits(g_die[d].u_dut.u_link_core.u_flit_packer.residue_q) != $bits(residue_word))
        $error("packer residue is not the width that the injector expects");

    // packer residue, below the count
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteResidue) begin
        taken[d]++;
        residue_word = g_die[d].u_dut.u_link_core.u_flit_packer.residue_q;
        residue_word[flip_pick[d]%g_die[d].u_dut.u_link_core.u_flit_packer.count_q]
            [flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_flit_packer.residue_q, residue_word)
      end
    end

    // retry receiver, beats of the flit still to be delivered
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteStore) begin
        taken[d]++;
        beat = int'(store_first) + int'(flip_pick[d] % (3 - store_first));
        qword = int'((flip_pick[d] / 4) % QWORDS_PER_BEAT);
        store_word = g_die[d].u_dut.u_link_core.u_retry_rx.store_q;
        store_word[store_sel][beat][qword][code_bit(flip_bit[d], HasAxi)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_retry_rx.store_q, store_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteStoreTail) begin
        taken[d]++;
        tail_word = g_die[d].u_dut.u_link_core.u_retry_rx.store_tail_q;
        tail_word[store_sel][flip_pick[d]%3][code_bit(flip_bit[d], HasAxi)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_retry_rx.store_tail_q, tail_word)
      end
    end

    // qword 3 of beat 3 is the flit header and CRC, which no decoder reads
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteDelivery) begin
        taken[d]++;
        lanes = g_die[d].u_dut.u_link_core.u_retry_rx.rr_up_beat_idx == 2'd3 ? 3 : 4;
        delivery_word = g_die[d].u_dut.u_link_core.u_retry_rx.up_payload_q;
        delivery_word[flip_pick[d]%lanes][code_bit(flip_bit[d], HasAxi)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_retry_rx.up_payload_q, delivery_word)
      end
    end

    // unpacker
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteUnpackerInput) begin
        taken[d]++;
        lanes = g_die[d].u_dut.u_link_core.u_flit_unpacker.in_beat_idx_q == 2'd3 ? 3 : 4;
        input_word = g_die[d].u_dut.u_link_core.u_flit_unpacker.in_payload_q;
        input_word[flip_pick[d]%lanes][code_bit(flip_bit[d], HasAxi)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_flit_unpacker.in_payload_q, input_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteAssembly) begin
        taken[d]++;
        lanes = int'(g_die[d].u_dut.u_link_core.u_flit_unpacker.phase_q) == ParseFlag ?
            QWORDS_PER_BEAT : int'(g_die[d].u_dut.u_link_core.u_flit_unpacker.slot_q);
        assembly_word = g_die[d].u_dut.u_link_core.u_flit_unpacker.assembly_q;
        assembly_word[flip_pick[d]%lanes][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_flit_unpacker.assembly_q, assembly_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteEntryData) begin
        taken[d]++;
        entry_word = g_die[d].u_dut.u_link_core.u_flit_unpacker.entry_data_q;
        entry_word[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_flit_unpacker.entry_data_q, entry_word)
      end
    end

    // receive buffer output stages
    for (genvar v = 0; v < 4; v++) begin : g_vc
      rx_code_entry_t [1:0] stage_word;
      rx_entry_t stage_entry;
      bit held;
      int count;
      int index;

      // A head that was presented and not taken must hold steady under the buffer checker, so it is
      // left alone in the cycle after such a stall.
      always @(posedge g_die[d].u_dut.clk)
        held <= g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.vb_br_valid === 1'b1 &&
            g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.br_vb_ready !== 1'b1;

      assign live[d][SiteOutputStage+v] =
          int'(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.out_count_q) > int'(held);

      always @(flip_go[d]) begin
        if (flip_site[d] == SiteOutputStage + v) begin
          taken[d]++;
          count = int'(g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.out_count_q);
          index = int'(held) + int'(flip_pick[d] % (count - int'(held)));
          stage_word = g_die[d].u_dut.u_link_core.g_vc_buffer[v].u_rx_vc_buffer.out_q;
          stage_entry = '{data: stage_word[index].data, flag: stage_word[index].flag,
                          tag: stage_word[index].tag, data_bad: 1'b0, tag_bad: 1'b0};
          stage_entry = flip_entry(stage_entry, HasAxi && v < 2, flip_pick[d] / 8, flip_bit[d]);
          stage_word[index] = '{data: stage_entry.data, flag: stage_entry.flag, tag: stage_entry.tag};
          `TB_PAYLOAD_FORCE(u_link_core.g_vc_buffer[v].u_rx_vc_buffer.out_q, stage_word)
        end
      end
    end
  end

  // stream bridges of channel C: transmit stage entries and receive output and skid registers
  `define TB_PAYLOAD_STREAM(C) \
  for (genvar d = 0; d < 2; d++) begin : g_stream``C \
    beat_code_t stage_word; \
    output_word_t output_word; \
    assign live[d][SiteStream+4*C+StreamTxHead] = g_die[d].u_dut.u_axis_tx``C.fetch_q.stage_count != 0; \
    assign live[d][SiteStream+4*C+StreamTxTail] = g_die[d].u_dut.u_axis_tx``C.fetch_q.stage_count == 2; \
    assign live[d][SiteStream+4*C+StreamRxOut] = g_die[d].u_dut.u_axis_rx``C.out_valid_q; \
    assign live[d][SiteStream+4*C+StreamRxSkid] = g_die[d].u_dut.u_axis_rx``C.skid_valid_q; \
    always @(flip_go[d]) begin \
      if (flip_site[d] == SiteStream + 4 * C + StreamTxHead) begin \
        taken[d]++; \
        stage_word = g_die[d].u_dut.u_axis_tx``C.stage_head_q; \
        stage_word[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1; \
        `TB_PAYLOAD_FORCE(u_axis_tx``C.stage_head_q, stage_word) \
      end \
    end \
    always @(flip_go[d]) begin \
      if (flip_site[d] == SiteStream + 4 * C + StreamTxTail) begin \
        taken[d]++; \
        stage_word = g_die[d].u_dut.u_axis_tx``C.stage_tail_q; \
        stage_word[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1; \
        `TB_PAYLOAD_FORCE(u_axis_tx``C.stage_tail_q, stage_word) \
      end \
    end \
    always @(flip_go[d]) begin \
      if (flip_site[d] == SiteStream + 4 * C + StreamRxOut) begin \
        taken[d]++; \
        output_word = flip_output_word(g_die[d].u_dut.u_axis_rx``C.out_payload_q, flip_pick[d], flip_bit[d]); \
        `TB_PAYLOAD_FORCE(u_axis_rx``C.out_payload_q, output_word) \
      end \
    end \
    always @(flip_go[d]) begin \
      if (flip_site[d] == SiteStream + 4 * C + StreamRxSkid) begin \
        taken[d]++; \
        output_word = flip_output_word(g_die[d].u_dut.u_axis_rx``C.skid_payload_q, flip_pick[d], flip_bit[d]); \
        `TB_PAYLOAD_FORCE(u_axis_rx``C.skid_payload_q, output_word) \
      end \
    end \
  end

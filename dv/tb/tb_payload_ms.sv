module tb_payload_ms;
  localparam int Streams = 2;
  localparam bit HasAxi = 1'b1;

  `include "tb_payload_top.svh"

  `TB_PAYLOAD_STREAM(0)
  `TB_PAYLOAD_STREAM(1)

  for (genvar d = 0; d < 2; d++) begin : g_axi
    qword_code_t flag_word;
    logic [2*CodeBits-1:0] address_word;
    logic [QWORDS_PER_BEAT*CodeBits+FlagBits+CheckBits-1:0] write_word;
    stage_word_t stage_word;
    beat_code_t read_word;
    int qword;

    assign live[d][SiteEntryFlag] = g_die[d].u_dut.u_link_core.u_flit_unpacker.write_q[1:0] != 0;
    assign live[d][SiteArCode] = g_die[d].u_dut.u_axi_mgr.m_axi_arvalid;
    assign live[d][SiteAwCode] = g_die[d].u_dut.u_axi_mgr.m_axi_awvalid;
    assign live[d][SiteWCode] = g_die[d].u_dut.u_axi_mgr.m_axi_wvalid;
    assign live[d][SiteStageHead] = g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.stage_count != 0;
    assign live[d][SiteStageTail] = g_die[d].u_dut.u_axi_mgr.u_rsp.fetch_q.stage_count == 2;
    assign live[d][SiteRCode] = g_die[d].u_dut.u_axi_sub.u_rsp.axi_r_valid_q;

    initial begin
      if ($bits(
              g_die[d].u_dut.u_axi_mgr.ar_code_q
          ) != $bits(
              address_word
          ) || $bits(
              g_die[d].u_dut.u_axi_mgr.aw_code_q
          ) != $bits(
              address_word
          ) || $bits(
              g_die[d].u_dut.u_axi_mgr.w_code_q
          ) != $bits(
              write_word
          ))
        $error("manager code registers are not the widths that the injector expects");
    end

    // entry flag of a request or response entry, in its stored bits
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteEntryFlag) begin
        taken[d]++;
        flag_word = g_die[d].u_dut.u_link_core.u_flit_unpacker.entry_flag_q;
        flag_word[code_bit(flip_bit[d], 1'b1)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_link_core.u_flit_unpacker.entry_flag_q, flag_word)
      end
    end

    // manager output registers, qwords 0 and 1 of the header beat
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteArCode) begin
        taken[d]++;
        address_word = g_die[d].u_dut.u_axi_mgr.ar_code_q;
        address_word[CodeBits*(flip_pick[d]%2)+flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.ar_code_q, address_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteAwCode) begin
        taken[d]++;
        address_word = g_die[d].u_dut.u_axi_mgr.aw_code_q;
        address_word[CodeBits*(flip_pick[d]%2)+flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.aw_code_q, address_word)
      end
    end

    // four data codes and the flag code, kept as its 35 used bits and its check bits
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteWCode) begin
        taken[d]++;
        qword = int'(flip_pick[d] % (QWORDS_PER_BEAT + 1));
        write_word = g_die[d].u_dut.u_axi_mgr.w_code_q;
        if (qword < QWORDS_PER_BEAT) write_word[CodeBits*qword+flip_bit[d]%CodeBits] ^= 1'b1;
        else write_word[CodeBits*qword+flip_bit[d]%(FlagBits+CheckBits)] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.w_code_q, write_word)
      end
    end

    // The flag code of a response stage entry is sent only in a segment with flags, so only the data
    // codes are flipped.
    always @(flip_go[d]) begin
      if (flip_site[d] == SiteStageHead) begin
        taken[d]++;
        stage_word = g_die[d].u_dut.u_axi_mgr.u_rsp.stage_head_q;
        stage_word.data[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.u_rsp.stage_head_q, stage_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteStageTail) begin
        taken[d]++;
        stage_word = g_die[d].u_dut.u_axi_mgr.u_rsp.stage_tail_q;
        stage_word.data[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_mgr.u_rsp.stage_tail_q, stage_word)
      end
    end

    always @(flip_go[d]) begin
      if (flip_site[d] == SiteRCode) begin
        taken[d]++;
        read_word = g_die[d].u_dut.u_axi_sub.u_rsp.r_code_q;
        read_word[flip_pick[d]%QWORDS_PER_BEAT][flip_bit[d]%CodeBits] ^= 1'b1;
        `TB_PAYLOAD_FORCE(u_axi_sub.u_rsp.r_code_q, read_word)
      end
    end
  end

endmodule

bind tb_top_ms tb_payload_ms u_payload ();

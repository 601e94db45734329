  import tb_pkg::*;

  localparam int LaneTxPrbs = 2;
  localparam int LaneTxScramble = LaneTxPrbs + 18;
  localparam int LaneRxAlign = 3;
  localparam int LaneRxTest = LaneRxAlign + 18;
  localparam int LaneRxHistory = LaneRxTest + 18;
  localparam int LaneRxCount = LaneRxHistory + 18;
  localparam int LaneRxDeskew = LaneRxCount + 18;
  localparam int LaneRxDescramble = LaneRxDeskew + 16;

  function automatic string unit_name(input int unit);
    case (unit)
      UnitReset: return "reset_sync";
      UnitLaneTx: return "lane_tx";
      UnitLaneRx: return "lane_rx";
      UnitSideband: return "sb_engine";
      UnitLinkFsm: return "link_fsm";
      UnitRetryTx: return "retry_tx";
      UnitRetryRx: return "retry_rx";
      UnitArbiter: return "tx_arbiter";
      UnitPacker: return "flit_packer";
      UnitUnpacker: return "flit_unpacker";
      UnitRxBuffer: return "rx_vc_buffer";
      UnitRegs: return "regs";
      UnitStreamTx: return "axis_tx";
      UnitStreamRx: return "axis_rx";
      UnitAxiSub: return "axi_sub";
      UnitAxiMgr: return "axi_mgr";
      default: return "?";
    endcase
  endfunction

  // sites per die and unit, and the register indices they take
  int site_count[2][UpsetUnits];
  bit [255:0] site_index[2][UpsetUnits];
  int voted_sites[2] = '{0, 0};

  function automatic int registers(input int unit);
    return site_count[0][unit];
  endfunction

  // each unit takes indices 0 to N-1 on both dies, and each ptd_tmr_reg exactly one site
  function automatic void check_sites(ref string faults[$]);
    if (tb_pkg::voted_registers == 0) faults.push_back("no ptd_tmr_reg probe reported");
    foreach (tb_pkg::voted_unmatched[i]) faults.push_back(tb_pkg::voted_unmatched[i]);
    if (voted_sites[0] + voted_sites[1] != tb_pkg::voted_registers)
      faults.push_back($sformatf(
                       "%0d ptd_tmr_reg sites, %0d probes",
                       voted_sites[0] + voted_sites[1],
                       tb_pkg::voted_registers
                       ));
    for (int u = 0; u < UpsetUnits; u++)
    for (int d = 0; d < 2; d++) begin
      if (site_count[d][u] != site_count[0][u] ||
          site_index[d][u] != (256'(1) << site_count[d][u]) - 256'(1))
        faults.push_back($sformatf(
                         "die %0d: %s has %0d sites over indices %h",
                         d,
                         unit_name(
                             u
                         ),
                         site_count[d][u],
                         site_index[d][u]
                         ));
    end
  endfunction

  // requests, one at a time per die
  event upset_go[2];
  int upset_unit[2];
  int upset_index[2];
  int upset_copy[2];
  int upset_bit[2];
  event flip_go[2];
  int flip_kind[2];
  int flip_index[2];
  int flip_address[2];
  logic [WordWidthMax-1:0] flip_mask[2];

  int forced[2] = '{0, 0};
  int flipped[2] = '{0, 0};
  int applied[2] = '{0, 0};

  logic [1:0][3:0] rx_wr_en;
  logic [1:0][3:0][7:0] rx_wr_addr;
  int rx_width[2][4];
  logic [1:0][3:0][1:0] ingress_wr_en;
  logic [1:0][3:0][1:0][7:0] ingress_wr_addr;
  int ingress_width[2][4][2];
  int replay_width[2][4];

  task automatic falling_edge(input int die);
    if (die == 0) @(negedge clk[0]);
    else @(negedge clk[1]);
  endtask

  // inverts one bit of one copy until the design next writes it, called on a falling edge
  task automatic hit(input int die, input int unit, input int index, input int copy,
                     input int bit_index);
    int prior;
    prior = forced[die];
    upset_unit[die] = unit;
    upset_index[die] = index;
    upset_copy[die] = copy;
    upset_bit[die] = bit_index;
    ->upset_go[die];
    #2;
    if (forced[die] != prior + 1)
      $error("die %0d: %s has no voted register %0d", die, unit_name(unit), index);
  endtask

  // inverts mask in one stored word, called on a falling edge. An ingress word is indexed by 2 * channel + half
  // and a replay word by its bank.
  task automatic flip(input int die, input int kind, input int index, input int address,
                      input logic [WordWidthMax-1:0] mask);
    int prior;
    prior = flipped[die];
    flip_kind[die] = kind;
    flip_index[die] = index;
    flip_address[die] = address;
    flip_mask[die] = mask;
    ->flip_go[die];
    #1;
    if (flipped[die] != prior + 1)
      $error("die %0d: no stored word of kind %0d and index %0d", die, kind, index);
  endtask

  // same, made on the die's next falling edge while the caller goes on
  task automatic post_hit(input int die, input int unit, input int index, input int copy,
                          input int bit_index);
    fork
      begin
        falling_edge(die);
        hit(die, unit, index, copy, bit_index);
        applied[die]++;
      end
    join_none
  endtask

  task automatic post_flip(input int die, input int kind, input int index, input int address,
                           input logic [WordWidthMax-1:0] mask);
    fork
      begin
        falling_edge(die);
        flip(die, kind, index, address, mask);
        applied[die]++;
      end
    join_none
  endtask

`timescale 1ns / 1ps

module tb_upset_s4 (
    input  logic [1:0]      clk,
    output logic [1:0][3:0] link_state,
    output logic [1:0]      copies_agree
);

  `include "tb_netlist_upset.svh"

endmodule

bind tb_top_s4 tb_netlist_ecc u_ecc ();
bind tb_top_s4 tb_netlist_payload u_payload ();

bind tb_top_s4 tb_netlist_known #(
    .Die  (0),
    .Width(3 * 4 + 6)
) u_known_0 (
    .clk(clk[0]),
    .rst_n(rst_n[0]),
    .outputs({
      g_die[0].s_tready,
      g_die[0].m_tvalid,
      g_die[0].m_tlast,
      apb_pready[0],
      apb_pslverr[0],
      irq[0],
      phy_tx_valid[0],
      sb_tx_clk[0],
      sb_tx_data[0]
    })
);

bind tb_top_s4 tb_netlist_known #(
    .Die  (1),
    .Width(3 * 4 + 6)
) u_known_1 (
    .clk(clk[1]),
    .rst_n(rst_n[1]),
    .outputs({
      g_die[1].s_tready,
      g_die[1].m_tvalid,
      g_die[1].m_tlast,
      apb_pready[1],
      apb_pslverr[1],
      irq[1],
      phy_tx_valid[1],
      sb_tx_clk[1],
      sb_tx_data[1]
    })
);

module tb_ecc_ms;
  `include "tb_ecc_top.svh"

  for (genvar d = 0; d < 2; d++) begin : g_ram
    for (genvar h = 0; h < 2; h++) begin : g_half
      `TB_ECC_RAM(d, RamIngress + h, g_die[d].u_dut.u_axis_tx0.g_half[h].u_ram)
      `TB_ECC_RAM(d, RamIngress + 2 + h, g_die[d].u_dut.u_axis_tx1.g_half[h].u_ram)
      `TB_ECC_ABSENT(d, RamIngress + 4 + h)
      `TB_ECC_ABSENT(d, RamIngress + 6 + h)
      `TB_ECC_RAM(d, RamManagerResponse + h, g_die[d].u_dut.u_axi_mgr.u_rsp.g_half[h].u_ram)
    end
    `TB_ECC_RAM(d, RamManagerIn, g_die[d].u_dut.u_axi_mgr.u_req.u_in_ram)
  end

endmodule

bind tb_top_ms tb_ecc_ms u_ecc ();

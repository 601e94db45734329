module tb_ecc_s4;
  `include "tb_ecc_top.svh"

  for (genvar d = 0; d < 2; d++) begin : g_ram
    for (genvar h = 0; h < 2; h++) begin : g_half
      `TB_ECC_RAM(d, RamIngress + h, g_die[d].u_dut.u_axis_tx0.g_half[h].u_ram)
      `TB_ECC_RAM(d, RamIngress + 2 + h, g_die[d].u_dut.u_axis_tx1.g_half[h].u_ram)
      `TB_ECC_RAM(d, RamIngress + 4 + h, g_die[d].u_dut.u_axis_tx2.g_half[h].u_ram)
      `TB_ECC_RAM(d, RamIngress + 6 + h, g_die[d].u_dut.u_axis_tx3.g_half[h].u_ram)
      `TB_ECC_ABSENT(d, RamManagerResponse + h)
    end
    `TB_ECC_ABSENT(d, RamManagerIn)
  end

endmodule

bind tb_top_s4 tb_ecc_s4 u_ecc ();

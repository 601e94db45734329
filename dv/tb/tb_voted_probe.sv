`timescale 1ns / 1ps

module tb_voted_probe;
  int sites = 0;

  // the injector marks its sites at time zero
  initial begin
    #1;
    tb_pkg::voted_registers++;
    if (sites != 1) tb_pkg::voted_unmatched.push_back($sformatf("%m has %0d upset sites", sites));
  end

endmodule

bind ptd_tmr_reg tb_voted_probe u_voted_probe ();

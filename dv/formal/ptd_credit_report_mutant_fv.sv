module ptd_credit_report_mutant_fv
  import ptd_pkg::*;
  import ptd_formal_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic [NUM_VC-1:0][CREDIT_W-1:0] vb_up_freed,
    input logic                            rt_cr_sent,
    input logic                            fsm_cut,
    input logic                            fsm_link_up
);

  reset_t dut_rst_n;
  logic started_q = 1'b0;
  logic [VC_W-1:0] design_cr_rt_vc;
  logic [CREDIT_W-1:0] design_cr_rt_count;
  logic design_cr_reg_mismatch;
  logic [VC_W-1:0] mutant_cr_rt_vc;
  logic [CREDIT_W-1:0] mutant_cr_rt_count;
  logic mutant_cr_reg_mismatch;

  assign dut_rst_n = reset_of(rst_n);

  // power-up with the reset asserted
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  ptd_reset_window #(
      .ASSUME(1'b1)
  ) u_window (
      .clk  (clk),
      .rst_n(dut_rst_n),
      .quiet(!fsm_link_up)
  );

  ptd_credit_report u_design (
      .clk            (clk),
      .rst_n          (dut_rst_n),
      .vb_up_freed    (vb_up_freed),
      .cr_rt_vc       (design_cr_rt_vc),
      .cr_rt_count    (design_cr_rt_count),
      .rt_cr_sent     (rt_cr_sent),
      .fsm_cut        (fsm_cut),
      .fsm_link_up    (fsm_link_up),
      .cr_reg_mismatch(design_cr_reg_mismatch)
  );

  // the proof script renames the mutated copy of the unit
  ptd_credit_report_mutant u_mutant (
      .clk            (clk),
      .rst_n          (dut_rst_n),
      .vb_up_freed    (vb_up_freed),
      .cr_rt_vc       (mutant_cr_rt_vc),
      .cr_rt_count    (mutant_cr_rt_count),
      .rt_cr_sent     (rt_cr_sent),
      .fsm_cut        (fsm_cut),
      .fsm_link_up    (fsm_link_up),
      .cr_reg_mismatch(mutant_cr_reg_mismatch)
  );

  // ports
  always_comb begin
    a_cr_rt_vc : assert (mutant_cr_rt_vc == design_cr_rt_vc);
    a_cr_rt_count : assert (mutant_cr_rt_count == design_cr_rt_count);
    a_cr_reg_mismatch : assert (mutant_cr_reg_mismatch == design_cr_reg_mismatch);
  end

  // state, which makes the port compare inductive
  always_comb begin
    a_reported : assert (u_mutant.state_q.reported == u_design.state_q.reported);
    a_force_report : assert (u_mutant.state_q.force_report == u_design.state_q.force_report);
    a_header_count : assert (u_mutant.state_q.header_count == u_design.state_q.header_count);
    a_rotation : assert (u_mutant.state_q.rotation == u_design.state_q.rotation);
    a_last_vc : assert (u_mutant.state_q.last_vc == u_design.state_q.last_vc);
    a_turn_vc : assert (u_mutant.state_q.turn_vc == u_design.state_q.turn_vc);
    a_present_vc : assert (u_mutant.state_q.present_vc == u_design.state_q.present_vc);
    a_present_forced : assert (u_mutant.state_q.present_forced == u_design.state_q.present_forced);
    a_link_up : assert (u_window.window || u_mutant.state_q.link_up == u_design.state_q.link_up);
  end

endmodule

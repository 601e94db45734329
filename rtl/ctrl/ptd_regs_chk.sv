module ptd_regs_chk
  import ptd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [  APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [  APB_DATA_W-1:0] apb_prdata,
    input logic                    apb_pready,
    input logic                    apb_pslverr,
    input logic                    reg_retrain,
    input logic [   SEG_LEN_W-1:0] reg_max_seg,
    input logic [     NUM_ERR-1:0] err_status_q,
    input logic [     NUM_ERR-1:0] int_enable_q,
    input logic                    irq
);

  // verilator lint_off SYNCASYNCNET // disable iff samples the asynchronous reset

  // apb protocol
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("ptd_regs: setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !(apb_penable && apb_pready) |=>
      $stable(
      {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb}
  ))
  else $error("ptd_regs: transfer changed before it completed");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable)
  else $error("ptd_regs: transfer dropped while waiting");

  // completer side
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("ptd_regs: PSLVERR outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr || !(apb_psel && apb_penable && !apb_pwrite) |-> apb_prdata == '0)
  else $error("ptd_regs: read data outside a good read");

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> apb_pready)
  else $error("ptd_regs: wait state");

  // register outputs
  assert property (@(posedge clk) disable iff (!rst_n) reg_retrain |=> !reg_retrain)
  else $error("ptd_regs: retrain longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      reg_max_seg >= SEG_LEN_W'(1) && reg_max_seg <= SEG_LEN_W'(MAX_SEG_BEATS))
  else $error("ptd_regs: segment limit %0d out of range", reg_max_seg);

  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(err_status_q & int_enable_q)))
  else $error("ptd_regs: irq does not follow the enabled status");

  // verilator lint_on SYNCASYNCNET

endmodule

bind ptd_regs ptd_regs_chk u_chk (
    .clk         (clk),
    // majority of the copy nets, so that a pulse on one net or on voted_n leaves the checker running
    .rst_n       (rst_n.copy_n[0] ? |rst_n.copy_n[2:1] : &rst_n.copy_n[2:1]),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pstrb   (apb_pstrb),
    .apb_prdata  (apb_prdata),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .reg_retrain (reg_retrain),
    .reg_max_seg (reg_max_seg),
    .err_status_q(err_status_q),
    .int_enable_q(int_enable_q),
    .irq         (irq)
);

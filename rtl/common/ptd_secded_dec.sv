module ptd_secded_dec (
    input  logic [71:0] code,
    output logic [63:0] data,
    output logic        single,
    // verilator lint_off SYMRSVDWORD // the interface names this port double
    output logic        double
    // verilator lint_on SYMRSVDWORD
);

  // verilator lint_off UNUSEDSIGNAL // the corrected code word is only wanted where it is passed on
  logic [71:0] fixed;
  // verilator lint_on UNUSEDSIGNAL

  ptd_secded_fix u_fix (
      .code  (code),
      .fixed (fixed),
      .data  (data),
      .single(single),
      .double(double)
  );

endmodule

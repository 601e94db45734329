module ptd_tmr_voter #(
  parameter int unsigned WIDTH = 1
) (
  input  logic [WIDTH-1:0] copy0,
  input  logic [WIDTH-1:0] copy1,
  input  logic [WIDTH-1:0] copy2,
  output logic [WIDTH-1:0] voted,
  output logic [2:0]       mismatch
);

  assign voted = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);

  // a copy that differs from the vote
  assign mismatch[0] = |(copy0 ^ voted);
  assign mismatch[1] = |(copy1 ^ voted);
  assign mismatch[2] = |(copy2 ^ voted);

endmodule

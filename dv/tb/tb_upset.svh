`ifndef TB_UPSET_SVH
`define TB_UPSET_SVH

// Flips bit BIT, modulo the width, of copy COPY of the voted register at PATH until the design next writes
// it. The including scope declares "logic [TB_UPSET_MAX_W-1:0] tb_upset_word", a static variable, because a
// forced value may not come from an automatic one. Call it between clock edges, at least 1 ns before the next.
// The force truncates the word to the register. Never take the width of a design path in a constant
// expression (a localparam or a part-select bound), because Verilator can then size that register in every
// instance with its module's default parameters.
`define TB_UPSET_MAX_W 4096

`define TB_UPSET(PATH, COPY, BIT) \
  case (COPY) \
    0: begin \
      tb_upset_word = `TB_UPSET_MAX_W'(PATH.copy0_q) ^ (`TB_UPSET_MAX_W'(1) << ((BIT) % $bits(PATH.copy0_q))); \
      force PATH.copy0_q = tb_upset_word; \
      #1 release PATH.copy0_q; \
    end \
    1: begin \
      tb_upset_word = `TB_UPSET_MAX_W'(PATH.copy1_q) ^ (`TB_UPSET_MAX_W'(1) << ((BIT) % $bits(PATH.copy1_q))); \
      force PATH.copy1_q = tb_upset_word; \
      #1 release PATH.copy1_q; \
    end \
    default: begin \
      tb_upset_word = `TB_UPSET_MAX_W'(PATH.copy2_q) ^ (`TB_UPSET_MAX_W'(1) << ((BIT) % $bits(PATH.copy2_q))); \
      force PATH.copy2_q = tb_upset_word; \
      #1 release PATH.copy2_q; \
    end \
  endcase

`endif

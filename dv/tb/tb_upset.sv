`timescale 1ns / 1ps

module tb_upset #(
    parameter int Die = 0
) (
    input  logic                 clk,
    input  tb_pkg::upset_t       request,
    output logic           [3:0] link_state,
    output logic                 copies_agree,
    output int                   applied
);
  import tb_pkg::*;

  // state registers reached from the die's own scope, so a path that does not exist fails to build
  localparam int FsmWidth = $bits(u_dut.u_link_core.u_link_fsm.copy0_q);
  localparam int WindowWidth = $bits(u_dut.u_link_core.u_retry_tx.u_window.copy0_q);

  logic [FsmWidth-1:0] fsm_value;
  logic [FsmWidth-1:0] fsm_vote;
  logic [WindowWidth-1:0] window_value;
  logic [71:0] ram_value;

  initial applied = 0;

  // voted link state, the state field sits in the top bits
  always_comb begin
    logic [FsmWidth-1:0] copy0, copy1, copy2;
    copy0 = u_dut.u_link_core.u_link_fsm.copy0_q;
    copy1 = u_dut.u_link_core.u_link_fsm.copy1_q;
    copy2 = u_dut.u_link_core.u_link_fsm.copy2_q;
    fsm_vote = (copy0 & copy1) | (copy0 & copy2) | (copy1 & copy2);
    link_state = fsm_vote[FsmWidth-1-:4];
    copies_agree = copy0 == copy1 && copy1 == copy2;
  end

  // link state machine copies
  initial
    forever begin
      @(request.serial);
      if (request.kind == UpsetFsm) begin
        @(negedge clk);
        case (request.copy)
          2'd0: begin
            fsm_value = u_dut.u_link_core.u_link_fsm.copy0_q;
            fsm_value[request.bit_index%FsmWidth] ^= 1'b1;
            force u_dut.u_link_core.u_link_fsm.copy0_q = fsm_value;
            #1 release u_dut.u_link_core.u_link_fsm.copy0_q;
          end
          2'd1: begin
            fsm_value = u_dut.u_link_core.u_link_fsm.copy1_q;
            fsm_value[request.bit_index%FsmWidth] ^= 1'b1;
            force u_dut.u_link_core.u_link_fsm.copy1_q = fsm_value;
            #1 release u_dut.u_link_core.u_link_fsm.copy1_q;
          end
          default: begin
            fsm_value = u_dut.u_link_core.u_link_fsm.copy2_q;
            fsm_value[request.bit_index%FsmWidth] ^= 1'b1;
            force u_dut.u_link_core.u_link_fsm.copy2_q = fsm_value;
            #1 release u_dut.u_link_core.u_link_fsm.copy2_q;
          end
        endcase
        applied++;
      end
    end

  // retry window copies
  initial
    forever begin
      @(request.serial);
      if (request.kind == UpsetWindow) begin
        @(negedge clk);
        case (request.copy)
          2'd0: begin
            window_value = u_dut.u_link_core.u_retry_tx.u_window.copy0_q;
            window_value[request.bit_index%WindowWidth] ^= 1'b1;
            force u_dut.u_link_core.u_retry_tx.u_window.copy0_q = window_value;
            #1 release u_dut.u_link_core.u_retry_tx.u_window.copy0_q;
          end
          2'd1: begin
            window_value = u_dut.u_link_core.u_retry_tx.u_window.copy1_q;
            window_value[request.bit_index%WindowWidth] ^= 1'b1;
            force u_dut.u_link_core.u_retry_tx.u_window.copy1_q = window_value;
            #1 release u_dut.u_link_core.u_retry_tx.u_window.copy1_q;
          end
          default: begin
            window_value = u_dut.u_link_core.u_retry_tx.u_window.copy2_q;
            window_value[request.bit_index%WindowWidth] ^= 1'b1;
            force u_dut.u_link_core.u_retry_tx.u_window.copy2_q = window_value;
            #1 release u_dut.u_link_core.u_retry_tx.u_window.copy2_q;
          end
        endcase
        applied++;
      end
    end

  // replay ram words, one force per word because a forced word needs a constant index
  for (genvar b = 0; b < ReplayBanks; b++) begin : g_bank
    for (genvar r = 0; r < ReplayRows; r++) begin : g_row
      initial
        forever begin
          @(request.serial);
          if (request.kind == UpsetRam && request.bank == b && request.row == r) begin
            @(negedge clk);
            ram_value = u_dut.u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[r] ^
              request.mask;
            force u_dut.u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[r] = ram_value;
            #1 release u_dut.u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[r];
            applied++;
          end
        end
    end
  end

endmodule

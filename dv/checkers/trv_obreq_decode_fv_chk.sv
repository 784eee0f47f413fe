// ============================================================================
// trv_obreq_decode_fv_chk.sv : decode under one active set, simulation twin
// ============================================================================

`include "trv_defs.vh"

module trv_obreq_decode_fv_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire                            s1_valid_reg,
    input wire                            s2_valid_reg,
    input wire                            out_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // A request in stage 1, or held in stage 2, is still being decoded in the
  // next cycle. Values one cycle back are kept here because $past is avoided.
  logic                            held_prev;
  logic [NUM_PORTS*`TRV_CFG_W-1:0] cfg_prev;
  logic                            running_prev;

  always @(posedge clk) begin
    held_prev    <= s1_valid_reg || (s2_valid_reg && !out_ready);
    cfg_prev     <= cfg_all;
    running_prev <= rst_n;
  end

  a_decode_one_set :
  assert property (disable iff (!rst_n || !running_prev) held_prev |-> (cfg_all == cfg_prev));

endmodule

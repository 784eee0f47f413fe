// ============================================================================
// trv_regs_port_fv_chk.sv : active set switches whole, at commit only
// ============================================================================

`include "trv_defs.vh"

module trv_regs_port_fv_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  commit,
    input wire [`TRV_CFG_W-1:0] shadow_reg,
    input wire [`TRV_CFG_W-1:0] active_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // Values one cycle back, kept here because $past is avoided
  logic [`TRV_CFG_W-1:0] active_prev;
  logic [`TRV_CFG_W-1:0] shadow_prev;
  logic                  commit_prev;
  logic                  running_prev;

  always @(posedge clk) begin
    active_prev  <= active_reg;
    shadow_prev  <= shadow_reg;
    commit_prev  <= commit;
    running_prev <= rst_n;
  end

  a_active_at_commit :
  assert property (disable iff (!rst_n || !running_prev) (active_reg != active_prev) |-> commit_prev);
  a_active_whole :
  assert property (disable iff (!rst_n || !running_prev) commit_prev |-> (active_reg == shadow_prev));

endmodule

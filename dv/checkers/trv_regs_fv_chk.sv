// ============================================================================
// trv_regs_fv_chk.sv : commit only when every unit is quiet
// ============================================================================

module trv_regs_fv_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] commit,
    input wire                 commit_pending,
    input wire [NUM_PORTS-1:0] quiesce_rx,
    input wire                 quiesce_ob
);

  default clocking cb @(posedge clk);
  endclocking

  a_commit_quiet :
  assert property (disable iff (!rst_n) (commit != '0) |-> commit_pending && (&quiesce_rx) && quiesce_ob);

endmodule

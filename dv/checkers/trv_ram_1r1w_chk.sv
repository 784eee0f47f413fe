// ============================================================================
// trv_ram_1r1w_chk.sv : RAM wrapper address assertions
// ============================================================================

// The checker takes every port of its unit through .*, so some go unused.
/* verilator lint_off UNUSEDSIGNAL */
module trv_ram_1r1w_chk #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 512,
    parameter ADDR_W = 6
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    input wire [ WIDTH-1:0] rd_data
);

  // ==========================================================================
  // Addresses inside the array
  // ==========================================================================
  // The wrapper has no reset. Its users hold their control state in reset
  // for at least the first 16 edges, and before that state is random, so the
  // checks start at edge 32.
  /* verilator lint_off PROCASSINIT */
  reg [5:0] edges_reg = 6'd0;
  /* verilator lint_on PROCASSINIT */
  wire      armed;

  assign armed = edges_reg[5];

  always @(posedge clk) begin
    if (!armed) begin
      edges_reg <= edges_reg + 6'd1;
    end
  end

  a_write_in_range : assert property (@(posedge clk)
    armed && wr_en |-> (32'(wr_addr) < DEPTH));

  a_read_in_range : assert property (@(posedge clk)
    armed && rd_en |-> (32'(rd_addr) < DEPTH));

  a_write_known : assert property (@(posedge clk)
    armed |-> !$isunknown(wr_en));

endmodule

// ============================================================================
// trv_fifo_chk.sv : FIFO building block assertions
// ============================================================================

// The checker takes every port of its unit through .*, so some go unused.
/* verilator lint_off UNUSEDSIGNAL */
module trv_fifo_chk #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               in_valid,
    input wire               in_ready,
    input wire [  WIDTH-1:0] in_data,
    input wire               out_valid,
    input wire               out_ready,
    input wire [  WIDTH-1:0] out_data,
    input wire [COUNT_W-1:0] count
);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  reg [COUNT_W:0] expected_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_count_reg <= {(COUNT_W + 1) {1'b0}};
    end else begin
      expected_count_reg <= expected_count_reg
                          + {{COUNT_W{1'b0}}, in_valid && in_ready}
                          - {{COUNT_W{1'b0}}, out_valid && out_ready};
    end
  end

  a_count_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(expected_count_reg) <= DEPTH);

  a_count_match : assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, count} == expected_count_reg);

  // ==========================================================================
  // Push and pop
  // ==========================================================================
  a_no_push_full : assert property (@(posedge clk) disable iff (!rst_n)
    (32'(expected_count_reg) == DEPTH) |-> !in_ready);

  a_no_pop_empty : assert property (@(posedge clk) disable iff (!rst_n)
    (expected_count_reg == 0) |-> !out_valid);

  // A push taken in a reset cycle must not survive the reset
  a_empty_after_reset : assert property (@(posedge clk)
    !rst_n |=> (count == 0) && !out_valid);

endmodule

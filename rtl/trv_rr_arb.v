// ============================================================================
// trv_rr_arb.v : round-robin arbiter with one-hot grant
// ============================================================================

module trv_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg  [  N-1:0] priority_reg;
  wire [2*N-1:0] double_request;
  wire [2*N-1:0] double_grant;

  // Rotate, pick lowest set bit above the pointer, rotate back
  assign double_request = {request, request};
  assign double_grant   = double_request & ~(double_request - {{N{1'b0}}, priority_reg});
  assign grant          = double_grant[N-1:0] | double_grant[2*N-1:N];

  // The pointer moves past the winner when the grant is used
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else if (advance && (request != {N{1'b0}})) begin
      priority_reg <= {grant[N-2:0], grant[N-1]};
    end
  end

endmodule

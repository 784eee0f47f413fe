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

  reg     [N-1:0] mask_reg;
  wire    [N-1:0] masked_request;
  reg     [N-1:0] masked_grant;
  reg     [N-1:0] plain_grant;
  reg     [N-1:0] above_grant;
  reg             masked_seen;
  reg             plain_seen;
  reg             grant_seen;
  integer         bit_index;

  // Lowest request at or above the pointer, else the lowest request
  assign masked_request = request & mask_reg;

  always @* begin
    masked_seen = 1'b0;
    plain_seen  = 1'b0;
    for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
      masked_grant[bit_index] = masked_request[bit_index] && !masked_seen;
      plain_grant[bit_index]  = request[bit_index] && !plain_seen;
      masked_seen             = masked_seen || masked_request[bit_index];
      plain_seen              = plain_seen || request[bit_index];
    end
  end

  assign grant = (masked_request != {N{1'b0}}) ? masked_grant : plain_grant;

  // Pointer moves past the winner
  always @* begin
    grant_seen = 1'b0;
    for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
      above_grant[bit_index] = grant_seen;
      grant_seen             = grant_seen || grant[bit_index];
    end
  end

  // The mask is left empty after the top request wins. No request is then
  // masked in, and the plain pick starts from bit 0 as the pointer would.
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && (request != {N{1'b0}})) begin
      mask_reg <= above_grant;
    end
  end

endmodule

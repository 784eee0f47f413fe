// ============================================================================
// trv_tlrx_decode_fv_chk.sv : routing held from sop, simulation twin
// ============================================================================

`include "trv_defs.vh"

module trv_tlrx_decode_fv_chk (
    input wire                 clk,
    input wire                 sop_start,
    input wire                 tlp_hdr_malformed,
    input wire                 tlp_store,
    input wire [          2:0] tlp_pkind,
    input wire [          2:0] tlp_dest,
    input wire                 tlp_peer_check,
    input wire [          1:0] tlp_peer_port,
    input wire                 tlp_np_desc,
    input wire [          2:0] tlp_np_kind,
    input wire                 tlp_intx_msg,
    input wire                 tlp_msg_fatal,
    input wire                 tlp_msg_nonfatal,
    input wire [`TRV_EV_W-1:0] tlp_ev_mask
);

  localparam int ROUTE_W = 1 + 1 + 3 + 3 + 1 + 2 + 1 + 3 + 1 + 1 + 1 + `TRV_EV_W;

  default clocking cb @(posedge clk);
  endclocking

  wire [ROUTE_W-1:0] route = {
    tlp_hdr_malformed,
    tlp_store,
    tlp_pkind,
    tlp_dest,
    tlp_peer_check,
    tlp_peer_port,
    tlp_np_desc,
    tlp_np_kind,
    tlp_intx_msg,
    tlp_msg_fatal,
    tlp_msg_nonfatal,
    tlp_ev_mask
  };

  // Values one cycle back, kept here because $past is avoided. The decoder
  // has no reset, so the check starts at the first sop.
  logic [ROUTE_W-1:0] route_prev;
  logic sop_prev;
  logic decoded = 1'b0;

  always @(posedge clk) begin
    route_prev <= route;
    sop_prev   <= sop_start;
    decoded    <= decoded || sop_start;
  end

  a_route_held :
  assert property (decoded && !sop_prev |-> route == route_prev);

endmodule

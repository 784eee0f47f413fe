// ============================================================================
// trv_tlrx_decode_chk.sv : receive decode class and check priority
// ============================================================================

`include "trv_defs.vh"

module trv_tlrx_decode_chk (
    input wire                 clk,
    input wire                 sop_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [        127:0] hdr_raw,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                 is_posted,
    input wire                 is_np,
    input wire                 is_cpl,
    input wire                 store,
    input wire                 peer_check,
    input wire                 np_desc,
    input wire [          2:0] np_kind,
    input wire                 cpl_expected,
    input wire                 intx_msg,
    input wire                 msg_fatal,
    input wire                 msg_nonfatal,
    input wire [`TRV_EV_W-1:0] ev_mask
);

  default clocking cb @(posedge clk);
  endclocking

  localparam logic [`TRV_EV_W-1:0] CHECK_EVENTS = (`TRV_EV_W'(1) << `TRV_EV_MALFORMED) |
      (`TRV_EV_W'(1) << `TRV_EV_BUS_RANGE) | (`TRV_EV_W'(1) << `TRV_EV_POISONED);

  // Fmt bit 2 of the header that gives the class, behind one prefix if present
  wire fmt_reserved;

  assign fmt_reserved = (hdr_raw[31:29] == `TRV_FMT_PREFIX) ? hdr_raw[63] : hdr_raw[31];

  // Credit class
  a_one_class :
  assert property (sop_start |-> $onehot0({is_posted, is_np, is_cpl}));

  a_reserved_fmt_no_class :
  assert property (sop_start && fmt_reserved |-> !is_posted && !is_np && !is_cpl);

  // Check priority
  a_check_event_alone :
  assert property (sop_start && ((ev_mask & CHECK_EVENTS) != '0) |-> $onehot(ev_mask));

  a_bus_range_unrouted :
  assert property (sop_start && ev_mask[`TRV_EV_BUS_RANGE] |->
                   !store && !peer_check && !cpl_expected && !intx_msg && !msg_fatal &&
                   !msg_nonfatal && (!np_desc || (np_kind == `TRV_NK_UR)));

endmodule

// ============================================================================
// trv_ord_peer_chk.sv : bound assertions for the peer copy
// ============================================================================

`include "trv_defs.vh"

module trv_ord_peer_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   beat_push,
    input wire                   fifo_in_ready,
    input wire                   slot_read,
    input wire                   active_reg,
    input wire                   load,
    input wire                   out_valid,
    input wire                   out_ready,
    input wire                   out_sop,
    input wire                   out_eop,
    input wire [            1:0] out_port,
    input wire [`TRV_DATA_W-1:0] out_data,
    input wire [            3:0] out_last_dw
);

  default clocking cb @(posedge clk);
  endclocking

  a_out_push :
  assert property (disable iff (!rst_n) beat_push |-> fifo_in_ready);
  a_read_active :
  assert property (disable iff (!rst_n) slot_read |-> active_reg);
  a_load_idle :
  assert property (disable iff (!rst_n) load |-> !active_reg);
  a_out_hold :
  assert property (disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      {out_sop, out_eop, out_port, out_data, out_last_dw}
  ));

endmodule

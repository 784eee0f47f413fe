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
    input wire [            3:0] out_last_dw,

    // Disposal
    input wire                        skip,
    // Only the fields of the posted chain are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `TRV_IBD_W-1:0] desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        pc_free_valid,
    input wire [`TRV_PB_NLINES_W-1:0] pc_free_nlines,
    input wire [                 5:0] pc_free_pd
);

  default clocking cb @(posedge clk);
  endclocking

  a_out_push :
  assert property (disable iff (!rst_n) beat_push |-> fifo_in_ready);
  a_read_active :
  assert property (disable iff (!rst_n) slot_read |-> active_reg);
  a_load_idle :
  assert property (disable iff (!rst_n) load |-> !active_reg);

  // Copy whose chain and credits are not yet returned
  reg owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= 1'b0;
    end else if (pc_free_valid) begin
      owed_reg <= 1'b0;
    end else if (load) begin
      owed_reg <= 1'b1;
    end
  end

  // A write toward a port that is not running returns its credits to the
  // source port as it is dropped
  a_skip_frees :
  assert property (disable iff (!rst_n)
                   skip |-> pc_free_valid && (pc_free_pd == desc[`TRV_IBD_PD]) &&
                   (pc_free_nlines == desc[`TRV_IBD_NLINES]));

  // Every copy is disposed of exactly once
  a_free_owed :
  assert property (disable iff (!rst_n) pc_free_valid |-> skip || load || owed_reg);

  a_load_nothing_owed :
  assert property (disable iff (!rst_n) load |-> !owed_reg);

  a_finish_freed :
  assert property (disable iff (!rst_n) out_valid && out_ready && out_eop |-> !owed_reg);

  a_out_hold :
  assert property (disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      {out_sop, out_eop, out_port, out_data, out_last_dw}
  ));

endmodule

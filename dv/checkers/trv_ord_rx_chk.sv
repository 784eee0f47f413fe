// ============================================================================
// trv_ord_rx_chk.sv : bound assertions for the inbound queues
// ============================================================================

`include "trv_defs.vh"

module trv_ord_rx_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ibd_valid,
    input wire       ibd_ready,
    input wire       enq_hold,
    input wire       class_room,
    input wire       in_intx,
    input wire [2:0] dq_push,
    input wire       store_write,
    input wire       slot_available,
    input wire       store_read,
    input wire [2:0] read_grant,
    input wire       read_pend_reg,
    input wire [2:0] read_pend_dest_reg,
    input wire [2:0] out_valid_reg,
    input wire       np_push,
    input wire       np_read,
    input wire [5:0] np_wr_reg,
    input wire [5:0] np_rel_reg,
    input wire [5:0] np_rd_reg,
    input wire       cpl_push,
    input wire       cpl_room,
    input wire       cpl_take,
    input wire [7:0] cpl_wr_reg,
    input wire [7:0] cpl_rel_reg,
    input wire [7:0] cpl_rd_reg,
    input wire       intx_push,
    input wire       intx_room,
    input wire [2:0] intx_wr_reg,
    input wire [2:0] intx_rel_reg,
    input wire [2:0] intx_rd_reg
);

  localparam [7:0] CPL_DEPTH = 8'd128;
  localparam integer TAGS = 1 << `TRV_TAG_IDX_W;

  default clocking cb @(posedge clk);
  endclocking

  // Push into a full queue, pop from an empty one
  a_store_slot :
  assert property (disable iff (!rst_n) store_write |-> slot_available);
  a_np_room :
  assert property (disable iff (!rst_n) np_push |-> ((np_wr_reg - np_rd_reg) < 6'd32));
  a_np_pop :
  assert property (disable iff (!rst_n) np_read |-> (np_rd_reg != np_rel_reg));
  a_cpl_push :
  assert property (disable iff (!rst_n) cpl_push |-> cpl_room);
  a_cpl_pop :
  assert property (disable iff (!rst_n) cpl_take |-> (cpl_rd_reg != cpl_rel_reg));
  a_intx_push :
  assert property (disable iff (!rst_n) intx_push |-> intx_room);

  // Read pointer never passes the release pointer, which never passes write
  a_np_order :
  assert property (disable iff (!rst_n)
    ((np_rel_reg - np_rd_reg) <= (np_wr_reg - np_rd_reg)) && ((np_wr_reg - np_rd_reg) <= 6'd32));
  a_cpl_order :
  assert property (disable iff (!rst_n)
    ((cpl_rel_reg - cpl_rd_reg) <= (cpl_wr_reg - cpl_rd_reg)) && ((cpl_wr_reg - cpl_rd_reg) <= CPL_DEPTH));
  a_intx_order :
  assert property (disable iff (!rst_n)
    ((intx_rel_reg - intx_rd_reg) <= (intx_wr_reg - intx_rd_reg)) && ((intx_wr_reg - intx_rd_reg) <= 3'd4));

  // One posted store read per cycle, landing in an empty output register
  a_read_one_hot :
  assert property (disable iff (!rst_n) store_read |-> $onehot(read_grant));
  a_read_lands_empty :
  assert property (disable iff (!rst_n)
    read_pend_reg |-> ((read_pend_dest_reg & out_valid_reg) == 3'b000));
  a_one_dest :
  assert property (disable iff (!rst_n) $onehot0(dq_push));

  // Credits and tags bound every queue but INTx, so only a full ring or an
  // INTx burst may hold the link
  a_hold_reason :
  assert property (disable iff (!rst_n) ibd_valid && !ibd_ready |-> enq_hold || !class_room);
  a_no_room_hold :
  assert property (disable iff (!rst_n) ibd_valid && !in_intx |-> class_room);

  // Queued completions with data are bounded by the reserved pool lines and
  // the rest by the tags. The release pointer can trail old by the queue
  // depth, and the 8-bit sequence numbers must still tell such a boundary
  // from one ahead within the ring.
  a_cpl_depth_bound :
  assert property (32'(CPL_DEPTH) >= `TRV_CP_LINES + TAGS);
  a_cpl_depth_ring :
  assert property (32'(CPL_DEPTH) + `TRV_EPOCHS <= 256);

endmodule

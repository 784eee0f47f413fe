// ============================================================================
// trv_ord_tx_queue_chk.sv : bound assertions for the transmit class queues
// ============================================================================

module trv_ord_tx_queue_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       p_store,
    input wire       p_push,
    input wire       p_desc_ready,
    input wire [6:0] p_used_reg,
    input wire       c_store,
    input wire       c_push,
    input wire       c_desc_ready,
    input wire [5:0] c_used_reg,
    input wire       np_push,
    input wire       np_in_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // FIFO push
  a_p_push :
  assert property (disable iff (!rst_n) p_push |-> p_desc_ready);
  a_c_push :
  assert property (disable iff (!rst_n) c_push |-> c_desc_ready);
  a_np_push :
  assert property (disable iff (!rst_n) np_push |-> np_in_ready);

  // Ring occupancy
  a_p_used :
  assert property (disable iff (!rst_n) p_used_reg <= 7'd64);
  a_c_used :
  assert property (disable iff (!rst_n) c_used_reg <= 6'd32);
  a_p_write_room :
  assert property (disable iff (!rst_n) p_store |-> (p_used_reg < 7'd64));
  a_c_write_room :
  assert property (disable iff (!rst_n) c_store |-> (c_used_reg < 6'd32));

endmodule

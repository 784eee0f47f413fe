// ============================================================================
// trv_ord_tx_chk.sv : bound assertions for the transmit queues
// ============================================================================

module trv_ord_tx_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       p_store,
    input wire       p_push,
    input wire       p_desc_ready,
    input wire       p_pop,
    input wire       p_head_valid,
    input wire [6:0] p_used_reg,
    input wire       c_store,
    input wire       c_push,
    input wire       c_desc_ready,
    input wire       c_pop,
    input wire       c_head_valid,
    input wire [5:0] c_used_reg,
    input wire       np_push,
    input wire       np_in_ready,
    input wire       np_pop,
    input wire       np_head_valid,
    input wire       stage_valid_reg,
    input wire       out_in_ready,
    input wire       out_pop,
    input wire       out_valid,
    input wire       start,
    input wire       eng_active_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // FIFO push and pop
  a_p_push :
  assert property (disable iff (!rst_n) p_push |-> p_desc_ready);
  a_p_pop :
  assert property (disable iff (!rst_n) p_pop |-> p_head_valid);
  a_c_push :
  assert property (disable iff (!rst_n) c_push |-> c_desc_ready);
  a_c_pop :
  assert property (disable iff (!rst_n) c_pop |-> c_head_valid);
  a_np_push :
  assert property (disable iff (!rst_n) np_push |-> np_in_ready);
  a_np_pop :
  assert property (disable iff (!rst_n) np_pop |-> np_head_valid);
  a_out_push :
  assert property (disable iff (!rst_n) stage_valid_reg |-> out_in_ready);
  a_out_pop :
  assert property (disable iff (!rst_n) out_pop |-> out_valid);

  // Ring occupancy
  a_p_used :
  assert property (disable iff (!rst_n) p_used_reg <= 7'd64);
  a_c_used :
  assert property (disable iff (!rst_n) c_used_reg <= 6'd32);
  a_p_write_room :
  assert property (disable iff (!rst_n) p_store |-> (p_used_reg < 7'd64));
  a_c_write_room :
  assert property (disable iff (!rst_n) c_store |-> (c_used_reg < 6'd32));

  // One TLP read at a time
  a_start_idle :
  assert property (disable iff (!rst_n) start |-> !eng_active_reg);

endmodule

// ============================================================================
// trv_ord_tx_chk.sv : bound assertions for the transmit queues
// ============================================================================

`include "trv_defs.vh"

module trv_ord_tx_chk (
    input wire clk,
    input wire rst_n,
    input wire tx_stop,
    input wire port_running,
    input wire p_pop,
    input wire p_head_valid,
    input wire c_pop,
    input wire c_head_valid,
    input wire np_pop,
    input wire np_head_valid,
    input wire stage_valid_reg,
    input wire out_in_ready,
    input wire out_pop,
    input wire out_valid,
    input wire start,
    input wire eng_active_reg,
    input wire m_tx_valid,
    input wire m_tx_sop,
    input wire m_tx_eop,
    input wire m_tx_nullify,

    input wire                      req_valid,
    input wire                      req_ready,
    input wire                      req_np,
    input wire                      req_sop,
    input wire                      req_eop,
    input wire [   `TRV_DATA_W-1:0] req_data,
    input wire [`TRV_LAST_DW_W-1:0] req_last_dw
);

  default clocking cb @(posedge clk);
  endclocking

  // Request skid toward the class queues
  a_req_hold :
  assert property (disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
      {req_np, req_sop, req_eop, req_data, req_last_dw}
  ));

  // Head pops
  a_p_pop :
  assert property (disable iff (!rst_n) p_pop |-> p_head_valid);
  a_c_pop :
  assert property (disable iff (!rst_n) c_pop |-> c_head_valid);
  a_np_pop :
  assert property (disable iff (!rst_n) np_pop |-> np_head_valid);

  // Output FIFO
  a_out_push :
  assert property (disable iff (!rst_n) stage_valid_reg |-> out_in_ready);
  a_out_pop :
  assert property (disable iff (!rst_n) out_pop |-> out_valid);

  // One TLP read at a time
  a_start_idle :
  assert property (disable iff (!rst_n) start |-> !eng_active_reg);

  // Stop at the output stage in the cycle tx_stop rises
  a_stop_no_start :
  assert property (disable iff (!rst_n) tx_stop || !port_running |-> !start);
  a_stop_only_nullify :
  assert property (disable iff (!rst_n) tx_stop && m_tx_valid |-> m_tx_nullify);
  a_nullify_ends_tlp :
  assert property (disable iff (!rst_n) m_tx_valid && m_tx_nullify |-> m_tx_eop && !m_tx_sop);

endmodule

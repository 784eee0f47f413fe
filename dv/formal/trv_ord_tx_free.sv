// ============================================================================
// trv_ord_tx_free.sv : free-running stand-in for the transmit queues
// ============================================================================

`include "trv_defs.vh"

// The ordering proofs need only the peer acceptance of the transmit side. It
// is left free in every cycle, which covers every pacing the real queues and
// the link can produce, and the transmit data path stays out of the model.
module trv_ord_tx #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire port_running,
    input wire tx_stop,
    input wire flush,

    input  wire                      txr_valid,
    output wire                      txr_ready,
    input  wire                      txr_np,
    input  wire                      txr_sop,
    input  wire                      txr_eop,
    input  wire [   `TRV_DATA_W-1:0] txr_data,
    input  wire [`TRV_LAST_DW_W-1:0] txr_last_dw,

    input  wire [               NUM_PORTS-1:0] peer_valid,
    output wire [               NUM_PORTS-1:0] peer_ready,
    input  wire [               NUM_PORTS-1:0] peer_sop,
    input  wire [               NUM_PORTS-1:0] peer_eop,
    input  wire [   NUM_PORTS*`TRV_DATA_W-1:0] peer_data,
    input  wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] peer_last_dw,

    input  wire                      txc_valid,
    output wire                      txc_ready,
    input  wire                      txc_sop,
    input  wire                      txc_eop,
    input  wire [   `TRV_DATA_W-1:0] txc_data,
    input  wire [`TRV_LAST_DW_W-1:0] txc_last_dw,
    input  wire                      txc_ro,

    output wire [2:0] tx_head_valid,
    output wire [5:0] tx_need_pd,
    output wire [5:0] tx_need_npd,
    output wire [5:0] tx_need_cpld,
    input  wire       tx_ok_p,
    input  wire       tx_ok_np,
    input  wire       tx_ok_cpl,
    output wire       tx_consume_valid,
    output wire [1:0] tx_consume_class,
    output wire [5:0] tx_consume_data,

    output wire                      m_tx_valid,
    input  wire                      m_tx_ready,
    output wire                      m_tx_sop,
    output wire                      m_tx_eop,
    output wire [   `TRV_DATA_W-1:0] m_tx_data,
    output wire [`TRV_LAST_DW_W-1:0] m_tx_last_dw,
    output wire                      m_tx_nullify,

    output wire idle
);

  (* anyseq *) reg [NUM_PORTS-1:0] accept;

  assign peer_ready       = accept & peer_valid;
  assign txr_ready        = 1'b0;
  assign txc_ready        = 1'b0;
  assign tx_head_valid    = 3'd0;
  assign tx_need_pd       = 6'd0;
  assign tx_need_npd      = 6'd0;
  assign tx_need_cpld     = 6'd0;
  assign tx_consume_valid = 1'b0;
  assign tx_consume_class = 2'd0;
  assign tx_consume_data  = 6'd0;
  assign m_tx_valid       = 1'b0;
  assign m_tx_sop         = 1'b0;
  assign m_tx_eop         = 1'b0;
  assign m_tx_data        = {`TRV_DATA_W{1'b0}};
  assign m_tx_last_dw     = {`TRV_LAST_DW_W{1'b0}};
  assign m_tx_nullify     = 1'b0;
  assign idle             = 1'b1;

endmodule

// ============================================================================
// trv_ord.v : inbound ordering engine and transmit queues
// ============================================================================

`include "trv_defs.vh"

module trv_ord #(
    parameter NUM_PORTS = 4
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [      NUM_PORTS*`TRV_CFG_W-1:0]  cfg_all,

    // Inbound descriptors
    input  wire [                 NUM_PORTS-1:0]  ibd_valid,
    output wire [                 NUM_PORTS-1:0]  ibd_ready,
    input  wire [      NUM_PORTS*`TRV_IBD_W-1:0]  ibd,

    // Posted issue, master 0
    output wire [                 NUM_PORTS-1:0]  wr0_valid,
    input  wire [                 NUM_PORTS-1:0]  wr0_ready,
    output wire [      NUM_PORTS*`TRV_IBD_W-1:0]  wr0_desc,

    // Posted issue, master 1
    output wire [                 NUM_PORTS-1:0]  wr1_valid,
    input  wire [                 NUM_PORTS-1:0]  wr1_ready,
    output wire [      NUM_PORTS*`TRV_IBD_W-1:0]  wr1_desc,

    // Write completions
    input  wire                                   wc0_valid,
    input  wire [                           1:0]  wc0_port,
    input  wire [              `TRV_EPOCH_W-1:0]  wc0_epoch,
    input  wire [             `TRV_STREAM_W-1:0]  wc0_stream,
    input  wire                                   wc1_valid,
    input  wire [                           1:0]  wc1_port,
    input  wire [              `TRV_EPOCH_W-1:0]  wc1_epoch,
    input  wire [             `TRV_STREAM_W-1:0]  wc1_stream,

    // Non-posted issue
    output wire [                 NUM_PORTS-1:0]  np_valid,
    input  wire [                 NUM_PORTS-1:0]  np_ready,
    output wire [      NUM_PORTS*`TRV_IBD_W-1:0]  np_desc,
    output wire [                 NUM_PORTS-1:0]  ret_nph,
    output wire [               NUM_PORTS*6-1:0]  ret_npd,

    // Completion release
    output wire                                   rel_valid,
    input  wire                                   rel_ready,
    output wire [                           1:0]  rel_port,
    output wire [                `TRV_IBD_W-1:0]  rel_desc,

    // INTx level changes at release
    output wire [                 NUM_PORTS-1:0]  intx_valid,
    output wire [               NUM_PORTS*3-1:0]  intx,

    // Peer copy reads and disposal
    output wire [                 NUM_PORTS-1:0]  pb_peer_rd_en,
    output wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pb_peer_rd_line,
    input  wire [                 NUM_PORTS-1:0]  pb_peer_rd_grant,
    input  wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pb_peer_rd_next,
    input  wire [     NUM_PORTS*`TRV_DATA_W-1:0]  pb_rd_data,
    output wire [                 NUM_PORTS-1:0]  pc_free_valid,
    output wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pc_free_head,
    output wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pc_free_tail,
    output wire [NUM_PORTS*`TRV_PB_NLINES_W-1:0]  pc_free_nlines,
    output wire [               NUM_PORTS*6-1:0]  pc_free_pd,

    // Outbound requests
    input  wire                                   txr_valid,
    output wire                                   txr_ready,
    input  wire [                           1:0]  txr_port,
    input  wire                                   txr_np,
    input  wire                                   txr_sop,
    input  wire                                   txr_eop,
    input  wire [               `TRV_DATA_W-1:0]  txr_data,
    input  wire [            `TRV_LAST_DW_W-1:0]  txr_last_dw,

    // Outbound completions
    input  wire [                 NUM_PORTS-1:0]  txc_valid,
    output wire [                 NUM_PORTS-1:0]  txc_ready,
    input  wire [                 NUM_PORTS-1:0]  txc_sop,
    input  wire [                 NUM_PORTS-1:0]  txc_eop,
    input  wire [     NUM_PORTS*`TRV_DATA_W-1:0]  txc_data,
    input  wire [  NUM_PORTS*`TRV_LAST_DW_W-1:0]  txc_last_dw,
    input  wire [                 NUM_PORTS-1:0]  txc_ro,

    // Transmit credits
    output wire [               NUM_PORTS*3-1:0]  tx_head_valid,
    output wire [               NUM_PORTS*6-1:0]  tx_need_pd,
    output wire [               NUM_PORTS*6-1:0]  tx_need_npd,
    output wire [               NUM_PORTS*6-1:0]  tx_need_cpld,
    input  wire [                 NUM_PORTS-1:0]  tx_ok_p,
    input  wire [                 NUM_PORTS-1:0]  tx_ok_np,
    input  wire [                 NUM_PORTS-1:0]  tx_ok_cpl,
    output wire [                 NUM_PORTS-1:0]  tx_consume_valid,
    output wire [               NUM_PORTS*2-1:0]  tx_consume_class,
    output wire [               NUM_PORTS*6-1:0]  tx_consume_data,

    // Transmit stream
    output wire [                 NUM_PORTS-1:0]  m_tx_valid,
    input  wire [                 NUM_PORTS-1:0]  m_tx_ready,
    output wire [                 NUM_PORTS-1:0]  m_tx_sop,
    output wire [                 NUM_PORTS-1:0]  m_tx_eop,
    output wire [     NUM_PORTS*`TRV_DATA_W-1:0]  m_tx_data,
    output wire [  NUM_PORTS*`TRV_LAST_DW_W-1:0]  m_tx_last_dw,
    output wire [                 NUM_PORTS-1:0]  m_tx_nullify,

    // Containment
    input  wire [                 NUM_PORTS-1:0]  port_running,
    input  wire [                 NUM_PORTS-1:0]  tx_stop,
    input  wire [                 NUM_PORTS-1:0]  flush,
    output wire [                 NUM_PORTS-1:0]  idle
);

endmodule

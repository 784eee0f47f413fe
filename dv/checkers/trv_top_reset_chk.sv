// ============================================================================
// trv_top_reset_chk.sv : block outputs while rst_n is low
// ============================================================================

`include "trv_defs.vh"

module trv_top_reset_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                NUM_PORTS-1:0] s_rx_ready,
    input wire [                NUM_PORTS-1:0] m_tx_valid,
    input wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0]  rxfc_ph_inc,
    input wire [NUM_PORTS*`TRV_FC_DATA_W-1:0]  rxfc_pd_inc,
    input wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0]  rxfc_nph_inc,
    input wire [NUM_PORTS*`TRV_FC_DATA_W-1:0]  rxfc_npd_inc,
    input wire [                NUM_PORTS-1:0] link_disable,
    input wire                                 s_axi_awready,
    input wire                                 s_axi_wready,
    input wire                                 s_axi_bvalid,
    input wire                                 s_axi_arready,
    input wire                                 s_axi_rvalid,
    input wire                                 m_axi0_awvalid,
    input wire                                 m_axi0_wvalid,
    input wire                                 m_axi0_bready,
    input wire                                 m_axi0_arvalid,
    input wire                                 m_axi0_rready,
    input wire                                 m_axi1_awvalid,
    input wire                                 m_axi1_wvalid,
    input wire                                 m_axi1_bready,
    input wire                                 m_axi1_arvalid,
    input wire                                 m_axi1_rready,
    input wire                                 s_apb_pready,
    input wire                                 s_apb_pslverr,
    input wire [                NUM_PORTS-1:0] irq_err,
    input wire [              NUM_PORTS*4-1:0] irq_intx
);

  // ==========================================================================
  // Link side
  // ==========================================================================
  a_reset_link :
  assert property (@(posedge clk) !rst_n |->
      (s_rx_ready == '0) && (m_tx_valid == '0) && (link_disable == '1) &&
      (rxfc_ph_inc == '0) && (rxfc_pd_inc == '0) && (rxfc_nph_inc == '0) && (rxfc_npd_inc == '0));

  // ==========================================================================
  // AXI and APB
  // ==========================================================================
  a_reset_slave :
  assert property (@(posedge clk) !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_bvalid && !s_axi_arready && !s_axi_rvalid);

  a_reset_masters :
  assert property (@(posedge clk) !rst_n |->
      !m_axi0_awvalid && !m_axi0_wvalid && !m_axi0_bready && !m_axi0_arvalid && !m_axi0_rready &&
      !m_axi1_awvalid && !m_axi1_wvalid && !m_axi1_bready && !m_axi1_arvalid && !m_axi1_rready);

  a_reset_apb :
  assert property (@(posedge clk) !rst_n |->
      !s_apb_pready && !s_apb_pslverr && (irq_err == '0) && (irq_intx == '0));

endmodule

// ============================================================================
// trv_dmar.v : inbound read engine, reorder buffers and completions
// ============================================================================

`include "trv_defs.vh"

module trv_dmar #(
    parameter NUM_PORTS = 4
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [     NUM_PORTS*`TRV_CFG_W-1:0]  cfg_all,

    // Non-posted issue
    input  wire [                NUM_PORTS-1:0]  np_valid,
    output wire [                NUM_PORTS-1:0]  np_ready,
    input  wire [     NUM_PORTS*`TRV_IBD_W-1:0]  np_desc,

    // Completions toward each port
    output wire [                NUM_PORTS-1:0]  txc_valid,
    input  wire [                NUM_PORTS-1:0]  txc_ready,
    output wire [                NUM_PORTS-1:0]  txc_sop,
    output wire [                NUM_PORTS-1:0]  txc_eop,
    output wire [    NUM_PORTS*`TRV_DATA_W-1:0]  txc_data,
    output wire [ NUM_PORTS*`TRV_LAST_DW_W-1:0]  txc_last_dw,
    output wire [                NUM_PORTS-1:0]  txc_ro,

    // Containment
    input  wire [                NUM_PORTS-1:0]  port_running,
    output wire [                NUM_PORTS-1:0]  idle,
    output wire [                NUM_PORTS-1:0]  rresp_err,

    // Master 0 read channels
    output wire [              `TRV_M_ID_W-1:0]  m_axi0_arid,
    output wire [            `TRV_M_ADDR_W-1:0]  m_axi0_araddr,
    output wire [                          7:0]  m_axi0_arlen,
    output wire [                          2:0]  m_axi0_arsize,
    output wire [                          1:0]  m_axi0_arburst,
    output wire [                          3:0]  m_axi0_arcache,
    output wire [                          2:0]  m_axi0_arprot,
    output wire [            `TRV_M_USER_W-1:0]  m_axi0_aruser,
    output wire                                  m_axi0_arvalid,
    input  wire                                  m_axi0_arready,
    input  wire [              `TRV_M_ID_W-1:0]  m_axi0_rid,
    input  wire [              `TRV_DATA_W-1:0]  m_axi0_rdata,
    input  wire [                          1:0]  m_axi0_rresp,
    input  wire                                  m_axi0_rlast,
    input  wire                                  m_axi0_rvalid,
    output wire                                  m_axi0_rready,

    // Master 1 read channels
    output wire [              `TRV_M_ID_W-1:0]  m_axi1_arid,
    output wire [            `TRV_M_ADDR_W-1:0]  m_axi1_araddr,
    output wire [                          7:0]  m_axi1_arlen,
    output wire [                          2:0]  m_axi1_arsize,
    output wire [                          1:0]  m_axi1_arburst,
    output wire [                          3:0]  m_axi1_arcache,
    output wire [                          2:0]  m_axi1_arprot,
    output wire [            `TRV_M_USER_W-1:0]  m_axi1_aruser,
    output wire                                  m_axi1_arvalid,
    input  wire                                  m_axi1_arready,
    input  wire [              `TRV_M_ID_W-1:0]  m_axi1_rid,
    input  wire [              `TRV_DATA_W-1:0]  m_axi1_rdata,
    input  wire [                          1:0]  m_axi1_rresp,
    input  wire                                  m_axi1_rlast,
    input  wire                                  m_axi1_rvalid,
    output wire                                  m_axi1_rready
);

endmodule

// ============================================================================
// trv_tb_if.sv : testbench interfaces
// ============================================================================

`timescale 1ps / 1ps
`include "trv_defs.vh"

// ----------------------------------------------------------------------------
// Link controller side of one root port
// ----------------------------------------------------------------------------
interface trv_dll_if (
    input logic clk,
    input logic rst_n
);
  logic                          rx_valid;
  logic                          rx_ready;
  logic                          rx_sop;
  logic                          rx_eop;
  logic [       `TRV_DATA_W-1:0] rx_data;
  logic [    `TRV_LAST_DW_W-1:0] rx_last_dw;

  logic                          tx_valid;
  logic                          tx_ready;
  logic                          tx_sop;
  logic                          tx_eop;
  logic [       `TRV_DATA_W-1:0] tx_data;
  logic [    `TRV_LAST_DW_W-1:0] tx_last_dw;
  logic                          tx_nullify;

  logic [  `TRV_FC_HDR_W-1:0]    rxfc_ph_inc;
  logic [ `TRV_FC_DATA_W-1:0]    rxfc_pd_inc;
  logic [  `TRV_FC_HDR_W-1:0]    rxfc_nph_inc;
  logic [ `TRV_FC_DATA_W-1:0]    rxfc_npd_inc;

  logic [  `TRV_FC_HDR_W-1:0]    txfc_ph_limit;
  logic [ `TRV_FC_DATA_W-1:0]    txfc_pd_limit;
  logic [  `TRV_FC_HDR_W-1:0]    txfc_nph_limit;
  logic [ `TRV_FC_DATA_W-1:0]    txfc_npd_limit;
  logic [  `TRV_FC_HDR_W-1:0]    txfc_cplh_limit;
  logic [ `TRV_FC_DATA_W-1:0]    txfc_cpld_limit;
  logic [                 5:0]   txfc_inf;

  logic                          link_up;
  logic                          link_disable;
  logic [                 3:0]   irq_intx;
  logic                          irq_err;
endinterface

// ----------------------------------------------------------------------------
// Memory master (m_axi0, m_axi1)
// ----------------------------------------------------------------------------
interface trv_mem_if (
    input logic clk,
    input logic rst_n
);
  logic [   `TRV_M_ID_W-1:0] awid;
  logic [ `TRV_M_ADDR_W-1:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic [               3:0] awcache;
  logic [               2:0] awprot;
  logic [ `TRV_M_USER_W-1:0] awuser;
  logic                      awvalid;
  logic                      awready;
  logic [   `TRV_DATA_W-1:0] wdata;
  logic [   `TRV_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic [   `TRV_M_ID_W-1:0] bid;
  logic [               1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic [   `TRV_M_ID_W-1:0] arid;
  logic [ `TRV_M_ADDR_W-1:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic [ `TRV_M_USER_W-1:0] aruser;
  logic                      arvalid;
  logic                      arready;
  logic [   `TRV_M_ID_W-1:0] rid;
  logic [   `TRV_DATA_W-1:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;
endinterface

// ----------------------------------------------------------------------------
// CPU slave port (s_axi)
// ----------------------------------------------------------------------------
interface trv_cpu_if (
    input logic clk,
    input logic rst_n
);
  logic [   `TRV_S_ID_W-1:0] awid;
  logic [ `TRV_S_ADDR_W-1:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic                      awlock;
  logic [               3:0] awcache;
  logic [               2:0] awprot;
  logic                      awvalid;
  logic                      awready;
  logic [   `TRV_DATA_W-1:0] wdata;
  logic [   `TRV_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic [   `TRV_S_ID_W-1:0] bid;
  logic [               1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic [   `TRV_S_ID_W-1:0] arid;
  logic [ `TRV_S_ADDR_W-1:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic                      arlock;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic                      arvalid;
  logic                      arready;
  logic [   `TRV_S_ID_W-1:0] rid;
  logic [   `TRV_DATA_W-1:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;
endinterface

// ----------------------------------------------------------------------------
// APB4 control port
// ----------------------------------------------------------------------------
interface trv_apb_if (
    input logic clk,
    input logic rst_n
);
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [ `TRV_APB_ADDR_W-1:0]  paddr;
  logic [ `TRV_APB_DATA_W-1:0]  pwdata;
  logic [                 3:0]  pstrb;
  logic [                 2:0]  pprot;
  logic                         pready;
  logic [ `TRV_APB_DATA_W-1:0]  prdata;
  logic                         pslverr;
endinterface

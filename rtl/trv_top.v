// ============================================================================
// trv_top.v : Torrevieja-RC four-port root complex top level
// ============================================================================

`include "trv_defs.vh"

module trv_top #(
    parameter NUM_PORTS = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,

    // Receive streams from the link controllers
    input  wire [                NUM_PORTS-1:0] s_rx_valid,
    output wire [                NUM_PORTS-1:0] s_rx_ready,
    input  wire [                NUM_PORTS-1:0] s_rx_sop,
    input  wire [                NUM_PORTS-1:0] s_rx_eop,
    input  wire [    NUM_PORTS*`TRV_DATA_W-1:0] s_rx_data,
    input  wire [ NUM_PORTS*`TRV_LAST_DW_W-1:0] s_rx_last_dw,

    // Transmit streams to the link controllers
    output wire [                NUM_PORTS-1:0] m_tx_valid,
    input  wire [                NUM_PORTS-1:0] m_tx_ready,
    output wire [                NUM_PORTS-1:0] m_tx_sop,
    output wire [                NUM_PORTS-1:0] m_tx_eop,
    output wire [    NUM_PORTS*`TRV_DATA_W-1:0] m_tx_data,
    output wire [ NUM_PORTS*`TRV_LAST_DW_W-1:0] m_tx_last_dw,
    output wire [                NUM_PORTS-1:0] m_tx_nullify,

    // Receive credit return
    output wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0]  rxfc_ph_inc,
    output wire [NUM_PORTS*`TRV_FC_DATA_W-1:0]  rxfc_pd_inc,
    output wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0]  rxfc_nph_inc,
    output wire [NUM_PORTS*`TRV_FC_DATA_W-1:0]  rxfc_npd_inc,

    // Transmit credit limits
    input  wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0]  txfc_ph_limit,
    input  wire [NUM_PORTS*`TRV_FC_DATA_W-1:0]  txfc_pd_limit,
    input  wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0]  txfc_nph_limit,
    input  wire [NUM_PORTS*`TRV_FC_DATA_W-1:0]  txfc_npd_limit,
    input  wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0]  txfc_cplh_limit,
    input  wire [NUM_PORTS*`TRV_FC_DATA_W-1:0]  txfc_cpld_limit,
    input  wire [              NUM_PORTS*6-1:0] txfc_inf,

    // Link state
    input  wire [                NUM_PORTS-1:0] link_up,
    output wire [                NUM_PORTS-1:0] link_disable,

    // CPU slave
    input  wire [              `TRV_S_ID_W-1:0] s_axi_awid,
    input  wire [            `TRV_S_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                          7:0] s_axi_awlen,
    input  wire [                          2:0] s_axi_awsize,
    input  wire [                          1:0] s_axi_awburst,
    input  wire                                 s_axi_awlock,
    input  wire [                          3:0] s_axi_awcache,
    input  wire [                          2:0] s_axi_awprot,
    input  wire                                 s_axi_awvalid,
    output wire                                 s_axi_awready,
    input  wire [              `TRV_DATA_W-1:0] s_axi_wdata,
    input  wire [              `TRV_STRB_W-1:0] s_axi_wstrb,
    input  wire                                 s_axi_wlast,
    input  wire                                 s_axi_wvalid,
    output wire                                 s_axi_wready,
    output wire [              `TRV_S_ID_W-1:0] s_axi_bid,
    output wire [                          1:0] s_axi_bresp,
    output wire                                 s_axi_bvalid,
    input  wire                                 s_axi_bready,
    input  wire [              `TRV_S_ID_W-1:0] s_axi_arid,
    input  wire [            `TRV_S_ADDR_W-1:0] s_axi_araddr,
    input  wire [                          7:0] s_axi_arlen,
    input  wire [                          2:0] s_axi_arsize,
    input  wire [                          1:0] s_axi_arburst,
    input  wire                                 s_axi_arlock,
    input  wire [                          3:0] s_axi_arcache,
    input  wire [                          2:0] s_axi_arprot,
    input  wire                                 s_axi_arvalid,
    output wire                                 s_axi_arready,
    output wire [              `TRV_S_ID_W-1:0] s_axi_rid,
    output wire [              `TRV_DATA_W-1:0] s_axi_rdata,
    output wire [                          1:0] s_axi_rresp,
    output wire                                 s_axi_rlast,
    output wire                                 s_axi_rvalid,
    input  wire                                 s_axi_rready,

    // Memory master 0
    output wire [              `TRV_M_ID_W-1:0] m_axi0_awid,
    output wire [            `TRV_M_ADDR_W-1:0] m_axi0_awaddr,
    output wire [                          7:0] m_axi0_awlen,
    output wire [                          2:0] m_axi0_awsize,
    output wire [                          1:0] m_axi0_awburst,
    output wire [                          3:0] m_axi0_awcache,
    output wire [                          2:0] m_axi0_awprot,
    output wire [            `TRV_M_USER_W-1:0] m_axi0_awuser,
    output wire                                 m_axi0_awvalid,
    input  wire                                 m_axi0_awready,
    output wire [              `TRV_DATA_W-1:0] m_axi0_wdata,
    output wire [              `TRV_STRB_W-1:0] m_axi0_wstrb,
    output wire                                 m_axi0_wlast,
    output wire                                 m_axi0_wvalid,
    input  wire                                 m_axi0_wready,
    input  wire [              `TRV_M_ID_W-1:0] m_axi0_bid,
    input  wire [                          1:0] m_axi0_bresp,
    input  wire                                 m_axi0_bvalid,
    output wire                                 m_axi0_bready,
    output wire [              `TRV_M_ID_W-1:0] m_axi0_arid,
    output wire [            `TRV_M_ADDR_W-1:0] m_axi0_araddr,
    output wire [                          7:0] m_axi0_arlen,
    output wire [                          2:0] m_axi0_arsize,
    output wire [                          1:0] m_axi0_arburst,
    output wire [                          3:0] m_axi0_arcache,
    output wire [                          2:0] m_axi0_arprot,
    output wire [            `TRV_M_USER_W-1:0] m_axi0_aruser,
    output wire                                 m_axi0_arvalid,
    input  wire                                 m_axi0_arready,
    input  wire [              `TRV_M_ID_W-1:0] m_axi0_rid,
    input  wire [              `TRV_DATA_W-1:0] m_axi0_rdata,
    input  wire [                          1:0] m_axi0_rresp,
    input  wire                                 m_axi0_rlast,
    input  wire                                 m_axi0_rvalid,
    output wire                                 m_axi0_rready,

    // Memory master 1
    output wire [              `TRV_M_ID_W-1:0] m_axi1_awid,
    output wire [            `TRV_M_ADDR_W-1:0] m_axi1_awaddr,
    output wire [                          7:0] m_axi1_awlen,
    output wire [                          2:0] m_axi1_awsize,
    output wire [                          1:0] m_axi1_awburst,
    output wire [                          3:0] m_axi1_awcache,
    output wire [                          2:0] m_axi1_awprot,
    output wire [            `TRV_M_USER_W-1:0] m_axi1_awuser,
    output wire                                 m_axi1_awvalid,
    input  wire                                 m_axi1_awready,
    output wire [              `TRV_DATA_W-1:0] m_axi1_wdata,
    output wire [              `TRV_STRB_W-1:0] m_axi1_wstrb,
    output wire                                 m_axi1_wlast,
    output wire                                 m_axi1_wvalid,
    input  wire                                 m_axi1_wready,
    input  wire [              `TRV_M_ID_W-1:0] m_axi1_bid,
    input  wire [                          1:0] m_axi1_bresp,
    input  wire                                 m_axi1_bvalid,
    output wire                                 m_axi1_bready,
    output wire [              `TRV_M_ID_W-1:0] m_axi1_arid,
    output wire [            `TRV_M_ADDR_W-1:0] m_axi1_araddr,
    output wire [                          7:0] m_axi1_arlen,
    output wire [                          2:0] m_axi1_arsize,
    output wire [                          1:0] m_axi1_arburst,
    output wire [                          3:0] m_axi1_arcache,
    output wire [                          2:0] m_axi1_arprot,
    output wire [            `TRV_M_USER_W-1:0] m_axi1_aruser,
    output wire                                 m_axi1_arvalid,
    input  wire                                 m_axi1_arready,
    input  wire [              `TRV_M_ID_W-1:0] m_axi1_rid,
    input  wire [              `TRV_DATA_W-1:0] m_axi1_rdata,
    input  wire [                          1:0] m_axi1_rresp,
    input  wire                                 m_axi1_rlast,
    input  wire                                 m_axi1_rvalid,
    output wire                                 m_axi1_rready,

    // Control
    input  wire                                 s_apb_psel,
    input  wire                                 s_apb_penable,
    input  wire                                 s_apb_pwrite,
    input  wire [          `TRV_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [          `TRV_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                          3:0] s_apb_pstrb,
    input  wire [                          2:0] s_apb_pprot,
    output wire                                 s_apb_pready,
    output wire [          `TRV_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                 s_apb_pslverr,

    // Interrupts
    output wire [                NUM_PORTS-1:0] irq_err,
    output wire [              NUM_PORTS*4-1:0] irq_intx
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  localparam TAGS = 1 << `TRV_TAG_IDX_W;

  // Configuration and containment
  wire [    NUM_PORTS*`TRV_CFG_W-1:0] cfg_all;
  wire [                        19:0] ecam_base;
  wire                                commit_pending;
  wire [               NUM_PORTS-1:0] quiesce_rx;
  wire                                quiesce_ob;
  wire [               NUM_PORTS-1:0] commit;
  wire [               NUM_PORTS-1:0] link_enable;
  wire [NUM_PORTS*`TRV_CTN_STATE_W-1:0] ctn_state;
  wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_cause;
  wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_trig_seen;
  wire [               NUM_PORTS-1:0] ctn_contain_event;
  wire [               NUM_PORTS-1:0] port_running;
  wire [               NUM_PORTS-1:0] tx_stop;
  wire [               NUM_PORTS-1:0] rx_discard;
  wire [               NUM_PORTS-1:0] flush;
  wire [               NUM_PORTS-1:0] owed_idle;

  // Inbound descriptors
  wire [               NUM_PORTS-1:0] ibd_valid;
  wire [               NUM_PORTS-1:0] ibd_ready;
  wire [    NUM_PORTS*`TRV_IBD_W-1:0] ibd;

  // Posted buffers
  wire [               NUM_PORTS-1:0] pb_rd_en;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_rd_line;
  wire [   NUM_PORTS*`TRV_DATA_W-1:0] pb_rd_data;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_rd_next;
  wire [               NUM_PORTS-1:0] pb_peer_rd_en;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_peer_rd_line;
  wire [               NUM_PORTS-1:0] pb_peer_rd_grant;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_peer_rd_next;
  wire [               NUM_PORTS-1:0] dw_free_valid;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] dw_free_head;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] dw_free_tail;
  wire [NUM_PORTS*`TRV_PB_NLINES_W-1:0] dw_free_nlines;
  wire [             NUM_PORTS*6-1:0] dw_free_pd;
  wire [               NUM_PORTS-1:0] pc_free_valid;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pc_free_head;
  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pc_free_tail;
  wire [NUM_PORTS*`TRV_PB_NLINES_W-1:0] pc_free_nlines;
  wire [             NUM_PORTS*6-1:0] pc_free_pd;

  // Posted issue and write completions
  wire [               NUM_PORTS-1:0] wr0_valid;
  wire [               NUM_PORTS-1:0] wr0_ready;
  wire [    NUM_PORTS*`TRV_IBD_W-1:0] wr0_desc;
  wire [               NUM_PORTS-1:0] wr1_valid;
  wire [               NUM_PORTS-1:0] wr1_ready;
  wire [    NUM_PORTS*`TRV_IBD_W-1:0] wr1_desc;
  wire                                wc0_valid;
  wire [                         1:0] wc0_port;
  wire [            `TRV_EPOCH_W-1:0] wc0_epoch;
  wire [           `TRV_STREAM_W-1:0] wc0_stream;
  wire                                wc1_valid;
  wire [                         1:0] wc1_port;
  wire [            `TRV_EPOCH_W-1:0] wc1_epoch;
  wire [           `TRV_STREAM_W-1:0] wc1_stream;
  wire [               NUM_PORTS-1:0] bresp_err;

  // Non-posted issue and completions toward the ports
  wire [               NUM_PORTS-1:0] np_valid;
  wire [               NUM_PORTS-1:0] np_ready;
  wire [    NUM_PORTS*`TRV_IBD_W-1:0] np_desc;
  wire [               NUM_PORTS-1:0] ret_nph;
  wire [             NUM_PORTS*6-1:0] ret_npd;
  wire [               NUM_PORTS-1:0] txc_valid;
  wire [               NUM_PORTS-1:0] txc_ready;
  wire [               NUM_PORTS-1:0] txc_sop;
  wire [               NUM_PORTS-1:0] txc_eop;
  wire [   NUM_PORTS*`TRV_DATA_W-1:0] txc_data;
  wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] txc_last_dw;
  wire [               NUM_PORTS-1:0] txc_ro;
  wire [               NUM_PORTS-1:0] dmar_idle;
  wire [               NUM_PORTS-1:0] rresp_err;

  // Outbound requests, completion pool and release
  wire                                txr_valid;
  wire                                txr_ready;
  wire [                         1:0] txr_port;
  wire                                txr_np;
  wire                                txr_sop;
  wire                                txr_eop;
  wire [             `TRV_DATA_W-1:0] txr_data;
  wire [          `TRV_LAST_DW_W-1:0] txr_last_dw;
  wire [               NUM_PORTS-1:0] cpl_wr_valid;
  wire [   NUM_PORTS*`TRV_DATA_W-1:0] cpl_wr_data;
  wire [               NUM_PORTS-1:0] cpl_end_valid;
  wire [               NUM_PORTS-1:0] cpl_end_ok;
  wire [               NUM_PORTS-1:0] cpl_arrive_valid;
  wire [    NUM_PORTS*`TRV_IBD_W-1:0] cpl_arrive_desc;
  wire [              NUM_PORTS*TAGS-1:0] tag_pending;
  wire [NUM_PORTS*TAGS*`TRV_TAG_GEN_W-1:0] tag_gen;
  wire                                rel_valid;
  wire                                rel_ready;
  wire [                         1:0] rel_port;
  wire [              `TRV_IBD_W-1:0] rel_desc;
  wire                                cfg_req_valid;
  wire                                cfg_req_ready;
  wire                                cfg_req_write;
  wire [                         1:0] cfg_req_dev;
  wire [                         9:0] cfg_req_reg;
  wire [                         3:0] cfg_req_be;
  wire [                        31:0] cfg_req_data;
  wire                                cfg_rsp_valid;
  wire [                        31:0] cfg_rsp_data;
  wire [               NUM_PORTS-1:0] ob_idle;
  wire [               NUM_PORTS-1:0] trig_cto;
  wire [               NUM_PORTS-1:0] ev_cpl_err;

  // Transmit credits
  wire [             NUM_PORTS*3-1:0] tx_head_valid;
  wire [             NUM_PORTS*6-1:0] tx_need_pd;
  wire [             NUM_PORTS*6-1:0] tx_need_npd;
  wire [             NUM_PORTS*6-1:0] tx_need_cpld;
  wire [               NUM_PORTS-1:0] tx_ok_p;
  wire [               NUM_PORTS-1:0] tx_ok_np;
  wire [               NUM_PORTS-1:0] tx_ok_cpl;
  wire [               NUM_PORTS-1:0] tx_consume_valid;
  wire [             NUM_PORTS*2-1:0] tx_consume_class;
  wire [             NUM_PORTS*6-1:0] tx_consume_data;
  wire [               NUM_PORTS-1:0] ord_idle;
  wire [               NUM_PORTS-1:0] intx_valid;
  wire [             NUM_PORTS*3-1:0] intx;

  // Per-port events
  wire [             NUM_PORTS*2-1:0] ret_ph;
  wire [             NUM_PORTS*8-1:0] ret_pd;
  wire [     NUM_PORTS*`TRV_EV_W-1:0] rx_ev;
  wire [           NUM_PORTS*128-1:0] rx_ev_hdr;
  wire [            NUM_PORTS*16-1:0] rx_ev_src_id;
  wire [               NUM_PORTS-1:0] trig_fatal;
  wire [               NUM_PORTS-1:0] trig_nonfatal;
  wire [               NUM_PORTS-1:0] trig_malformed;
  wire [               NUM_PORTS-1:0] trig_txstall;
  wire [               NUM_PORTS-1:0] rx_idle;

  // Block outputs ahead of their reset gate
  wire [               NUM_PORTS-1:0] s_rx_ready_core;
  wire [               NUM_PORTS-1:0] m_tx_valid_core;
  wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0] rxfc_ph_inc_core;
  wire [NUM_PORTS*`TRV_FC_DATA_W-1:0] rxfc_pd_inc_core;
  wire [ NUM_PORTS*`TRV_FC_HDR_W-1:0] rxfc_nph_inc_core;
  wire [NUM_PORTS*`TRV_FC_DATA_W-1:0] rxfc_npd_inc_core;
  wire [               NUM_PORTS-1:0] link_disable_core;
  wire                                s_axi_awready_core;
  wire                                s_axi_wready_core;
  wire                                s_axi_bvalid_core;
  wire                                s_axi_arready_core;
  wire                                s_axi_rvalid_core;
  wire                                m_axi0_awvalid_core;
  wire                                m_axi0_wvalid_core;
  wire                                m_axi0_bready_core;
  wire                                m_axi0_arvalid_core;
  wire                                m_axi0_rready_core;
  wire                                m_axi1_awvalid_core;
  wire                                m_axi1_wvalid_core;
  wire                                m_axi1_bready_core;
  wire                                m_axi1_arvalid_core;
  wire                                m_axi1_rready_core;

  assign owed_idle = rx_idle & ord_idle & dmar_idle & ob_idle;

  // ==========================================================================
  // Per-port units
  // ==========================================================================
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [`TRV_CFG_W-1:0] port_cfg;

      assign port_cfg = cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W];

      trv_tlrx #(
          .NUM_PORTS(NUM_PORTS),
          .PORT_ID  (port)
      ) u_tlrx (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_rx_valid      (s_rx_valid[port]),
          .s_rx_ready      (s_rx_ready_core[port]),
          .s_rx_sop        (s_rx_sop[port]),
          .s_rx_eop        (s_rx_eop[port]),
          .s_rx_data       (s_rx_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .s_rx_last_dw    (s_rx_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W]),
          .cfg_all         (cfg_all),
          .port_running    (port_running),
          .discard         (rx_discard[port]),
          .link_disable    (link_disable_core[port]),
          .commit_pending  (commit_pending),
          .quiesce         (quiesce_rx[port]),
          .ibd_valid       (ibd_valid[port]),
          .ibd_ready       (ibd_ready[port]),
          .ibd             (ibd[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .pb_rd_en        (pb_rd_en[port]),
          .pb_rd_line      (pb_rd_line[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pb_rd_data      (pb_rd_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .pb_rd_next      (pb_rd_next[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pb_peer_rd_en   (pb_peer_rd_en[port]),
          .pb_peer_rd_line (pb_peer_rd_line[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pb_peer_rd_grant(pb_peer_rd_grant[port]),
          .pb_peer_rd_next (pb_peer_rd_next[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .dw_free_valid   (dw_free_valid[port]),
          .dw_free_head    (dw_free_head[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .dw_free_tail    (dw_free_tail[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .dw_free_nlines  (dw_free_nlines[port*`TRV_PB_NLINES_W+:`TRV_PB_NLINES_W]),
          .dw_free_pd      (dw_free_pd[port*6+:6]),
          .pc_free_valid   (pc_free_valid[port]),
          .pc_free_head    (pc_free_head[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pc_free_tail    (pc_free_tail[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pc_free_nlines  (pc_free_nlines[port*`TRV_PB_NLINES_W+:`TRV_PB_NLINES_W]),
          .pc_free_pd      (pc_free_pd[port*6+:6]),
          .cpl_wr_valid    (cpl_wr_valid[port]),
          .cpl_wr_data     (cpl_wr_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .cpl_end_valid   (cpl_end_valid[port]),
          .cpl_end_ok      (cpl_end_ok[port]),
          .cpl_arrive_valid(cpl_arrive_valid[port]),
          .cpl_arrive_desc (cpl_arrive_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .tag_pending     (tag_pending[port*TAGS+:TAGS]),
          .tag_gen         (tag_gen[port*TAGS*`TRV_TAG_GEN_W+:TAGS*`TRV_TAG_GEN_W]),
          .ret_ph          (ret_ph[port*2+:2]),
          .ret_pd          (ret_pd[port*8+:8]),
          .ev              (rx_ev[port*`TRV_EV_W+:`TRV_EV_W]),
          .ev_hdr          (rx_ev_hdr[port*128+:128]),
          .ev_src_id       (rx_ev_src_id[port*16+:16]),
          .trig_fatal      (trig_fatal[port]),
          .trig_nonfatal   (trig_nonfatal[port]),
          .trig_malformed  (trig_malformed[port]),
          .idle            (rx_idle[port])
      );

      trv_fc u_fc (
          .clk             (clk),
          .rst_n           (rst_n),
          .link_up         (link_up[port]),
          .rxfc_ph_inc     (rxfc_ph_inc_core[port*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]),
          .rxfc_pd_inc     (rxfc_pd_inc_core[port*`TRV_FC_DATA_W+:`TRV_FC_DATA_W]),
          .rxfc_nph_inc    (rxfc_nph_inc_core[port*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]),
          .rxfc_npd_inc    (rxfc_npd_inc_core[port*`TRV_FC_DATA_W+:`TRV_FC_DATA_W]),
          .ret_ph          (ret_ph[port*2+:2]),
          .ret_pd          (ret_pd[port*8+:8]),
          .ret_nph         (ret_nph[port]),
          .ret_npd         (ret_npd[port*6+:6]),
          .txfc_ph_limit   (txfc_ph_limit[port*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]),
          .txfc_pd_limit   (txfc_pd_limit[port*`TRV_FC_DATA_W+:`TRV_FC_DATA_W]),
          .txfc_nph_limit  (txfc_nph_limit[port*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]),
          .txfc_npd_limit  (txfc_npd_limit[port*`TRV_FC_DATA_W+:`TRV_FC_DATA_W]),
          .txfc_cplh_limit (txfc_cplh_limit[port*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]),
          .txfc_cpld_limit (txfc_cpld_limit[port*`TRV_FC_DATA_W+:`TRV_FC_DATA_W]),
          .txfc_inf        (txfc_inf[port*6+:6]),
          .tx_head_valid   (tx_head_valid[port*3+:3]),
          .tx_need_pd      (tx_need_pd[port*6+:6]),
          .tx_need_npd     (tx_need_npd[port*6+:6]),
          .tx_need_cpld    (tx_need_cpld[port*6+:6]),
          .tx_ok_p         (tx_ok_p[port]),
          .tx_ok_np        (tx_ok_np[port]),
          .tx_ok_cpl       (tx_ok_cpl[port]),
          .tx_consume_valid(tx_consume_valid[port]),
          .tx_consume_class(tx_consume_class[port*2+:2]),
          .tx_consume_data (tx_consume_data[port*6+:6]),
          .m_tx_valid      (m_tx_valid_core[port]),
          .m_tx_ready      (m_tx_ready[port]),
          .stall_timeout   (port_cfg[`TRV_CFG_STALL_TIMEOUT]),
          .trig_txstall    (trig_txstall[port])
      );

      trv_ctn u_ctn (
          .clk           (clk),
          .rst_n         (rst_n),
          .link_up       (link_up[port]),
          .link_enable   (link_enable[port]),
          .commit        (commit[port]),
          .trig_en       (port_cfg[`TRV_CFG_TRIG_EN]),
          .trig_fatal    (trig_fatal[port]),
          .trig_nonfatal (trig_nonfatal[port]),
          .trig_cto      (trig_cto[port]),
          .trig_malformed(trig_malformed[port]),
          .trig_txstall  (trig_txstall[port]),
          .owed_idle     (owed_idle[port]),
          .state         (ctn_state[port*`TRV_CTN_STATE_W+:`TRV_CTN_STATE_W]),
          .running       (port_running[port]),
          .tx_stop       (tx_stop[port]),
          .rx_discard    (rx_discard[port]),
          .flush         (flush[port]),
          .link_disable  (link_disable_core[port]),
          .trig_seen     (ctn_trig_seen[port*`TRV_TRIG_W+:`TRV_TRIG_W]),
          .cause         (ctn_cause[port*`TRV_TRIG_W+:`TRV_TRIG_W]),
          .contain_event (ctn_contain_event[port])
      );

    end
  endgenerate

  // ==========================================================================
  // Shared units
  // ==========================================================================
  trv_ord #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ord (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_all         (cfg_all),
      .ibd_valid       (ibd_valid),
      .ibd_ready       (ibd_ready),
      .ibd             (ibd),
      .wr0_valid       (wr0_valid),
      .wr0_ready       (wr0_ready),
      .wr0_desc        (wr0_desc),
      .wr1_valid       (wr1_valid),
      .wr1_ready       (wr1_ready),
      .wr1_desc        (wr1_desc),
      .wc0_valid       (wc0_valid),
      .wc0_port        (wc0_port),
      .wc0_epoch       (wc0_epoch),
      .wc0_stream      (wc0_stream),
      .wc1_valid       (wc1_valid),
      .wc1_port        (wc1_port),
      .wc1_epoch       (wc1_epoch),
      .wc1_stream      (wc1_stream),
      .np_valid        (np_valid),
      .np_ready        (np_ready),
      .np_desc         (np_desc),
      .ret_nph         (ret_nph),
      .ret_npd         (ret_npd),
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel_port        (rel_port),
      .rel_desc        (rel_desc),
      .intx_valid      (intx_valid),
      .intx            (intx),
      .pb_peer_rd_en   (pb_peer_rd_en),
      .pb_peer_rd_line (pb_peer_rd_line),
      .pb_peer_rd_grant(pb_peer_rd_grant),
      .pb_peer_rd_next (pb_peer_rd_next),
      .pb_rd_data      (pb_rd_data),
      .pc_free_valid   (pc_free_valid),
      .pc_free_head    (pc_free_head),
      .pc_free_tail    (pc_free_tail),
      .pc_free_nlines  (pc_free_nlines),
      .pc_free_pd      (pc_free_pd),
      .txr_valid       (txr_valid),
      .txr_ready       (txr_ready),
      .txr_port        (txr_port),
      .txr_np          (txr_np),
      .txr_sop         (txr_sop),
      .txr_eop         (txr_eop),
      .txr_data        (txr_data),
      .txr_last_dw     (txr_last_dw),
      .txc_valid       (txc_valid),
      .txc_ready       (txc_ready),
      .txc_sop         (txc_sop),
      .txc_eop         (txc_eop),
      .txc_data        (txc_data),
      .txc_last_dw     (txc_last_dw),
      .txc_ro          (txc_ro),
      .tx_head_valid   (tx_head_valid),
      .tx_need_pd      (tx_need_pd),
      .tx_need_npd     (tx_need_npd),
      .tx_need_cpld    (tx_need_cpld),
      .tx_ok_p         (tx_ok_p),
      .tx_ok_np        (tx_ok_np),
      .tx_ok_cpl       (tx_ok_cpl),
      .tx_consume_valid(tx_consume_valid),
      .tx_consume_class(tx_consume_class),
      .tx_consume_data (tx_consume_data),
      .m_tx_valid      (m_tx_valid_core),
      .m_tx_ready      (m_tx_ready),
      .m_tx_sop        (m_tx_sop),
      .m_tx_eop        (m_tx_eop),
      .m_tx_data       (m_tx_data),
      .m_tx_last_dw    (m_tx_last_dw),
      .m_tx_nullify    (m_tx_nullify),
      .port_running    (port_running),
      .tx_stop         (tx_stop),
      .flush           (flush),
      .idle            (ord_idle)
  );

  trv_dmaw #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dmaw (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr0_valid     (wr0_valid),
      .wr0_ready     (wr0_ready),
      .wr0_desc      (wr0_desc),
      .wr1_valid     (wr1_valid),
      .wr1_ready     (wr1_ready),
      .wr1_desc      (wr1_desc),
      .pb_rd_en      (pb_rd_en),
      .pb_rd_line    (pb_rd_line),
      .pb_rd_data    (pb_rd_data),
      .pb_rd_next    (pb_rd_next),
      .dw_free_valid (dw_free_valid),
      .dw_free_head  (dw_free_head),
      .dw_free_tail  (dw_free_tail),
      .dw_free_nlines(dw_free_nlines),
      .dw_free_pd    (dw_free_pd),
      .wc0_valid     (wc0_valid),
      .wc0_port      (wc0_port),
      .wc0_epoch     (wc0_epoch),
      .wc0_stream    (wc0_stream),
      .wc1_valid     (wc1_valid),
      .wc1_port      (wc1_port),
      .wc1_epoch     (wc1_epoch),
      .wc1_stream    (wc1_stream),
      .bresp_err     (bresp_err),
      .m_axi0_awid   (m_axi0_awid),
      .m_axi0_awaddr (m_axi0_awaddr),
      .m_axi0_awlen  (m_axi0_awlen),
      .m_axi0_awsize (m_axi0_awsize),
      .m_axi0_awburst(m_axi0_awburst),
      .m_axi0_awcache(m_axi0_awcache),
      .m_axi0_awprot (m_axi0_awprot),
      .m_axi0_awuser (m_axi0_awuser),
      .m_axi0_awvalid(m_axi0_awvalid_core),
      .m_axi0_awready(m_axi0_awready),
      .m_axi0_wdata  (m_axi0_wdata),
      .m_axi0_wstrb  (m_axi0_wstrb),
      .m_axi0_wlast  (m_axi0_wlast),
      .m_axi0_wvalid (m_axi0_wvalid_core),
      .m_axi0_wready (m_axi0_wready),
      .m_axi0_bid    (m_axi0_bid),
      .m_axi0_bresp  (m_axi0_bresp),
      .m_axi0_bvalid (m_axi0_bvalid),
      .m_axi0_bready (m_axi0_bready_core),
      .m_axi1_awid   (m_axi1_awid),
      .m_axi1_awaddr (m_axi1_awaddr),
      .m_axi1_awlen  (m_axi1_awlen),
      .m_axi1_awsize (m_axi1_awsize),
      .m_axi1_awburst(m_axi1_awburst),
      .m_axi1_awcache(m_axi1_awcache),
      .m_axi1_awprot (m_axi1_awprot),
      .m_axi1_awuser (m_axi1_awuser),
      .m_axi1_awvalid(m_axi1_awvalid_core),
      .m_axi1_awready(m_axi1_awready),
      .m_axi1_wdata  (m_axi1_wdata),
      .m_axi1_wstrb  (m_axi1_wstrb),
      .m_axi1_wlast  (m_axi1_wlast),
      .m_axi1_wvalid (m_axi1_wvalid_core),
      .m_axi1_wready (m_axi1_wready),
      .m_axi1_bid    (m_axi1_bid),
      .m_axi1_bresp  (m_axi1_bresp),
      .m_axi1_bvalid (m_axi1_bvalid),
      .m_axi1_bready (m_axi1_bready_core)
  );

  trv_dmar #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dmar (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_all       (cfg_all),
      .np_valid      (np_valid),
      .np_ready      (np_ready),
      .np_desc       (np_desc),
      .txc_valid     (txc_valid),
      .txc_ready     (txc_ready),
      .txc_sop       (txc_sop),
      .txc_eop       (txc_eop),
      .txc_data      (txc_data),
      .txc_last_dw   (txc_last_dw),
      .txc_ro        (txc_ro),
      .port_running  (port_running),
      .link_ready    (m_tx_ready),
      .idle          (dmar_idle),
      .rresp_err     (rresp_err),
      .m_axi0_arid   (m_axi0_arid),
      .m_axi0_araddr (m_axi0_araddr),
      .m_axi0_arlen  (m_axi0_arlen),
      .m_axi0_arsize (m_axi0_arsize),
      .m_axi0_arburst(m_axi0_arburst),
      .m_axi0_arcache(m_axi0_arcache),
      .m_axi0_arprot (m_axi0_arprot),
      .m_axi0_aruser (m_axi0_aruser),
      .m_axi0_arvalid(m_axi0_arvalid_core),
      .m_axi0_arready(m_axi0_arready),
      .m_axi0_rid    (m_axi0_rid),
      .m_axi0_rdata  (m_axi0_rdata),
      .m_axi0_rresp  (m_axi0_rresp),
      .m_axi0_rlast  (m_axi0_rlast),
      .m_axi0_rvalid (m_axi0_rvalid),
      .m_axi0_rready (m_axi0_rready_core),
      .m_axi1_arid   (m_axi1_arid),
      .m_axi1_araddr (m_axi1_araddr),
      .m_axi1_arlen  (m_axi1_arlen),
      .m_axi1_arsize (m_axi1_arsize),
      .m_axi1_arburst(m_axi1_arburst),
      .m_axi1_arcache(m_axi1_arcache),
      .m_axi1_arprot (m_axi1_arprot),
      .m_axi1_aruser (m_axi1_aruser),
      .m_axi1_arvalid(m_axi1_arvalid_core),
      .m_axi1_arready(m_axi1_arready),
      .m_axi1_rid    (m_axi1_rid),
      .m_axi1_rdata  (m_axi1_rdata),
      .m_axi1_rresp  (m_axi1_rresp),
      .m_axi1_rlast  (m_axi1_rlast),
      .m_axi1_rvalid (m_axi1_rvalid),
      .m_axi1_rready (m_axi1_rready_core)
  );

  trv_obreq #(
      .NUM_PORTS(NUM_PORTS)
  ) u_obreq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_all       (cfg_all),
      .ecam_base     (ecam_base),
      .port_running  (port_running),
      .commit_pending(commit_pending),
      .quiesce       (quiesce_ob),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready_core),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready_core),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid_core),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready_core),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid_core),
      .s_axi_rready  (s_axi_rready),
      .txr_valid     (txr_valid),
      .txr_ready     (txr_ready),
      .txr_port      (txr_port),
      .txr_np        (txr_np),
      .txr_sop       (txr_sop),
      .txr_eop       (txr_eop),
      .txr_data      (txr_data),
      .txr_last_dw   (txr_last_dw),
      .cpl_wr_valid  (cpl_wr_valid),
      .cpl_wr_data   (cpl_wr_data),
      .cpl_end_valid (cpl_end_valid),
      .cpl_end_ok    (cpl_end_ok),
      .cpl_arrive_valid(cpl_arrive_valid),
      .cpl_arrive_desc (cpl_arrive_desc),
      .tag_pending   (tag_pending),
      .tag_gen       (tag_gen),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel_port      (rel_port),
      .rel_desc      (rel_desc),
      .cfg_req_valid (cfg_req_valid),
      .cfg_req_ready (cfg_req_ready),
      .cfg_req_write (cfg_req_write),
      .cfg_req_dev   (cfg_req_dev),
      .cfg_req_reg   (cfg_req_reg),
      .cfg_req_be    (cfg_req_be),
      .cfg_req_data  (cfg_req_data),
      .cfg_rsp_valid (cfg_rsp_valid),
      .cfg_rsp_data  (cfg_rsp_data),
      .flush         (flush),
      .idle          (ob_idle),
      .trig_cto      (trig_cto),
      .ev_cpl_err    (ev_cpl_err)
  );

  trv_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .cfg_req_valid    (cfg_req_valid),
      .cfg_req_ready    (cfg_req_ready),
      .cfg_req_write    (cfg_req_write),
      .cfg_req_dev      (cfg_req_dev),
      .cfg_req_reg      (cfg_req_reg),
      .cfg_req_be       (cfg_req_be),
      .cfg_req_data     (cfg_req_data),
      .cfg_rsp_valid    (cfg_rsp_valid),
      .cfg_rsp_data     (cfg_rsp_data),
      .cfg_all          (cfg_all),
      .ecam_base        (ecam_base),
      .commit_pending   (commit_pending),
      .quiesce_rx       (quiesce_rx),
      .quiesce_ob       (quiesce_ob),
      .commit           (commit),
      .link_enable      (link_enable),
      .link_up          (link_up),
      .ctn_state        (ctn_state),
      .ctn_cause        (ctn_cause),
      .ctn_trig_seen    (ctn_trig_seen),
      .ctn_contain_event(ctn_contain_event),
      .rx_ev            (rx_ev),
      .rx_ev_hdr        (rx_ev_hdr),
      .rx_ev_src_id     (rx_ev_src_id),
      .bresp_err        (bresp_err),
      .rresp_err        (rresp_err),
      .cpl_timeout      (trig_cto),
      .cpl_err          (ev_cpl_err),
      .intx_valid       (intx_valid),
      .intx             (intx),
      .irq_err          (irq_err),
      .irq_intx         (irq_intx)
  );

  // ==========================================================================
  // Output reset gate
  // ==========================================================================
  // Handshake and credit outputs are held off while rst_n is low, from the
  // first cycle of reset on, before the flops behind them are reset. Units
  // read the ungated signals, to keep rst_n out of every path between units.
  assign s_rx_ready     = s_rx_ready_core & {NUM_PORTS{rst_n}};
  assign m_tx_valid     = m_tx_valid_core & {NUM_PORTS{rst_n}};
  assign rxfc_ph_inc    = rxfc_ph_inc_core & {(NUM_PORTS * `TRV_FC_HDR_W) {rst_n}};
  assign rxfc_pd_inc    = rxfc_pd_inc_core & {(NUM_PORTS * `TRV_FC_DATA_W) {rst_n}};
  assign rxfc_nph_inc   = rxfc_nph_inc_core & {(NUM_PORTS * `TRV_FC_HDR_W) {rst_n}};
  assign rxfc_npd_inc   = rxfc_npd_inc_core & {(NUM_PORTS * `TRV_FC_DATA_W) {rst_n}};
  assign link_disable   = link_disable_core | {NUM_PORTS{!rst_n}};

  assign s_axi_awready  = s_axi_awready_core && rst_n;
  assign s_axi_wready   = s_axi_wready_core && rst_n;
  assign s_axi_bvalid   = s_axi_bvalid_core && rst_n;
  assign s_axi_arready  = s_axi_arready_core && rst_n;
  assign s_axi_rvalid   = s_axi_rvalid_core && rst_n;

  assign m_axi0_awvalid = m_axi0_awvalid_core && rst_n;
  assign m_axi0_wvalid  = m_axi0_wvalid_core && rst_n;
  assign m_axi0_bready  = m_axi0_bready_core && rst_n;
  assign m_axi0_arvalid = m_axi0_arvalid_core && rst_n;
  assign m_axi0_rready  = m_axi0_rready_core && rst_n;
  assign m_axi1_awvalid = m_axi1_awvalid_core && rst_n;
  assign m_axi1_wvalid  = m_axi1_wvalid_core && rst_n;
  assign m_axi1_bready  = m_axi1_bready_core && rst_n;
  assign m_axi1_arvalid = m_axi1_arvalid_core && rst_n;
  assign m_axi1_rready  = m_axi1_rready_core && rst_n;

endmodule

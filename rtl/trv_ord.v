// ============================================================================
// trv_ord.v : inbound ordering engine and transmit queues
// ============================================================================

`include "trv_defs.vh"

module trv_ord #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,

    // Inbound descriptors
    input  wire [           NUM_PORTS-1:0] ibd_valid,
    output wire [           NUM_PORTS-1:0] ibd_ready,
    input  wire [NUM_PORTS*`TRV_IBD_W-1:0] ibd,

    // Posted issue, master 0
    output wire [           NUM_PORTS-1:0] wr0_valid,
    input  wire [           NUM_PORTS-1:0] wr0_ready,
    output wire [NUM_PORTS*`TRV_IBD_W-1:0] wr0_desc,

    // Posted issue, master 1
    output wire [           NUM_PORTS-1:0] wr1_valid,
    input  wire [           NUM_PORTS-1:0] wr1_ready,
    output wire [NUM_PORTS*`TRV_IBD_W-1:0] wr1_desc,

    // Write completions
    input wire                     wc0_valid,
    input wire [              1:0] wc0_port,
    input wire [ `TRV_EPOCH_W-1:0] wc0_epoch,
    input wire [`TRV_STREAM_W-1:0] wc0_stream,
    input wire                     wc1_valid,
    input wire [              1:0] wc1_port,
    input wire [ `TRV_EPOCH_W-1:0] wc1_epoch,
    input wire [`TRV_STREAM_W-1:0] wc1_stream,

    // Non-posted issue
    output wire [           NUM_PORTS-1:0] np_valid,
    input  wire [           NUM_PORTS-1:0] np_ready,
    output wire [NUM_PORTS*`TRV_IBD_W-1:0] np_desc,
    output wire [           NUM_PORTS-1:0] ret_nph,
    output wire [         NUM_PORTS*6-1:0] ret_npd,

    // Completion release
    output wire                  rel_valid,
    input  wire                  rel_ready,
    output wire [           1:0] rel_port,
    output wire [`TRV_IBD_W-1:0] rel_desc,

    // INTx level changes at release
    output wire [  NUM_PORTS-1:0] intx_valid,
    output wire [NUM_PORTS*3-1:0] intx,

    // Peer copy reads and disposal
    output wire [                 NUM_PORTS-1:0] pb_peer_rd_en,
    output wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_peer_rd_line,
    input  wire [                 NUM_PORTS-1:0] pb_peer_rd_grant,
    input  wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_peer_rd_next,
    input  wire [     NUM_PORTS*`TRV_DATA_W-1:0] pb_rd_data,
    output wire [                 NUM_PORTS-1:0] pc_free_valid,
    output wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pc_free_head,
    output wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pc_free_tail,
    output wire [NUM_PORTS*`TRV_PB_NLINES_W-1:0] pc_free_nlines,
    output wire [               NUM_PORTS*6-1:0] pc_free_pd,

    // Outbound requests
    input  wire                      txr_valid,
    output wire                      txr_ready,
    input  wire [               1:0] txr_port,
    input  wire                      txr_np,
    input  wire                      txr_sop,
    input  wire                      txr_eop,
    input  wire [   `TRV_DATA_W-1:0] txr_data,
    input  wire [`TRV_LAST_DW_W-1:0] txr_last_dw,

    // Outbound completions
    input  wire [               NUM_PORTS-1:0] txc_valid,
    output wire [               NUM_PORTS-1:0] txc_ready,
    input  wire [               NUM_PORTS-1:0] txc_sop,
    input  wire [               NUM_PORTS-1:0] txc_eop,
    input  wire [   NUM_PORTS*`TRV_DATA_W-1:0] txc_data,
    input  wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] txc_last_dw,
    input  wire [               NUM_PORTS-1:0] txc_ro,

    // Transmit credits
    output wire [NUM_PORTS*3-1:0] tx_head_valid,
    output wire [NUM_PORTS*6-1:0] tx_need_pd,
    output wire [NUM_PORTS*6-1:0] tx_need_npd,
    output wire [NUM_PORTS*6-1:0] tx_need_cpld,
    input  wire [  NUM_PORTS-1:0] tx_ok_p,
    input  wire [  NUM_PORTS-1:0] tx_ok_np,
    input  wire [  NUM_PORTS-1:0] tx_ok_cpl,
    output wire [  NUM_PORTS-1:0] tx_consume_valid,
    output wire [NUM_PORTS*2-1:0] tx_consume_class,
    output wire [NUM_PORTS*6-1:0] tx_consume_data,

    // Transmit stream
    output wire [               NUM_PORTS-1:0] m_tx_valid,
    input  wire [               NUM_PORTS-1:0] m_tx_ready,
    output wire [               NUM_PORTS-1:0] m_tx_sop,
    output wire [               NUM_PORTS-1:0] m_tx_eop,
    output wire [   NUM_PORTS*`TRV_DATA_W-1:0] m_tx_data,
    output wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] m_tx_last_dw,
    output wire [               NUM_PORTS-1:0] m_tx_nullify,

    // Containment
    input  wire [NUM_PORTS-1:0] port_running,
    input  wire [NUM_PORTS-1:0] tx_stop,
    input  wire [NUM_PORTS-1:0] flush,
    output wire [NUM_PORTS-1:0] idle
);

  // ==========================================================================
  // Per-port wiring
  // ==========================================================================
  wire [               NUM_PORTS-1:0] txr_port_ready;
  wire [               NUM_PORTS-1:0] peer_q_valid;
  wire [               NUM_PORTS-1:0] peer_q_ready;
  wire [    NUM_PORTS*`TRV_IBD_W-1:0] peer_q_desc;
  wire [               NUM_PORTS-1:0] pc_out_valid;
  wire [               NUM_PORTS-1:0] pc_out_ready;
  wire [             NUM_PORTS*2-1:0] pc_out_port;
  wire [               NUM_PORTS-1:0] pc_out_sop;
  wire [               NUM_PORTS-1:0] pc_out_eop;
  wire [   NUM_PORTS*`TRV_DATA_W-1:0] pc_out_data;
  wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] pc_out_last_dw;
  wire [               NUM_PORTS-1:0] pc_done_valid;
  wire [  NUM_PORTS*`TRV_EPOCH_W-1:0] pc_done_epoch;
  wire [ NUM_PORTS*`TRV_STREAM_W-1:0] pc_done_stream;
  wire [               NUM_PORTS-1:0] pc_busy;
  wire [     NUM_PORTS*NUM_PORTS-1:0] peer_ready_by_target;
  wire [               NUM_PORTS-1:0] cpl_valid;
  wire [               NUM_PORTS-1:0] cpl_ready;
  wire [    NUM_PORTS*`TRV_IBD_W-1:0] cpl_desc;
  wire [               NUM_PORTS-1:0] rx_idle;
  wire [               NUM_PORTS-1:0] tx_idle;

  genvar port;
  genvar source;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [`TRV_CFG_W-1:0] port_cfg;
      wire [ NUM_PORTS-1:0] peer_in_valid;

      assign port_cfg = cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W];

      // Only the relaxed mode bit matters here
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_cfg = &{1'b0, port_cfg};
      /* verilator lint_on UNUSEDSIGNAL */

      // Inbound
      trv_ord_rx u_rx (
          .clk           (clk),
          .rst_n         (rst_n),
          .relaxed       (port_cfg[`TRV_CFG_RELAXED]),
          .port_running  (port_running[port]),
          .ibd_valid     (ibd_valid[port]),
          .ibd_ready     (ibd_ready[port]),
          .ibd           (ibd[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .wr0_valid     (wr0_valid[port]),
          .wr0_ready     (wr0_ready[port]),
          .wr0_desc      (wr0_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .wr1_valid     (wr1_valid[port]),
          .wr1_ready     (wr1_ready[port]),
          .wr1_desc      (wr1_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .peer_valid    (peer_q_valid[port]),
          .peer_ready    (peer_q_ready[port]),
          .peer_desc     (peer_q_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .np_valid      (np_valid[port]),
          .np_ready      (np_ready[port]),
          .np_desc       (np_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .ret_nph       (ret_nph[port]),
          .ret_npd       (ret_npd[port*6+:6]),
          .cpl_valid     (cpl_valid[port]),
          .cpl_ready     (cpl_ready[port]),
          .cpl_desc      (cpl_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .intx_valid    (intx_valid[port]),
          .intx          (intx[port*3+:3]),
          .wc0_valid     (wc0_valid && (wc0_port == port)),
          .wc0_epoch     (wc0_epoch),
          .wc0_stream    (wc0_stream),
          .wc1_valid     (wc1_valid && (wc1_port == port)),
          .wc1_epoch     (wc1_epoch),
          .wc1_stream    (wc1_stream),
          .pc_done_valid (pc_done_valid[port]),
          .pc_done_epoch (pc_done_epoch[port*`TRV_EPOCH_W+:`TRV_EPOCH_W]),
          .pc_done_stream(pc_done_stream[port*`TRV_STREAM_W+:`TRV_STREAM_W]),
          .idle          (rx_idle[port])
      );

      // Peer copy out of this port's posted buffer
      trv_ord_peer #(
          .NUM_PORTS(NUM_PORTS)
      ) u_peer (
          .clk             (clk),
          .rst_n           (rst_n),
          .port_running    (port_running),
          .desc_valid      (peer_q_valid[port]),
          .desc_ready      (peer_q_ready[port]),
          .desc            (peer_q_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .pb_peer_rd_en   (pb_peer_rd_en[port]),
          .pb_peer_rd_line (pb_peer_rd_line[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pb_peer_rd_grant(pb_peer_rd_grant[port]),
          .pb_peer_rd_next (pb_peer_rd_next[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pb_rd_data      (pb_rd_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .pc_free_valid   (pc_free_valid[port]),
          .pc_free_head    (pc_free_head[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pc_free_tail    (pc_free_tail[port*`TRV_PB_LINE_W+:`TRV_PB_LINE_W]),
          .pc_free_nlines  (pc_free_nlines[port*`TRV_PB_NLINES_W+:`TRV_PB_NLINES_W]),
          .pc_free_pd      (pc_free_pd[port*6+:6]),
          .out_valid       (pc_out_valid[port]),
          .out_ready       (pc_out_ready[port]),
          .out_port        (pc_out_port[port*2+:2]),
          .out_sop         (pc_out_sop[port]),
          .out_eop         (pc_out_eop[port]),
          .out_data        (pc_out_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .out_last_dw     (pc_out_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W]),
          .done_valid      (pc_done_valid[port]),
          .done_epoch      (pc_done_epoch[port*`TRV_EPOCH_W+:`TRV_EPOCH_W]),
          .done_stream     (pc_done_stream[port*`TRV_STREAM_W+:`TRV_STREAM_W]),
          .busy            (pc_busy[port])
      );

      // Peer streams aimed at this port
      for (source = 0; source < NUM_PORTS; source = source + 1) begin : g_source
        assign peer_in_valid[source] = pc_out_valid[source] && (pc_out_port[source*2+:2] == port);
      end

      // Transmit
      trv_ord_tx #(
          .NUM_PORTS(NUM_PORTS)
      ) u_tx (
          .clk             (clk),
          .rst_n           (rst_n),
          .port_running    (port_running[port]),
          .tx_stop         (tx_stop[port]),
          .flush           (flush[port]),
          .txr_valid       (txr_valid && (txr_port == port)),
          .txr_ready       (txr_port_ready[port]),
          .txr_np          (txr_np),
          .txr_sop         (txr_sop),
          .txr_eop         (txr_eop),
          .txr_data        (txr_data),
          .txr_last_dw     (txr_last_dw),
          .peer_valid      (peer_in_valid),
          .peer_ready      (peer_ready_by_target[port*NUM_PORTS+:NUM_PORTS]),
          .peer_sop        (pc_out_sop),
          .peer_eop        (pc_out_eop),
          .peer_data       (pc_out_data),
          .peer_last_dw    (pc_out_last_dw),
          .txc_valid       (txc_valid[port]),
          .txc_ready       (txc_ready[port]),
          .txc_sop         (txc_sop[port]),
          .txc_eop         (txc_eop[port]),
          .txc_data        (txc_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .txc_last_dw     (txc_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W]),
          .txc_ro          (txc_ro[port]),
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
          .m_tx_valid      (m_tx_valid[port]),
          .m_tx_ready      (m_tx_ready[port]),
          .m_tx_sop        (m_tx_sop[port]),
          .m_tx_eop        (m_tx_eop[port]),
          .m_tx_data       (m_tx_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .m_tx_last_dw    (m_tx_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W]),
          .m_tx_nullify    (m_tx_nullify[port]),
          .idle            (tx_idle[port])
      );

      // Ready back to each peer source from the target it aims at
      wire [NUM_PORTS-1:0] ready_from_target;

      for (source = 0; source < NUM_PORTS; source = source + 1) begin : g_target
        assign ready_from_target[source] = peer_ready_by_target[source*NUM_PORTS+port]
                                           && (pc_out_port[port*2+:2] == source);
      end

      assign pc_out_ready[port] = |ready_from_target;

      assign idle[port] = rx_idle[port] && tx_idle[port] && !pc_busy[port];
    end
  endgenerate

  // Ports above NUM_PORTS never take a request
  reg txr_ready_sel;
  integer t;
  always @(*) begin
    txr_ready_sel = 1'b0;
    for (t = 0; t < NUM_PORTS; t = t + 1) begin
      if (txr_port == t[1:0]) begin
        txr_ready_sel = txr_port_ready[t];
      end
    end
  end

  assign txr_ready = txr_ready_sel;

  // ==========================================================================
  // Completion release
  // ==========================================================================
  wire [ NUM_PORTS-1:0] rel_arb_grant;
  wire [ NUM_PORTS-1:0] rel_grant;
  reg                   rel_hold_reg;
  reg  [ NUM_PORTS-1:0] rel_hold_grant_reg;
  reg  [           1:0] rel_port_sel;
  reg  [`TRV_IBD_W-1:0] rel_desc_sel;

  trv_rr_arb #(
      .N(NUM_PORTS)
  ) u_rel_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(cpl_valid),
      .advance(rel_valid && rel_ready),
      .grant  (rel_arb_grant)
  );

  // The winner is held while the release waits, so rel_port and rel_desc
  // stay stable even when another port's completion becomes ready.
  assign rel_grant = rel_hold_reg ? rel_hold_grant_reg : rel_arb_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_hold_reg       <= 1'b0;
      rel_hold_grant_reg <= {NUM_PORTS{1'b0}};
    end else begin
      rel_hold_reg       <= rel_valid && !rel_ready;
      rel_hold_grant_reg <= rel_grant;
    end
  end

  integer r;
  always @(*) begin
    rel_port_sel = 2'd0;
    rel_desc_sel = cpl_desc[`TRV_IBD_W-1:0];
    for (r = 0; r < NUM_PORTS; r = r + 1) begin
      if (rel_grant[r]) begin
        rel_port_sel = r[1:0];
        rel_desc_sel = cpl_desc[r*`TRV_IBD_W+:`TRV_IBD_W];
      end
    end
  end

  assign rel_valid = (cpl_valid != {NUM_PORTS{1'b0}});
  assign rel_port  = rel_port_sel;
  assign rel_desc  = rel_desc_sel;
  assign cpl_ready = rel_ready ? rel_grant : {NUM_PORTS{1'b0}};

endmodule

// ============================================================================
// trv_ord_chk.sv : bound assertions for trv_ord ports
// ============================================================================

`include "trv_defs.vh"

// The inputs mirror every port of trv_ord, so some go unchecked here
/* verilator lint_off UNUSEDSIGNAL */

module trv_ord_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,

    // Inbound descriptors
    input wire [           NUM_PORTS-1:0] ibd_valid,
    input wire [           NUM_PORTS-1:0] ibd_ready,
    input wire [NUM_PORTS*`TRV_IBD_W-1:0] ibd,

    // Posted issue, master 0
    input wire [           NUM_PORTS-1:0] wr0_valid,
    input wire [           NUM_PORTS-1:0] wr0_ready,
    input wire [NUM_PORTS*`TRV_IBD_W-1:0] wr0_desc,

    // Posted issue, master 1
    input wire [           NUM_PORTS-1:0] wr1_valid,
    input wire [           NUM_PORTS-1:0] wr1_ready,
    input wire [NUM_PORTS*`TRV_IBD_W-1:0] wr1_desc,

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
    input wire [           NUM_PORTS-1:0] np_valid,
    input wire [           NUM_PORTS-1:0] np_ready,
    input wire [NUM_PORTS*`TRV_IBD_W-1:0] np_desc,
    input wire [           NUM_PORTS-1:0] ret_nph,
    input wire [         NUM_PORTS*6-1:0] ret_npd,

    // Completion release
    input wire                  rel_valid,
    input wire                  rel_ready,
    input wire [           1:0] rel_port,
    input wire [`TRV_IBD_W-1:0] rel_desc,

    // INTx level changes at release
    input wire [  NUM_PORTS-1:0] intx_valid,
    input wire [NUM_PORTS*3-1:0] intx,

    // Peer copy reads and disposal
    input wire [                 NUM_PORTS-1:0] pb_peer_rd_en,
    input wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_peer_rd_line,
    input wire [                 NUM_PORTS-1:0] pb_peer_rd_grant,
    input wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_peer_rd_next,
    input wire [     NUM_PORTS*`TRV_DATA_W-1:0] pb_rd_data,
    input wire [                 NUM_PORTS-1:0] pc_free_valid,
    input wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pc_free_head,
    input wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] pc_free_tail,
    input wire [NUM_PORTS*`TRV_PB_NLINES_W-1:0] pc_free_nlines,
    input wire [               NUM_PORTS*6-1:0] pc_free_pd,

    // Outbound requests
    input wire                      txr_valid,
    input wire                      txr_ready,
    input wire [               1:0] txr_port,
    input wire                      txr_np,
    input wire                      txr_sop,
    input wire                      txr_eop,
    input wire [   `TRV_DATA_W-1:0] txr_data,
    input wire [`TRV_LAST_DW_W-1:0] txr_last_dw,

    // Outbound completions
    input wire [               NUM_PORTS-1:0] txc_valid,
    input wire [               NUM_PORTS-1:0] txc_ready,
    input wire [               NUM_PORTS-1:0] txc_sop,
    input wire [               NUM_PORTS-1:0] txc_eop,
    input wire [   NUM_PORTS*`TRV_DATA_W-1:0] txc_data,
    input wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] txc_last_dw,
    input wire [               NUM_PORTS-1:0] txc_ro,

    // Transmit credits
    input wire [NUM_PORTS*3-1:0] tx_head_valid,
    input wire [NUM_PORTS*6-1:0] tx_need_pd,
    input wire [NUM_PORTS*6-1:0] tx_need_npd,
    input wire [NUM_PORTS*6-1:0] tx_need_cpld,
    input wire [  NUM_PORTS-1:0] tx_ok_p,
    input wire [  NUM_PORTS-1:0] tx_ok_np,
    input wire [  NUM_PORTS-1:0] tx_ok_cpl,
    input wire [  NUM_PORTS-1:0] tx_consume_valid,
    input wire [NUM_PORTS*2-1:0] tx_consume_class,
    input wire [NUM_PORTS*6-1:0] tx_consume_data,

    // Transmit stream
    input wire [               NUM_PORTS-1:0] m_tx_valid,
    input wire [               NUM_PORTS-1:0] m_tx_ready,
    input wire [               NUM_PORTS-1:0] m_tx_sop,
    input wire [               NUM_PORTS-1:0] m_tx_eop,
    input wire [   NUM_PORTS*`TRV_DATA_W-1:0] m_tx_data,
    input wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] m_tx_last_dw,
    input wire [               NUM_PORTS-1:0] m_tx_nullify,

    // Containment
    input wire [NUM_PORTS-1:0] port_running,
    input wire [NUM_PORTS-1:0] tx_stop,
    input wire [NUM_PORTS-1:0] flush,
    input wire [NUM_PORTS-1:0] idle
);

  // ==========================================================================
  // Handshake helpers
  // ==========================================================================
  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Reset: nothing offered after it
  // ==========================================================================
  a_reset_quiet :
  assert property (
    !rst_n |=> (wr0_valid == '0) && (wr1_valid == '0) && (np_valid == '0) && !rel_valid
               && (intx_valid == '0) && (m_tx_valid == '0) && (tx_consume_valid == '0)
               && (pc_free_valid == '0) && (pb_peer_rd_en == '0) && (ret_nph == '0));

  // ==========================================================================
  // Shared streams
  // ==========================================================================
  a_txr_hold :
  assert property (disable iff (!rst_n) txr_valid && !txr_ready |=> txr_valid && $stable(
      {txr_port, txr_np, txr_sop, txr_eop, txr_data, txr_last_dw}
  ));

  a_txr_np_one_beat :
  assert property (disable iff (!rst_n)
    txr_valid && txr_np |-> txr_sop && txr_eop && (txr_last_dw < 4'd4));

  a_rel_hold :
  assert property (disable iff (!rst_n) rel_valid && !rel_ready |=> rel_valid && $stable(
      {rel_port, rel_desc}
  ));

  a_rel_port :
  assert property (disable iff (!rst_n) rel_valid |-> ({30'd0, rel_port} < NUM_PORTS));

  // ==========================================================================
  // Per-port handshakes and invariants
  // ==========================================================================
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire                  halt = tx_stop[p] || flush[p] || !port_running[p];
      wire [`TRV_IBD_W-1:0] wr0_word = wr0_desc[p*`TRV_IBD_W+:`TRV_IBD_W];
      wire [`TRV_IBD_W-1:0] wr1_word = wr1_desc[p*`TRV_IBD_W+:`TRV_IBD_W];
      wire [`TRV_IBD_W-1:0] np_word = np_desc[p*`TRV_IBD_W+:`TRV_IBD_W];
      reg                   in_tlp_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          in_tlp_reg <= 1'b0;
        end else if (m_tx_valid[p] && m_tx_ready[p]) begin
          in_tlp_reg <= !m_tx_eop[p];
        end
      end

      // Inbound descriptors
      a_ibd_hold :
      assert property (disable iff (!rst_n)
        ibd_valid[p] && !ibd_ready[p] |=> ibd_valid[p] && $stable(
          ibd[p*`TRV_IBD_W+:`TRV_IBD_W]
      ));

      a_wr0_hold :
      assert property (disable iff (!rst_n)
        wr0_valid[p] && !wr0_ready[p] |=> wr0_valid[p] && $stable(
          wr0_desc[p*`TRV_IBD_W+:`TRV_IBD_W]
      ));

      a_wr1_hold :
      assert property (disable iff (!rst_n)
        wr1_valid[p] && !wr1_ready[p] |=> wr1_valid[p] && $stable(
          wr1_desc[p*`TRV_IBD_W+:`TRV_IBD_W]
      ));

      a_np_hold :
      assert property (disable iff (!rst_n) np_valid[p] && !np_ready[p] |=> np_valid[p] && $stable(
          np_desc[p*`TRV_IBD_W+:`TRV_IBD_W]
      ));

      a_wr0_class :
      assert property (disable iff (!rst_n)
        wr0_valid[p] |-> (wr0_word[`TRV_IBD_CLASS] == `TRV_CLASS_P) && (wr0_word[`TRV_IBD_KIND] != `TRV_PK_INTX));

      a_wr1_class :
      assert property (disable iff (!rst_n)
        wr1_valid[p] |-> (wr1_word[`TRV_IBD_CLASS] == `TRV_CLASS_P) && (wr1_word[`TRV_IBD_KIND] != `TRV_PK_INTX));

      a_np_class :
      assert property (disable iff (!rst_n)
        np_valid[p] |-> (np_word[`TRV_IBD_CLASS] == `TRV_CLASS_NP) &&
                        ((np_word[`TRV_IBD_KIND] == `TRV_NK_MRD) || (np_word[`TRV_IBD_KIND] == `TRV_NK_UR)));

      // Non-posted credits leave with the TLP, or alone for a dropped one
      a_ret_nph :
      assert property (disable iff (!rst_n) np_valid[p] && np_ready[p] |-> ret_nph[p]);

      // Data credits ahead of the header credit only for a dropped TLP
      a_ret_npd_zero :
      assert property (disable iff (!rst_n) !ret_nph[p] && (ret_npd[p*6+:6] != 6'd0) |-> !np_valid[p]);

      // Outbound completions
      a_txc_hold :
      assert property (disable iff (!rst_n)
        txc_valid[p] && !txc_ready[p] |=> txc_valid[p]
          && $stable(
          {txc_sop[p], txc_eop[p], txc_data[p*`TRV_DATA_W+:`TRV_DATA_W], txc_last_dw[p*4+:4]}
      ));

      // Transmit stream: held until taken, except when containment cuts it
      a_tx_hold :
      assert property (disable iff (!rst_n)
        m_tx_valid[p] && !m_tx_ready[p] |=> halt || (m_tx_valid[p]
          && $stable(
          {m_tx_sop[p], m_tx_eop[p], m_tx_data[p*`TRV_DATA_W+:`TRV_DATA_W], m_tx_last_dw[p*4+:4]}
      )));

      a_tx_no_gap :
      assert property (disable iff (!rst_n) in_tlp_reg && !halt |-> m_tx_valid[p]);

      a_tx_sop_framing :
      assert property (disable iff (!rst_n)
        m_tx_valid[p] && !m_tx_nullify[p] |-> (m_tx_sop[p] == !in_tlp_reg));

      a_tx_nullify_eop :
      assert property (disable iff (!rst_n)
        m_tx_nullify[p] |-> m_tx_valid[p] && m_tx_eop[p] && in_tlp_reg);

      a_tx_stop_quiet :
      assert property (disable iff (!rst_n) tx_stop[p] && m_tx_valid[p] |-> m_tx_nullify[p]);

      // Credits are consumed only for a present head with credit
      a_consume_p :
      assert property (disable iff (!rst_n)
        tx_consume_valid[p] && (tx_consume_class[p*2+:2] == `TRV_CLASS_P) |-> tx_head_valid[p*3] && tx_ok_p[p]
          && (tx_consume_data[p*6+:6] == tx_need_pd[p*6+:6]));

      a_consume_np :
      assert property (disable iff (!rst_n)
        tx_consume_valid[p] && (tx_consume_class[p*2+:2] == `TRV_CLASS_NP) |-> tx_head_valid[p*3+1] && tx_ok_np[p]
          && (tx_consume_data[p*6+:6] == tx_need_npd[p*6+:6]));

      a_consume_cpl :
      assert property (disable iff (!rst_n)
        tx_consume_valid[p] && (tx_consume_class[p*2+:2] == `TRV_CLASS_CPL) |-> tx_head_valid[p*3+2] && tx_ok_cpl[p]
          && (tx_consume_data[p*6+:6] == tx_need_cpld[p*6+:6]));

      a_consume_class :
      assert property (disable iff (!rst_n)
        tx_consume_valid[p] |-> (tx_consume_class[p*2+:2] != 2'd3));

      a_no_start_when_stopped :
      assert property (disable iff (!rst_n) halt |-> !tx_consume_valid[p]);

      // An idle port offers nothing
      a_idle_quiet :
      assert property (disable iff (!rst_n)
        idle[p] |-> !wr0_valid[p] && !wr1_valid[p] && !np_valid[p] && (tx_head_valid[p*3+:3] == 3'b000)
          && !m_tx_valid[p] && !pb_peer_rd_en[p]);
    end
  endgenerate

endmodule

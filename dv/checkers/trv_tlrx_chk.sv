// ============================================================================
// trv_tlrx_chk.sv : bound assertions for trv_tlrx
// ============================================================================

`include "trv_defs.vh"

// The checker takes every port of the unit through the bind, and some are
// not checked.
/* verilator lint_off UNUSEDSIGNAL */
module trv_tlrx_chk #(
    parameter NUM_PORTS = 4,
    parameter PORT_ID   = 0
) (
    input wire clk,
    input wire rst_n,

    // Receive stream
    input wire                      s_rx_valid,
    input wire                      s_rx_ready,
    input wire                      s_rx_sop,
    input wire                      s_rx_eop,
    input wire [   `TRV_DATA_W-1:0] s_rx_data,
    input wire [`TRV_LAST_DW_W-1:0] s_rx_last_dw,

    // Configuration and state
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire [           NUM_PORTS-1:0] port_running,
    input wire                            discard,
    input wire                            link_disable,
    input wire                            commit_pending,
    input wire                            quiesce,

    // Descriptor to ordering
    input wire                  ibd_valid,
    input wire                  ibd_ready,
    input wire [`TRV_IBD_W-1:0] ibd,

    // Posted buffer read, write engine
    input wire                      pb_rd_en,
    input wire [`TRV_PB_LINE_W-1:0] pb_rd_line,
    input wire [   `TRV_DATA_W-1:0] pb_rd_data,
    input wire [`TRV_PB_LINE_W-1:0] pb_rd_next,

    // Posted buffer read, peer copy
    input wire                      pb_peer_rd_en,
    input wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_line,
    input wire                      pb_peer_rd_grant,
    input wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_next,

    // Disposal, write engine
    input wire                        dw_free_valid,
    input wire [  `TRV_PB_LINE_W-1:0] dw_free_head,
    input wire [  `TRV_PB_LINE_W-1:0] dw_free_tail,
    input wire [`TRV_PB_NLINES_W-1:0] dw_free_nlines,
    input wire [                 5:0] dw_free_pd,

    // Disposal, peer copy
    input wire                        pc_free_valid,
    input wire [  `TRV_PB_LINE_W-1:0] pc_free_head,
    input wire [  `TRV_PB_LINE_W-1:0] pc_free_tail,
    input wire [`TRV_PB_NLINES_W-1:0] pc_free_nlines,
    input wire [                 5:0] pc_free_pd,

    // Completion data to the completion pool
    input wire                                          cpl_wr_valid,
    input wire [                       `TRV_DATA_W-1:0] cpl_wr_data,
    input wire                                          cpl_end_valid,
    input wire                                          cpl_end_ok,
    input wire                                          cpl_arrive_valid,
    input wire [                        `TRV_IBD_W-1:0] cpl_arrive_desc,
    input wire [               (1<<`TRV_TAG_IDX_W)-1:0] tag_pending,
    input wire [(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Posted credits returned
    input wire [1:0] ret_ph,
    input wire [7:0] ret_pd,

    // Events and triggers
    input wire [`TRV_EV_W-1:0] ev,
    input wire [        127:0] ev_hdr,
    input wire [         15:0] ev_src_id,
    input wire                 trig_fatal,
    input wire                 trig_nonfatal,
    input wire                 trig_malformed,
    input wire                 idle,

    // Routing state held from sop
    input wire                  sop_start,
    input wire                  abort_pending_reg,
    input wire                  pb_write,
    input wire                  tlp_discard_reg,
    input wire                  tlp_is_posted,
    input wire                  final_fire,
    input wire                  eop_first_reg,
    input wire                  tlp_is_cpl,
    input wire                  abort_fire,
    input wire                  own_credit_now,
    input wire                  out_load,
    input wire                  desc_posted,
    input wire [`TRV_IBD_W-1:0] ibd_next,
    input wire                  tlp_hdr_malformed,
    input wire                  tlp_store,
    input wire [           2:0] tlp_pkind,
    input wire [           2:0] tlp_dest,
    input wire                  tlp_peer_check,
    input wire                  tlp_np_desc,
    input wire [           2:0] tlp_np_kind,
    input wire [ `TRV_EV_W-1:0] tlp_ev_mask
);

  // ==========================================================================
  // Stream reference state
  // ==========================================================================
  reg         in_tlp_reg;
  reg  [31:0] start_count_reg;
  reg  [31:0] end_count_reg;
  reg  [31:0] eop_count_reg;
  reg  [31:0] desc_count_reg;
  reg         fatal_wait_reg;
  reg         nonfatal_wait_reg;

  wire        rx_beat;
  wire        ibd_fire;
  wire [ 2:0] ibd_dest;

  assign rx_beat  = s_rx_valid && s_rx_ready;
  assign ibd_fire = ibd_valid && ibd_ready;
  assign ibd_dest = ibd[`TRV_IBD_DEST];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tlp_reg        <= 1'b0;
      start_count_reg   <= 32'd0;
      end_count_reg     <= 32'd0;
      eop_count_reg     <= 32'd0;
      desc_count_reg    <= 32'd0;
      fatal_wait_reg    <= 1'b0;
      nonfatal_wait_reg <= 1'b0;
    end else begin
      if (discard && link_disable) begin
        in_tlp_reg <= 1'b0;
      end else if (rx_beat && (in_tlp_reg || s_rx_sop)) begin
        in_tlp_reg <= !s_rx_eop;
      end
      if (sop_start) begin
        start_count_reg <= start_count_reg + 32'd1;
      end
      if (final_fire || abort_fire) begin
        end_count_reg <= end_count_reg + 32'd1;
      end
      if (rx_beat && !(discard && link_disable) && s_rx_eop && (in_tlp_reg || s_rx_sop)) begin
        eop_count_reg <= eop_count_reg + 32'd1;
      end
      if (ibd_fire) begin
        desc_count_reg <= desc_count_reg + 32'd1;
      end

      // Error message whose trigger has fired and whose event has not
      if (trig_fatal != ev[`TRV_EV_ERR_FATAL]) begin
        fatal_wait_reg <= trig_fatal;
      end
      if (trig_nonfatal != ev[`TRV_EV_ERR_NONFATAL]) begin
        nonfatal_wait_reg <= trig_nonfatal;
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_outputs_reset :
  assert property (@(posedge clk) !rst_n |=> !ibd_valid && !cpl_end_valid && (ev == '0) &&
                   (ret_ph == 2'd0));

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_rx_valid && !s_rx_ready |=> s_rx_valid && $stable(
      s_rx_sop
  ) && $stable(
      s_rx_eop
  ) && $stable(
      s_rx_data
  ) && $stable(
      s_rx_last_dw
  ));

  a_ibd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ibd_valid && !ibd_ready |=> ibd_valid && $stable(
      ibd
  ));

  a_peer_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pb_peer_rd_grant == (pb_peer_rd_en && !pb_rd_en));

  // ==========================================================================
  // Free list returns
  // ==========================================================================
  a_dw_free_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dw_free_valid |-> (dw_free_nlines != '0) && (dw_free_nlines <= 4'd9));

  a_pc_free_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pc_free_valid |-> (pc_free_nlines != '0) && (pc_free_nlines <= 4'd9));

  // ==========================================================================
  // Descriptors
  // ==========================================================================
  a_desc_after_eop :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count_reg <= eop_count_reg);

  a_desc_epoch_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ibd_valid |-> (ibd[`TRV_IBD_EPOCH] == '0));

  a_desc_class :
  assert property (@(posedge clk) disable iff (!rst_n) ibd_valid |-> (ibd[`TRV_IBD_CLASS] != 2'd3));

  a_desc_posted_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ibd_valid && (ibd[`TRV_IBD_CLASS] == `TRV_CLASS_P) &&
                   (ibd[`TRV_IBD_KIND] != `TRV_PK_INTX) |->
                   (ibd[`TRV_IBD_NLINES] != '0) && (ibd[`TRV_IBD_NLINES] <= 4'd9) &&
                   ibd[`TRV_IBD_DATA]);

  a_desc_intx_no_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ibd_valid && (ibd[`TRV_IBD_CLASS] == `TRV_CLASS_P) &&
                   (ibd[`TRV_IBD_KIND] == `TRV_PK_INTX) |-> (ibd[`TRV_IBD_NLINES] == '0));

  a_desc_peer_other_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ibd_valid && (ibd[`TRV_IBD_CLASS] == `TRV_CLASS_P) &&
                   (ibd[`TRV_IBD_KIND] == `TRV_PK_PEER) |->
                   ibd_dest[`TRV_DEST_PEER_BIT] && (ibd_dest[1:0] != 2'(PORT_ID)));

  a_desc_np_no_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ibd_valid && (ibd[`TRV_IBD_CLASS] != `TRV_CLASS_P) |->
                   (ibd[`TRV_IBD_NLINES] == '0));

  // ==========================================================================
  // Completion pool
  // ==========================================================================
  a_cpl_wr_end_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpl_wr_valid && cpl_end_valid));

  a_cpl_end_ok_with_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_end_valid && cpl_end_ok |->
                   ibd_fire && (ibd[`TRV_IBD_CLASS] == `TRV_CLASS_CPL));

  // A completion arrives at the tag table in the first cycle of its eop
  // beat, and exactly the arrived completions make a descriptor
  reg arrived_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_reg <= 1'b0;
    end else if (final_fire) begin
      arrived_reg <= 1'b0;
    end else if (cpl_arrive_valid) begin
      arrived_reg <= 1'b1;
    end
  end

  a_arrive_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_arrive_valid |-> eop_first_reg && tlp_is_cpl && !arrived_reg &&
                   (cpl_arrive_desc[`TRV_IBD_CLASS] == `TRV_CLASS_CPL));

  a_arrive_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_arrive_valid |->
                   tag_pending[cpl_arrive_desc[`TRV_IBD_TAG] & ((1 << `TRV_TAG_IDX_W) - 1)]);

  a_cpl_desc_arrived :
  assert property (@(posedge clk) disable iff (!rst_n)
                   final_fire && tlp_is_cpl |->
                   (out_load == (cpl_arrive_valid || arrived_reg)));

  a_cpl_desc_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ibd_fire && (ibd[`TRV_IBD_CLASS] == `TRV_CLASS_CPL) |->
                   cpl_end_valid && cpl_end_ok);

  // ==========================================================================
  // Commit and idle
  // ==========================================================================
  a_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce == commit_pending);

  a_no_sop_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_pending && !in_tlp_reg && !(discard && link_disable) |-> !s_rx_ready);

  // Routing of a TLP is decided once, from the active set of its sop cycle
  a_route_held :
  assert property (@(posedge clk) disable iff (!rst_n) !sop_start |=> $stable(
      {
        tlp_hdr_malformed,
        tlp_store,
        tlp_pkind,
        tlp_dest,
        tlp_peer_check,
        tlp_np_desc,
        tlp_np_kind,
        tlp_ev_mask
      }
  ));

  // ==========================================================================
  // Credits of every TLP taken
  // ==========================================================================
  // The stream is drained without parsing only while the link is disabled
  a_sop_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_beat && s_rx_sop && !in_tlp_reg && !link_disable |-> sop_start);

  // A TLP is cut only while its link is disabled
  a_abort_link_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      abort_pending_reg
  ) |-> $past(
      link_disable
  ));

  // Every TLP taken ends once, by disposal or by an abort
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (end_count_reg == start_count_reg) ||
                   (end_count_reg + 32'd1 == start_count_reg));

  a_end_once_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> end_count_reg == start_count_reg);

  // A posted TLP returns its credits exactly once, by its own return or
  // through the write engine or peer copy that takes its descriptor
  a_posted_credit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (final_fire || abort_fire) && tlp_is_posted |->
                   own_credit_now != (out_load && desc_posted));

  a_own_credit_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_credit_now |-> (final_fire || abort_fire) && tlp_is_posted);

  // A non-posted TLP that ends keeps a descriptor for its credits
  a_np_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   final_fire && tlp_np_desc |-> out_load &&
                   (ibd_next[`TRV_IBD_CLASS] == `TRV_CLASS_NP));

  // A discarded TLP stores nothing and has no effect but its credits
  a_discard_np_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_load && tlp_discard_reg |->
                   (ibd_next[`TRV_IBD_CLASS] == `TRV_CLASS_NP) &&
                   (ibd_next[`TRV_IBD_KIND] == `TRV_NK_DROP));

  a_discard_nothing_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tlp_discard_reg |-> !cpl_wr_valid && !pb_write);

  a_discard_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) final_fire && tlp_discard_reg |=> ev == '0);

  a_discard_no_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trig_fatal || trig_nonfatal || trig_malformed |-> !$past(
      tlp_discard_reg
  ));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   idle |-> !ibd_valid && !cpl_end_valid && !cpl_wr_valid);

  // ==========================================================================
  // Events
  // ==========================================================================
  // The malformed trigger leads its event when the final stage waits
  a_trig_malformed :
  assert property (@(posedge clk) disable iff (!rst_n) trig_malformed |-> $past(
      s_rx_valid && s_rx_ready && s_rx_eop, 2
  ));

  // An error message triggers from its first cycle in the line stage and
  // logs its event when it leaves, so a waiting stage puts the trigger first.
  // Each trigger is paired with exactly one event, in the same or a later cycle.
  a_trig_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trig_fatal && !ev[`TRV_EV_ERR_FATAL] |-> !fatal_wait_reg);

  a_event_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev[`TRV_EV_ERR_FATAL] && !trig_fatal |-> fatal_wait_reg);

  a_trig_nonfatal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trig_nonfatal && !ev[`TRV_EV_ERR_NONFATAL] |-> !nonfatal_wait_reg);

  a_event_nonfatal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev[`TRV_EV_ERR_NONFATAL] && !trig_nonfatal |-> nonfatal_wait_reg);

  a_malformed_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev[`TRV_EV_MALFORMED] |-> (ev == (`TRV_EV_W'(1) << `TRV_EV_MALFORMED)));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

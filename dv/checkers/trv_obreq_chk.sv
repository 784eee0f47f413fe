// ============================================================================
// trv_obreq_chk.sv : outbound request unit assertions
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

// The checker takes every port of its unit through .*, so some go unused.
/* verilator lint_off UNUSEDSIGNAL */
module trv_obreq_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire [                    19:0] ecam_base,
    input wire [           NUM_PORTS-1:0] port_running,
    input wire                            commit_pending,
    input wire                            quiesce,

    // CPU slave write channels
    input wire [  `TRV_S_ID_W-1:0] s_axi_awid,
    input wire [`TRV_S_ADDR_W-1:0] s_axi_awaddr,
    input wire [              7:0] s_axi_awlen,
    input wire [              2:0] s_axi_awsize,
    input wire [              1:0] s_axi_awburst,
    input wire                     s_axi_awlock,
    input wire [              3:0] s_axi_awcache,
    input wire [              2:0] s_axi_awprot,
    input wire                     s_axi_awvalid,
    input wire                     s_axi_awready,
    input wire [  `TRV_DATA_W-1:0] s_axi_wdata,
    input wire [  `TRV_STRB_W-1:0] s_axi_wstrb,
    input wire                     s_axi_wlast,
    input wire                     s_axi_wvalid,
    input wire                     s_axi_wready,
    input wire [  `TRV_S_ID_W-1:0] s_axi_bid,
    input wire [              1:0] s_axi_bresp,
    input wire                     s_axi_bvalid,
    input wire                     s_axi_bready,

    // CPU slave read channels
    input wire [  `TRV_S_ID_W-1:0] s_axi_arid,
    input wire [`TRV_S_ADDR_W-1:0] s_axi_araddr,
    input wire [              7:0] s_axi_arlen,
    input wire [              2:0] s_axi_arsize,
    input wire [              1:0] s_axi_arburst,
    input wire                     s_axi_arlock,
    input wire [              3:0] s_axi_arcache,
    input wire [              2:0] s_axi_arprot,
    input wire                     s_axi_arvalid,
    input wire                     s_axi_arready,
    input wire [  `TRV_S_ID_W-1:0] s_axi_rid,
    input wire [  `TRV_DATA_W-1:0] s_axi_rdata,
    input wire [              1:0] s_axi_rresp,
    input wire                     s_axi_rlast,
    input wire                     s_axi_rvalid,
    input wire                     s_axi_rready,

    // Outbound requests toward the transmit queues
    input wire                      txr_valid,
    input wire                      txr_ready,
    input wire [               1:0] txr_port,
    input wire                      txr_np,
    input wire                      txr_sop,
    input wire                      txr_eop,
    input wire [   `TRV_DATA_W-1:0] txr_data,
    input wire [`TRV_LAST_DW_W-1:0] txr_last_dw,

    // Completion data from each port
    input wire [                                   NUM_PORTS-1:0] cpl_wr_valid,
    input wire [                       NUM_PORTS*`TRV_DATA_W-1:0] cpl_wr_data,
    input wire [                                   NUM_PORTS-1:0] cpl_end_valid,
    input wire [                                   NUM_PORTS-1:0] cpl_end_ok,
    input wire [                                   NUM_PORTS-1:0] cpl_arrive_valid,
    input wire [                        NUM_PORTS*`TRV_IBD_W-1:0] cpl_arrive_desc,
    input wire [               NUM_PORTS*(1<<`TRV_TAG_IDX_W)-1:0] tag_pending,
    input wire [NUM_PORTS*(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Completion release
    input wire                  rel_valid,
    input wire                  rel_ready,
    input wire [           1:0] rel_port,
    input wire [`TRV_IBD_W-1:0] rel_desc,

    // Root port configuration headers
    input wire        cfg_req_valid,
    input wire        cfg_req_ready,
    input wire        cfg_req_write,
    input wire [ 1:0] cfg_req_dev,
    input wire [ 9:0] cfg_req_reg,
    input wire [ 3:0] cfg_req_be,
    input wire [31:0] cfg_req_data,
    input wire        cfg_rsp_valid,
    input wire [31:0] cfg_rsp_data,

    // Containment and events
    input wire [NUM_PORTS-1:0] flush,
    input wire [NUM_PORTS-1:0] idle,
    input wire [NUM_PORTS-1:0] trig_cto,
    input wire [NUM_PORTS-1:0] ev_cpl_err
);


  localparam TAGS = 1 << `TRV_TAG_IDX_W;
  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_valid :
  assert property (@(posedge clk) !rst_n |=> !s_axi_bvalid && !s_axi_rvalid && !txr_valid &&
                   !cfg_req_valid && (trig_cto == 0) && (ev_cpl_err == 0));

  // ==========================================================================
  // Output handshakes hold until taken
  // ==========================================================================
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ) && $stable(
      s_axi_rdata
  ));

  a_txr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && !txr_ready |=> txr_valid && $stable(
      txr_port
  ) && $stable(
      txr_np
  ) && $stable(
      txr_sop
  ) && $stable(
      txr_eop
  ) && $stable(
      txr_data
  ) && $stable(
      txr_last_dw
  ));

  a_cfg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_req_valid && !cfg_req_ready |=> cfg_req_valid && $stable(
      cfg_req_write
  ) && $stable(
      cfg_req_dev
  ) && $stable(
      cfg_req_reg
  ) && $stable(
      cfg_req_be
  ) && $stable(
      cfg_req_data
  ));

  // ==========================================================================
  // Input handshakes hold until taken
  // ==========================================================================
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awid
  ) && $stable(
      s_axi_awaddr
  ) && $stable(
      s_axi_awlen
  ) && $stable(
      s_axi_awsize
  ) && $stable(
      s_axi_awburst
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_arid
  ) && $stable(
      s_axi_araddr
  ) && $stable(
      s_axi_arlen
  ) && $stable(
      s_axi_arsize
  ) && $stable(
      s_axi_arburst
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ) && $stable(
      s_axi_wlast
  ));

  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_valid && !rel_ready |=> rel_valid && $stable(
      rel_port
  ) && $stable(
      rel_desc
  ));

  a_cfg_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_req_valid && cfg_req_ready |=> cfg_rsp_valid);

  // ==========================================================================
  // Request stream framing
  // ==========================================================================
  reg       in_tlp_reg;
  reg [1:0] tlp_port_reg;
  reg       tlp_np_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tlp_reg <= 1'b0;
    end else if (txr_valid && txr_ready) begin
      in_tlp_reg   <= !txr_eop;
      tlp_port_reg <= txr_port;
      tlp_np_reg   <= txr_np;
    end
  end

  a_txr_sop :
  assert property (@(posedge clk) disable iff (!rst_n) txr_valid |-> (txr_sop == !in_tlp_reg));

  a_txr_same_tlp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && in_tlp_reg |-> (txr_port == tlp_port_reg) && (txr_np == tlp_np_reg));

  a_txr_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) txr_valid |-> {30'd0, txr_port} < NUM_PORTS);

  // Non-posted requests are one beat (MRd, CfgRd, CfgWr)
  a_txr_np_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && txr_np |-> txr_sop && txr_eop && (txr_last_dw <= 4'd3));

  // No MWr carries a tag
  a_txr_posted_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && txr_sop && !txr_np |-> txr_data[40+:`TRV_TAG_W] == 8'h00);

  // A request TLP uses a tag the port expects a completion for
  a_txr_np_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && txr_np |-> tag_pending[txr_port*TAGS+txr_data[40+:`TRV_TAG_IDX_W]]
                   || !port_running[txr_port[PORT_W-1:0]]);

  // ==========================================================================
  // Commit and responses
  // ==========================================================================
  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_pending |-> !s_axi_arready && !s_axi_awready);

  a_r_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_rvalid |-> s_axi_rresp != `TRV_AXI_RESP_EXOKAY);

  a_b_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_bvalid |-> s_axi_bresp != `TRV_AXI_RESP_EXOKAY);

  // ==========================================================================
  // B after the last W beat
  // ==========================================================================
  // W bursts follow AW order, so each WLAST handshake ends the oldest
  // accepted write that has not had one. B of one ID comes in AW order, so
  // a B is legal only while its ID has more ended bursts than answers.
  localparam AW_QUEUE = 16;
  localparam AW_QUEUE_W = 4;
  localparam IDS = 1 << `TRV_S_ID_W;

  reg     [`TRV_S_ID_W-1:0] aw_id_reg        [0:AW_QUEUE-1];
  reg     [   AW_QUEUE_W:0] aw_head_reg;
  reg     [   AW_QUEUE_W:0] aw_tail_reg;
  wire    [   AW_QUEUE_W:0] aw_count;
  reg     [           31:0] w_last_count_reg [0:IDS-1];
  reg     [           31:0] b_count_reg      [0:IDS-1];
  wire                      aw_take;
  wire                      w_last_take;
  wire                      b_take;
  wire    [`TRV_S_ID_W-1:0] w_last_id;
  integer                   id_index;

  assign aw_take     = s_axi_awvalid && s_axi_awready;
  assign w_last_take = s_axi_wvalid && s_axi_wready && s_axi_wlast;
  assign b_take      = s_axi_bvalid && s_axi_bready;
  assign w_last_id   = aw_id_reg[aw_head_reg[AW_QUEUE_W-1:0]];
  assign aw_count    = aw_tail_reg - aw_head_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head_reg <= {(AW_QUEUE_W + 1) {1'b0}};
      aw_tail_reg <= {(AW_QUEUE_W + 1) {1'b0}};
      for (id_index = 0; id_index < IDS; id_index = id_index + 1) begin
        w_last_count_reg[id_index] <= 32'd0;
        b_count_reg[id_index]      <= 32'd0;
      end
    end else begin
      if (aw_take) begin
        aw_id_reg[aw_tail_reg[AW_QUEUE_W-1:0]] <= s_axi_awid;
        aw_tail_reg <= aw_tail_reg + 1'b1;
      end
      if (w_last_take) begin
        aw_head_reg <= aw_head_reg + 1'b1;
        w_last_count_reg[w_last_id] <= w_last_count_reg[w_last_id] + 32'd1;
      end
      if (b_take) begin
        b_count_reg[s_axi_bid] <= b_count_reg[s_axi_bid] + 32'd1;
      end
    end
  end

  a_aw_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_take |-> aw_count < AW_QUEUE);

  a_w_last_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_last_take |-> aw_count != 0);

  a_b_after_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_bvalid |-> b_count_reg[s_axi_bid] < w_last_count_reg[s_axi_bid]);

  // ==========================================================================
  // R stage
  // ==========================================================================
  // Each beat that u_rresp issues is recorded with the data of its pool read,
  // taken from the pool in the cycle after the read, and must leave on R once
  // and in issue order with that data.
  localparam STAGE_SLOTS = 4;

  reg  [   `TRV_S_ID_W-1:0] expect_id_reg    [0:STAGE_SLOTS-1];
  reg  [               1:0] expect_resp_reg  [0:STAGE_SLOTS-1];
  reg                       expect_last_reg  [0:STAGE_SLOTS-1];
  reg  [   `TRV_DATA_W-1:0] expect_data_reg  [0:STAGE_SLOTS-1];
  reg  [               2:0] expect_head_reg;
  reg  [               2:0] expect_tail_reg;
  reg                       sample_valid_reg;
  reg  [               1:0] sample_slot_reg;
  reg  [               1:0] sample_port_reg;
  reg  [`TRV_OB_MODE_W-1:0] sample_mode_reg;
  reg  [              31:0] sample_fill_reg;
  wire [               2:0] expect_count;
  wire [               1:0] expect_head;
  wire [   `TRV_DATA_W-1:0] sample_line;
  wire [   `TRV_DATA_W-1:0] sample_data;
  wire [               2:0] stage_beats;
  wire                      r_take;

  assign expect_count = expect_tail_reg - expect_head_reg;
  assign expect_head = expect_head_reg[1:0];
  assign sample_line = u_rresp.pool_rd_data[sample_port_reg*`TRV_DATA_W+:`TRV_DATA_W];
  assign sample_data  = (sample_mode_reg == `TRV_OB_MODE_POOL) ? sample_line :
      (sample_mode_reg == `TRV_OB_MODE_POOL_DW0) ? {`TRV_DW_PER_BEAT{sample_line[31:0]}} :
      {`TRV_DW_PER_BEAT{sample_fill_reg}};
  assign stage_beats  = {2'd0, u_rresp.read_valid_reg} + {2'd0, u_rresp.out_valid_reg} +
      {2'd0, u_rresp.skid_valid_reg};
  assign r_take = s_axi_rvalid && s_axi_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_head_reg  <= 3'd0;
      expect_tail_reg  <= 3'd0;
      sample_valid_reg <= 1'b0;
    end else begin
      sample_valid_reg <= u_rresp.issue;
      if (u_rresp.issue) begin
        expect_id_reg[expect_tail_reg[1:0]]   <= u_rresp.current_id_reg;
        expect_resp_reg[expect_tail_reg[1:0]] <= u_rresp.current_resp_reg;
        expect_last_reg[expect_tail_reg[1:0]] <= (u_rresp.current_beats_reg == 9'd1);
        expect_tail_reg                       <= expect_tail_reg + 3'd1;
        sample_slot_reg                       <= expect_tail_reg[1:0];
        sample_port_reg                       <= u_rresp.current_source_reg[1:0];
        sample_mode_reg                       <= u_rresp.current_mode_reg;
        sample_fill_reg                       <= u_rresp.current_fill_reg;
      end
      if (sample_valid_reg) begin
        expect_data_reg[sample_slot_reg] <= sample_data;
      end
      if (r_take) begin
        expect_head_reg <= expect_head_reg + 3'd1;
      end
    end
  end

  a_r_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_take |-> (expect_count != 3'd0) && (s_axi_rid == expect_id_reg[expect_head]) &&
                   (s_axi_rresp == expect_resp_reg[expect_head]) &&
                   (s_axi_rlast == expect_last_reg[expect_head]) &&
                   (s_axi_rdata == expect_data_reg[expect_head]));

  a_r_stage_count :
  assert property (@(posedge clk) disable iff (!rst_n) expect_count == stage_beats);

  // A beat waiting at the pool output is not overwritten by a later read
  a_r_pool_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rresp.read_valid_reg && (u_rresp.read_mode_reg != `TRV_OB_MODE_FILL) &&
                   !u_rresp.advance |-> !u_rresp.pool_rd_en[u_rresp.read_port_reg[PORT_W-1:0]]);

  a_r_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rresp.skid_valid_reg && !s_axi_rready |=> u_rresp.skid_valid_reg && $stable(
      u_rresp.skid_id_reg
  ) && $stable(
      u_rresp.skid_resp_reg
  ) && $stable(
      u_rresp.skid_last_reg
  ) && $stable(
      u_rresp.skid_data_reg
  ));

  // R has no gap after a beat that is not the last of its answer
  a_r_beat_rate :
  assert property (@(posedge clk) disable iff (!rst_n) r_take && !s_axi_rlast |=> s_axi_rvalid);

  // ==========================================================================
  // R answers interleaved for a flush
  // ==========================================================================
  // Issued beats are followed per source (the ports and the local answers).
  // An answer that has begun is open until its last beat. A beat may issue
  // while an answer of another source is open only when its own answer
  // belongs to a port that was flushing at its first beat, and never with
  // the ID of an open answer. The beats of an answer keep its ID and RRESP,
  // and count down by one from its first beat, so none is lost or repeated.
  localparam R_SOURCES = NUM_PORTS + 1;
  localparam SOURCE_W = PORT_W + 1;

  reg  [    R_SOURCES-1:0] answer_open_reg;
  reg  [    R_SOURCES-1:0] answer_flush_reg;
  reg  [  `TRV_S_ID_W-1:0] answer_id_reg      [0:R_SOURCES-1];
  reg  [              1:0] answer_resp_reg    [0:R_SOURCES-1];
  reg  [              8:0] answer_left_reg    [0:R_SOURCES-1];
  reg  [    R_SOURCES-1:0] issue_others_open;
  reg                      issue_id_clash;
  wire [              2:0] issue_source;
  wire [     SOURCE_W-1:0] issue_index;
  wire [     SOURCE_W-1:0] paused_index;
  wire                     issue_first;
  wire                     issue_last;
  wire                     issue_flush;
  integer                  r_source;

  assign issue_source = u_rresp.current_source_reg;
  assign issue_index  = issue_source[SOURCE_W-1:0];
  assign paused_index = u_rresp.paused_source_reg[SOURCE_W-1:0];
  assign issue_first  = !answer_open_reg[issue_index];
  assign issue_last   = (u_rresp.current_beats_reg == 9'd1);
  assign issue_flush  = issue_first ?
      ((issue_source < NUM_PORTS) && flush[issue_source[PORT_W-1:0]]) : answer_flush_reg[issue_index];

  always @* begin
    issue_others_open = answer_open_reg;
    issue_others_open[issue_index] = 1'b0;
    issue_id_clash = 1'b0;
    for (r_source = 0; r_source < R_SOURCES; r_source = r_source + 1) begin
      if (issue_others_open[r_source] &&
          (answer_id_reg[r_source] == u_rresp.current_id_reg)) begin
        issue_id_clash = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_open_reg <= {R_SOURCES{1'b0}};
    end else if (u_rresp.issue) begin
      answer_open_reg[issue_index]  <= !issue_last;
      answer_flush_reg[issue_index] <= issue_flush;
      answer_id_reg[issue_index]    <= u_rresp.current_id_reg;
      answer_resp_reg[issue_index]  <= u_rresp.current_resp_reg;
      answer_left_reg[issue_index]  <= u_rresp.current_beats_reg - 9'd1;
    end
  end

  a_r_interleave_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rresp.issue && (issue_others_open != 0) |-> issue_flush);

  a_r_interleave_id :
  assert property (@(posedge clk) disable iff (!rst_n) u_rresp.issue |-> !issue_id_clash);

  a_r_one_open_behind :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(answer_open_reg) <= 2);

  a_r_answer_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rresp.issue && !issue_first |->
                   (u_rresp.current_id_reg == answer_id_reg[issue_index]) &&
                   (u_rresp.current_resp_reg == answer_resp_reg[issue_index]) &&
                   (u_rresp.current_beats_reg == answer_left_reg[issue_index]));

  // A paused answer stays at the head of its queue and is only resumed
  a_r_paused_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rresp.paused_valid_reg && u_rresp.load |->
                   (u_rresp.grant_index != u_rresp.paused_source_reg));

  // An answer can be paused before its first beat when R is held
  a_r_paused_left :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rresp.paused_valid_reg && answer_open_reg[paused_index] |->
                   (u_rresp.paused_beats_reg == answer_left_reg[paused_index]));

  // ==========================================================================
  // Per-port invariants
  // ==========================================================================
  genvar port;
  genvar tag;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port_check
      a_idle_no_tags :
      assert property (@(posedge clk) disable iff (!rst_n)
                       idle[port] |-> tag_pending[port*TAGS+:TAGS] == {TAGS{1'b0}});

      a_cto_needs_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
                       trig_cto[port] |-> tag_pending[port*TAGS+:TAGS] != {TAGS{1'b0}});

      a_cto_not_flushing :
      assert property (@(posedge clk) disable iff (!rst_n) flush[port] |-> !trig_cto[port]);

      a_flush_clears_pending :
      assert property (@(posedge clk) disable iff (!rst_n) flush[port] && $past(
          flush[port]
      ) && !port_running[port] |-> tag_pending[port*TAGS+:TAGS] == {TAGS{1'b0}});

      // Internal queues and counters of the port
      a_chain_push_not_full :
      assert property (@(posedge clk) disable iff (!rst_n) !g_port[port].u_pool.chain_push_lost);

      a_chain_pop_not_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_pool.chain_pop |-> g_port[port].u_pool.chain_valid);

      a_read_order_pop :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.rq_pop |-> g_port[port].u_tags.rq_has);

      // The read shown behind the head is the second of the read order
      a_read_order_second :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.rq_count > 1 |->
                       g_port[port].u_tags.rq_second_reg ==
                       g_port[port].u_tags.u_read_order.mem[
                           g_port[port].u_tags.u_read_order.rd_ptr_reg + 1'b1]);

      a_write_order_pop :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.bq_pop |-> g_port[port].u_tags.bq_valid);

      // The registered B offer shows the answer state of the head
      a_write_order_offer :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.bq_valid ==
                       (g_port[port].u_tags.bq_has &&
                        g_port[port].u_tags.answered_reg[g_port[port].u_tags.bq_index] &&
                        !(g_port[port].u_tags.w_due_reg &&
                          (g_port[port].u_tags.w_due_index_reg == g_port[port].u_tags.bq_index))));

      a_pool_count :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_pool.free_count_reg <= `TRV_CP_LINES);

      a_pool_reserve :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.pool_avail_reg <= `TRV_CP_LINES);

      a_beat_budget :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.budget_reg <= `TRV_R_BEAT_BUDGET);

      // A decoded read offered for a tag gets one unless a write claims the
      // port, so the room seen at admission matches the tag table
      a_read_room_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_rdissue.new_valid && u_rdissue.to_tag && u_rdissue.hdr_in_ready &&
                       (u_rdissue.port == port) && !g_port[port].write_selected |->
                       g_port[port].u_tags.alloc_ready);

      // Parked reads free to go take the port's tags before decoded reads
      a_read_parked_first :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_rdissue.new_valid && u_rdissue.to_tag && (u_rdissue.port == port) |->
                       !u_rdissue.u_park.port_waiting[port]);

      // Every tag is answered once: its answer leaves only after it was
      // decided, and only once per allocation
      a_answer_once :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.rq_pop |->
                       g_port[port].u_tags.answered_reg[g_port[port].u_tags.rq_index]
                       && !g_port[port].u_tags.issued_reg[g_port[port].u_tags.rq_index]);

      a_queued_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.arrive_valid |->
                       g_port[port].u_tags.queued_reg[g_port[port].u_tags.arrive_index] != 4'hf);

      // A tag whose last completion has arrived is no longer expected, its
      // timer is stopped, and that completion is still due until its release
      // answers the tag
      a_arrive_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
                       cpl_arrive_valid[port] |->
                       tag_pending[port*TAGS+g_port[port].u_tags.arrive_index]);

      for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag_check
        a_arrived_due :
        assert property (@(posedge clk) disable iff (!rst_n)
                         g_port[port].u_tags.arrived_reg[tag] &&
                         g_port[port].u_tags.alloc_reg[tag] &&
                         !g_port[port].u_tags.answered_reg[tag] |->
                         !tag_pending[port*TAGS+tag] &&
                         (g_port[port].u_tags.queued_reg[tag] != 4'd0));
      end

      // A write that holds the claim of its port always finds a tag there,
      // because a configuration write to a port without one is parked
      a_write_claim_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_wr.alloc_valid && (u_wr.alloc_port == port) &&
                       g_port[port].write_selected |-> g_port[port].u_tags.alloc_ready);

      // The timer of a configuration write is held until its CfgWr is
      // queued, and the CfgWr queued carries that tag
      a_config_timer_held :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.w_due_reg |->
                       g_port[port].u_tags.age_reg[g_port[port].u_tags.w_due_index_reg] == 3'd0);

      a_config_queued_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_wr.cfg_queued && (u_wr.cfg_queued_port == port) |->
                       g_port[port].u_tags.w_due_reg &&
                       (u_wr.config_hdr_reg[40+:`TRV_TAG_IDX_W] ==
                        g_port[port].u_tags.w_due_index_reg));

      // A read takes its tag, and starts its timer, in the cycle its header
      // is queued
      a_read_timer_at_queue :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.alloc_fire && !g_port[port].u_tags.alloc_write |->
                       u_rdissue.u_headers.in_valid && u_rdissue.u_headers.in_ready &&
                       (u_rdissue.alloc_port == port));

      a_arrived_no_timeout :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.timeout_fire |->
                       !g_port[port].u_tags.arrived_reg[g_port[port].u_tags.expired_index] &&
                       !(g_port[port].u_tags.arrive_valid && g_port[port].u_tags.arrive_last &&
                         (g_port[port].u_tags.arrive_index == g_port[port].u_tags.expired_index)));

      // The copies of the pick equal the entry they copy, so trig_cto and the
      // tag table, which tests an arrival on the entry, agree on the timeout
      a_expired_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.expired_found_reg |->
                       (g_port[port].u_tags.expired_remain_reg ==
                        g_port[port].u_tags.remain_reg[g_port[port].u_tags.expired_index_reg]) &&
                       (g_port[port].u_tags.expired_next_addr_reg ==
                        g_port[port].u_tags.next_addr_reg[g_port[port].u_tags.expired_index_reg]));

      a_timeout_agrees :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_tags.tag_timeout ==
                       (g_port[port].u_tags.timeout_fire ? g_port[port].u_tags.expired_pick_reg :
                        {TAGS{1'b0}}));

      // FINAL of an arriving completion is its byte count against the payload
      // bytes from its lower address
      wire [`TRV_IBD_W-1:0] arrive_fields = cpl_arrive_desc[port*`TRV_IBD_W+:`TRV_IBD_W];
      wire [           9:0] arrive_length = arrive_fields[`TRV_IBD_LEN];
      wire [           6:0] arrive_lowaddr = arrive_fields[`TRV_IBD_LOWADDR];
      wire [          13:0] arrive_payload =
          ((arrive_length == 10'd0) ? 14'd4096 : {2'b00, arrive_length, 2'b00}) -
          {12'd0, arrive_lowaddr[1:0]};

      a_arrive_final :
      assert property (@(posedge clk) disable iff (!rst_n)
                       cpl_arrive_valid[port] |->
                       arrive_fields[`TRV_IBD_FINAL] ==
                       ({1'b0, arrive_fields[`TRV_IBD_BYTECNT]} <= arrive_payload));

      // A link leaves the tag table a cycle after its release, and the R
      // channel reads no line that is still to be linked
      a_link_before_read :
      assert property (@(posedge clk) disable iff (!rst_n)
                       g_port[port].u_pool.link_valid && g_port[port].u_pool.rd_en |->
                       (g_port[port].u_pool.rd_line != g_port[port].u_pool.link_from));
    end
  endgenerate

  // ==========================================================================
  // Shared queues
  // ==========================================================================
  a_header_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.u_headers.in_valid |-> u_rdissue.u_headers.in_ready);

  a_read_local_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.u_local.in_valid |-> u_rdissue.u_local.in_ready);

  a_read_local_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.u_local.out_ready |-> u_rdissue.u_local.out_valid);

  a_posted_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_posted.in_valid |-> u_wr.u_posted.in_ready);

  // A held posted write always has a run to credit
  a_run_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_park.credit_valid |-> u_wr.u_park.credit_found);

  // ==========================================================================
  // Write side queue wait classes
  // ==========================================================================
  localparam WRITE_CLASSES = NUM_PORTS + 1;
  localparam PARK_COUNT_W = `TRV_OB_PARK_COUNT_W;
  localparam [PARK_COUNT_W-1:0] PARK_OWN = `TRV_OB_PARK_OWN;
  localparam [PARK_COUNT_W-1:0] PARK_SHARED = `TRV_OB_PARK_SHARED;

  reg     [      PARK_COUNT_W-1:0] write_class_count [0:WRITE_CLASSES-1];
  reg     [      PARK_COUNT_W-1:0] write_shared;
  reg     [     WRITE_CLASSES-1:0] write_class_room;
  reg                              write_mask_mixed;
  reg     [     WRITE_CLASSES-1:0] write_check_mask;
  reg     [     WRITE_CLASSES-1:0] write_rule_mask;
  reg                              write_freed_reg;
  reg     [     WRITE_CLASSES-1:0] write_freed_mask_reg;
  wire                             write_wait_room;
  integer                          write_class;
  integer                          write_entry;
  integer                          write_other;

  // An entry still holds its room in the cycle after it leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      write_freed_reg <= 1'b0;
    end else begin
      write_freed_reg <= u_wr.u_park.remove;
    end
    write_freed_mask_reg <= u_wr.u_park.mask_reg[u_wr.u_park.pick];
  end

  // Room for an entry of the given class, from the entries themselves
  function automatic bit write_room_for(input [WRITE_CLASSES-1:0] mask);
    write_room_for = (mask & write_class_room) != {WRITE_CLASSES{1'b0}};
  endfunction

  // Entries and shared entries of each class
  always @* begin
    write_shared = {PARK_COUNT_W{1'b0}};
    for (write_class = 0; write_class < WRITE_CLASSES; write_class = write_class + 1) begin
      write_class_count[write_class] = {PARK_COUNT_W{1'b0}};
      for (write_entry = 0; write_entry < `TRV_OB_PARK_DEPTH; write_entry = write_entry + 1) begin
        if (u_wr.u_park.valid_reg[write_entry] &&
            u_wr.u_park.mask_reg[write_entry][write_class]) begin
          write_class_count[write_class] = write_class_count[write_class] + 1'b1;
        end
      end
      if (write_freed_reg && write_freed_mask_reg[write_class]) begin
        write_class_count[write_class] = write_class_count[write_class] + 1'b1;
      end
      if (write_class_count[write_class] > PARK_OWN) begin
        write_shared = write_shared + write_class_count[write_class] - PARK_OWN;
      end
    end
    for (write_class = 0; write_class < WRITE_CLASSES; write_class = write_class + 1) begin
      write_class_room[write_class] =
          (write_class_count[write_class] < PARK_OWN) || (write_shared < PARK_SHARED);
    end
  end

  // Parked entries of one ID with different classes, and the class of the
  // bucket looked up
  always @* begin
    write_mask_mixed = 1'b0;
    write_check_mask = {WRITE_CLASSES{1'b0}};
    for (write_entry = 0; write_entry < `TRV_OB_PARK_DEPTH; write_entry = write_entry + 1) begin
      if (u_wr.u_park.valid_reg[write_entry] &&
          (u_wr.u_park.entry_bucket[write_entry] == u_wr.bucket)) begin
        write_check_mask = u_wr.u_park.mask_reg[write_entry];
      end
      for (write_other = 0; write_other < write_entry; write_other = write_other + 1) begin
        if (u_wr.u_park.valid_reg[write_entry] && u_wr.u_park.valid_reg[write_other] &&
            (u_wr.u_park.entry_bucket[write_entry] == u_wr.u_park.entry_bucket[write_other]) &&
            (u_wr.u_park.mask_reg[write_entry] != u_wr.u_park.mask_reg[write_other])) begin
          write_mask_mixed = 1'b1;
        end
      end
    end
  end

  // Class of the decoded write by the first rule of the Interface
  // Specification, section 9.3, that applies
  always @* begin
    write_rule_mask = {1'b1, {NUM_PORTS{1'b0}}};
    if (u_wr.bucket_parked) begin
      write_rule_mask = write_check_mask;
    end else if (u_wr.check_busy && (u_wr.check_dest != u_wr.dest) &&
                 (u_wr.check_dest < NUM_PORTS)) begin
      write_rule_mask = {{NUM_PORTS{1'b0}}, 1'b1} << u_wr.check_dest;
    end else if (u_wr.to_port && u_wr.is_config) begin
      write_rule_mask = {{NUM_PORTS{1'b0}}, 1'b1} << u_wr.port;
    end
  end

  assign write_wait_room = write_room_for(write_rule_mask);

  // A write that waits takes the class of the rules, and every entry created
  // has exactly one class with room. A held posted write that found its run
  // and saw it leave before the push takes the entry that the run frees.
  a_write_mask_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.fire && (u_wr.park || u_wr.defer) |-> u_wr.wait_mask == write_rule_mask);

  a_write_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_park.append |->
                   $onehot(u_wr.u_park.push_mask) &&
                   (write_room_for(u_wr.u_park.push_mask) ||
                    (u_wr.run_push_reg && write_freed_reg &&
                     (u_wr.u_park.push_mask == write_freed_mask_reg))));

  a_write_shared_limit :
  assert property (@(posedge clk) disable iff (!rst_n) write_shared <= PARK_SHARED);

  a_write_one_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !write_mask_mixed);

  a_write_check_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.cmd_valid && u_wr.u_park.check_parked |-> u_wr.u_park.check_mask == write_check_mask);

  a_write_check_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.cmd_valid && u_wr.u_park.check_parked |->
                   u_wr.u_park.check_room == write_room_for(write_check_mask));

  // The room flops that the admission reads directly match the entries
  a_write_shared_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_park.u_room.shared_reg == write_shared);

  a_write_class_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.class_room == write_class_room);

  genvar write_count_class;
  generate
    for (write_count_class = 0; write_count_class < WRITE_CLASSES;
         write_count_class = write_count_class + 1)
    begin : g_write_class
      a_write_class_count :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_wr.u_park.u_room.count_reg[write_count_class] ==
                       write_class_count[write_count_class]);
    end
  endgenerate

  // A held posted write that joins no run, and a write that parks, are taken
  // exactly while their wait class has room
  a_run_merge_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.fire && u_wr.defer && !u_wr.run_merge |-> write_wait_room);

  a_write_park_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.fire && u_wr.park |-> write_wait_room);

  // A read that finds no room at its port leaves the decoder while its wait
  // class has room, so only a class without room holds the read address
  // channel
  a_read_no_room_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.cmd_valid && u_rdissue.new_starved && u_rdissue.park_ready |->
                   u_rdissue.cmd_ready);

  // A configuration write whose port has no free tag leaves the decoder
  // while the side queue has space, so it never holds the write address
  // channel
  a_write_no_tag_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.idle && !u_wr.side_claim && u_wr.cmd_valid && u_wr.starved &&
                   write_wait_room |-> u_wr.cmd_ready);

  // The side queue gives a turn only to a read with room at its port
  a_read_turn_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$past(u_rdissue.u_park.keep) && u_rdissue.u_park.turn_reg |->
                   (($past(u_rdissue.u_park.entry_room) >> u_rdissue.u_park.pick_reg) &
                    `TRV_OB_PARK_DEPTH'd1) != `TRV_OB_PARK_DEPTH'd0);

  // ==========================================================================
  // Read side queue wait classes
  // ==========================================================================
  localparam READ_CLASSES = NUM_PORTS + 1;

  reg [PARK_COUNT_W-1:0] read_class_count[0:READ_CLASSES-1];
  reg [PARK_COUNT_W-1:0] read_shared;
  reg [  READ_CLASSES-1:0] read_class_room;
  reg                      read_mask_mixed;
  reg [  READ_CLASSES-1:0] read_check_mask;
  reg [  READ_CLASSES-1:0] read_rule_mask;
  reg                      read_freed_reg;
  reg [  READ_CLASSES-1:0] read_freed_mask_reg;
  reg [`TRV_OB_PARK_DEPTH-1:0] read_older_short;
  integer                  read_class;
  integer                  read_entry;
  integer                  read_other;

  // An entry still holds its room in the cycle after it leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      read_freed_reg <= 1'b0;
    end else begin
      read_freed_reg <= u_rdissue.u_park.pop;
    end
    read_freed_mask_reg <= u_rdissue.u_park.mask_reg[u_rdissue.u_park.pick_reg];
  end

  // Room for an entry of the given class, from the entries themselves
  function automatic bit read_room_for(input [READ_CLASSES-1:0] mask);
    read_room_for = (mask & read_class_room) != {READ_CLASSES{1'b0}};
  endfunction

  // Entries and shared entries of each class
  always @* begin
    read_shared = {PARK_COUNT_W{1'b0}};
    for (read_class = 0; read_class < READ_CLASSES; read_class = read_class + 1) begin
      read_class_count[read_class] = {PARK_COUNT_W{1'b0}};
      for (read_entry = 0; read_entry < `TRV_OB_PARK_DEPTH; read_entry = read_entry + 1) begin
        if (u_rdissue.u_park.valid_reg[read_entry] &&
            u_rdissue.u_park.mask_reg[read_entry][read_class]) begin
          read_class_count[read_class] = read_class_count[read_class] + 1'b1;
        end
      end
      if (read_freed_reg && read_freed_mask_reg[read_class]) begin
        read_class_count[read_class] = read_class_count[read_class] + 1'b1;
      end
      if (read_class_count[read_class] > PARK_OWN) begin
        read_shared = read_shared + read_class_count[read_class] - PARK_OWN;
      end
    end
    for (read_class = 0; read_class < READ_CLASSES; read_class = read_class + 1) begin
      read_class_room[read_class] =
          (read_class_count[read_class] < PARK_OWN) || (read_shared < PARK_SHARED);
    end
  end

  // Parked entries of one ID with different classes, the class of the
  // bucket looked up, and older reads to the same port still without room
  always @* begin
    read_mask_mixed = 1'b0;
    read_check_mask = {READ_CLASSES{1'b0}};
    for (read_entry = 0; read_entry < `TRV_OB_PARK_DEPTH; read_entry = read_entry + 1) begin
      if (u_rdissue.u_park.valid_reg[read_entry] &&
          (u_rdissue.u_park.entry_bucket[read_entry] ==
           u_rdissue.cmd[`TRV_OB_BUCKET_W-1:0])) begin
        read_check_mask = u_rdissue.u_park.mask_reg[read_entry];
      end
      read_older_short[read_entry] = 1'b0;
      for (read_other = 0; read_other < read_entry; read_other = read_other + 1) begin
        if (u_rdissue.u_park.valid_reg[read_entry] &&
            u_rdissue.u_park.valid_reg[read_other] &&
            (u_rdissue.u_park.entry_bucket[read_entry] ==
             u_rdissue.u_park.entry_bucket[read_other]) &&
            (u_rdissue.u_park.mask_reg[read_entry] != u_rdissue.u_park.mask_reg[read_other])) begin
          read_mask_mixed = 1'b1;
        end
        if (u_rdissue.u_park.entry_free[read_other] && !u_rdissue.u_park.entry_room[read_other] &&
            (u_rdissue.u_park.entry_dest[read_other] == u_rdissue.u_park.entry_dest[read_entry])) begin
          read_older_short[read_entry] = 1'b1;
        end
      end
    end
  end

  // Class of the decoded read by the first rule of the Interface
  // Specification, section 9.3, that applies
  always @* begin
    read_rule_mask = {1'b1, {NUM_PORTS{1'b0}}};
    if (u_rdissue.bucket_parked) begin
      read_rule_mask = read_check_mask;
    end else if (u_rdissue.check_busy && (u_rdissue.check_dest != u_rdissue.new_dest) &&
                 (u_rdissue.check_dest < NUM_PORTS)) begin
      read_rule_mask = {{NUM_PORTS{1'b0}}, 1'b1} << u_rdissue.check_dest;
    end else if (u_rdissue.new_to_tag) begin
      read_rule_mask = {{NUM_PORTS{1'b0}}, 1'b1} << u_rdissue.new_port;
    end
  end

  // No read parks without room in its class, and every entry has one class
  a_read_park_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.u_park.push |->
                   read_room_for(u_rdissue.u_park.push_mask) &&
                   $onehot(u_rdissue.u_park.push_mask));

  a_read_shared_limit :
  assert property (@(posedge clk) disable iff (!rst_n) read_shared <= PARK_SHARED);

  a_read_park_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.park_push |->
                   u_rdissue.park_ready == read_room_for(u_rdissue.park_mask));

  a_read_park_mask_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.park_push |-> u_rdissue.park_mask == read_rule_mask);

  a_read_park_one_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !read_mask_mixed);

  a_read_check_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.cmd_valid && u_rdissue.u_park.check_parked |->
                   u_rdissue.u_park.check_mask == read_check_mask);

  a_read_shared_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.u_park.u_room.shared_reg == read_shared);

  a_read_class_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.u_park.room_by_class == read_class_room);

  // A read leaves only behind the older reads to its port that lack room
  a_read_room_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.u_park.pop |->
                   (($past(read_older_short) >> u_rdissue.u_park.pick_reg) &
                    `TRV_OB_PARK_DEPTH'd1) == `TRV_OB_PARK_DEPTH'd0);

  genvar count_class;
  generate
    for (count_class = 0; count_class < READ_CLASSES; count_class = count_class + 1)
    begin : g_read_class
      a_read_class_count :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_rdissue.u_park.u_room.count_reg[count_class] ==
                       read_class_count[count_class]);
    end
  endgenerate

  a_write_local_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_local.in_valid |-> u_wr.u_local.in_ready);

  a_write_local_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_local.out_ready |-> u_wr.u_local.out_valid);

  a_segment_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_segments.in_valid && !u_wr.u_segments.in_ready
                   |=> u_wr.u_segments.in_valid && $stable(
      u_wr.u_segments.in_data
  ));

  a_segment_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_segments.out_ready |-> u_wr.u_segments.out_valid);

  // Each side queue entry's copy of its bucket state equals the order table
  genvar entry;
  generate
    for (entry = 0; entry < `TRV_OB_PARK_DEPTH; entry = entry + 1) begin : g_park
      a_write_park_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_wr.u_park.valid_reg[entry] |->
                       u_wr.u_park.busy_reg[entry] ==
                       (u_wr.u_order.count_reg[u_wr.u_park.id_reg[entry][`TRV_OB_BUCKET_W-1:0]] != 8'd0));

      a_write_park_dest :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_wr.u_park.valid_reg[entry] && u_wr.u_park.busy_reg[entry] |->
                       u_wr.u_park.bucket_dest_reg[entry] ==
                       u_wr.u_order.dest_reg[u_wr.u_park.id_reg[entry][`TRV_OB_BUCKET_W-1:0]]);

      a_read_park_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_rdissue.u_park.valid_reg[entry] |->
                       u_rdissue.u_park.busy_reg[entry] ==
                       (u_rdissue.u_order.count_reg[
      u_rdissue.u_park.cmd_reg[entry][`TRV_OB_BUCKET_W-1:0]] != 8'd0));

      a_read_park_dest :
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_rdissue.u_park.valid_reg[entry] && u_rdissue.u_park.busy_reg[entry] |->
                       u_rdissue.u_park.bucket_dest_reg[entry] ==
                       u_rdissue.u_order.dest_reg[
      u_rdissue.u_park.cmd_reg[entry][`TRV_OB_BUCKET_W-1:0]]);
    end
  endgenerate

  // So does the copy of a write that takes its W beats before it parks, and
  // that of a held posted write in the cycle its run is pushed
  a_write_held_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_wr.parked_reg && ((u_wr.state_reg == u_wr.STATE_DRAIN) ||
                                        (u_wr.state_reg == u_wr.STATE_PARK))) ||
                   u_wr.run_push_reg |->
                   u_wr.held_busy_reg ==
                   (u_wr.u_order.count_reg[u_wr.id_reg[`TRV_OB_BUCKET_W-1:0]] != 8'd0));

  // The order state of an offered request, looked up one cycle ahead and
  // kept in flops, equals the order table and the side queue entries
  reg read_parked_now;
  reg write_parked_now;
  reg write_merge_now;

  always @* begin
    read_parked_now  = 1'b0;
    write_parked_now = 1'b0;
    write_merge_now  = 1'b0;
    for (read_entry = 0; read_entry < `TRV_OB_PARK_DEPTH; read_entry = read_entry + 1) begin
      if (u_rdissue.u_park.valid_reg[read_entry] &&
          (u_rdissue.u_park.entry_bucket[read_entry] == u_rdissue.cmd[`TRV_OB_BUCKET_W-1:0])) begin
        read_parked_now = 1'b1;
      end
      if (u_wr.u_park.valid_reg[read_entry] &&
          (u_wr.u_park.entry_bucket[read_entry] == u_wr.bucket)) begin
        write_parked_now = 1'b1;
        write_merge_now  = u_wr.u_park.run_reg[read_entry] &&
            (u_wr.u_park.id_reg[read_entry] == u_wr.id) &&
            ((u_wr.u_park.pending_reg[read_entry] + u_wr.u_park.ready_reg[read_entry]) !=
             {`TRV_OB_RUN_W{1'b1}});
      end
    end
  end

  a_read_offered_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_rdissue.cmd_valid |->
                   (u_rdissue.check_busy ==
                    (u_rdissue.u_order.count_reg[u_rdissue.cmd[`TRV_OB_BUCKET_W-1:0]] != 8'd0)) &&
                   (!u_rdissue.check_busy || (u_rdissue.check_dest ==
                    u_rdissue.u_order.dest_reg[u_rdissue.cmd[`TRV_OB_BUCKET_W-1:0]])) &&
                   (u_rdissue.bucket_parked == read_parked_now));

  a_write_offered_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.cmd_valid |->
                   (u_wr.check_busy == (u_wr.u_order.count_reg[u_wr.bucket] != 8'd0)) &&
                   (!u_wr.check_busy ||
                    (u_wr.check_dest == u_wr.u_order.dest_reg[u_wr.bucket])) &&
                   (u_wr.bucket_parked == write_parked_now) &&
                   (!u_wr.bucket_parked || (u_wr.run_merge == write_merge_now)));

  // The run of a held posted write is pushed alone, before any other write
  // is decided
  a_run_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.run_push_reg |-> !u_wr.fire && !u_wr.cfg_push);

  // The admissions of trv_obreq_wr written out for timing agree with the
  // plain form
  a_write_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.fire == (u_wr.idle && !u_wr.side_claim && u_wr.cmd_valid &&
                                 (u_wr.is_mem ? (u_wr.posted_space && !u_wr.scan_active &&
                                                 (u_wr.order_ok || u_wr.run_merge ||
                                                  write_wait_room)) :
                                  u_wr.park ? write_wait_room :
                                  (u_wr.to_port && u_wr.is_config) ? u_wr.alloc_ready : 1'b1)));

  a_write_direct_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.direct_fire == (u_wr.fire && !u_wr.defer && !u_wr.park));

  a_write_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.u_park.pick_free ==
                   (u_wr.u_park.turn_reg && u_wr.u_park.entry_free[u_wr.u_park.pick_reg]));

  a_write_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !u_wr.side_claim |->
                   u_wr.alloc_valid == (u_wr.idle && u_wr.cmd_valid && u_wr.to_port &&
                                        u_wr.is_config && u_wr.order_ok && !u_wr.starved));

  // A write parks with its last W beat, in a cycle in which W is ready
  a_write_push_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_wr.cfg_push |-> s_axi_wready);

  // The write buffer never holds more than its 16 slots
  a_write_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_wr.u_scan.wr_ptr_reg - u_wr.u_emit.free_ptr_reg) <= 5'd16);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// ============================================================================
// trv_obreq.v : outbound requests, tags and completion reassembly
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq #(
    parameter NUM_PORTS = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input  wire [                    19:0] ecam_base,
    input  wire [           NUM_PORTS-1:0] port_running,
    input  wire                            commit_pending,
    output wire                            quiesce,

    // CPU slave write channels
    input  wire [  `TRV_S_ID_W-1:0] s_axi_awid,
    input  wire [`TRV_S_ADDR_W-1:0] s_axi_awaddr,
    input  wire [              7:0] s_axi_awlen,
    input  wire [              2:0] s_axi_awsize,
    input  wire [              1:0] s_axi_awburst,
    // verilator lint_off UNUSEDSIGNAL
    // Attributes with no meaning toward PCI Express
    input  wire                     s_axi_awlock,
    input  wire [              3:0] s_axi_awcache,
    input  wire [              2:0] s_axi_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                     s_axi_awvalid,
    output wire                     s_axi_awready,
    input  wire [  `TRV_DATA_W-1:0] s_axi_wdata,
    input  wire [  `TRV_STRB_W-1:0] s_axi_wstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Bursts end by count
    input  wire                     s_axi_wlast,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                     s_axi_wvalid,
    output wire                     s_axi_wready,
    output wire [  `TRV_S_ID_W-1:0] s_axi_bid,
    output wire [              1:0] s_axi_bresp,
    output wire                     s_axi_bvalid,
    input  wire                     s_axi_bready,

    // CPU slave read channels
    input  wire [  `TRV_S_ID_W-1:0] s_axi_arid,
    input  wire [`TRV_S_ADDR_W-1:0] s_axi_araddr,
    input  wire [              7:0] s_axi_arlen,
    input  wire [              2:0] s_axi_arsize,
    input  wire [              1:0] s_axi_arburst,
    // verilator lint_off UNUSEDSIGNAL
    // Attributes with no meaning toward PCI Express
    input  wire                     s_axi_arlock,
    input  wire [              3:0] s_axi_arcache,
    input  wire [              2:0] s_axi_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                     s_axi_arvalid,
    output wire                     s_axi_arready,
    output wire [  `TRV_S_ID_W-1:0] s_axi_rid,
    output wire [  `TRV_DATA_W-1:0] s_axi_rdata,
    output wire [              1:0] s_axi_rresp,
    output wire                     s_axi_rlast,
    output wire                     s_axi_rvalid,
    input  wire                     s_axi_rready,

    // Outbound requests toward the transmit queues
    output wire                      txr_valid,
    input  wire                      txr_ready,
    output wire [               1:0] txr_port,
    output wire                      txr_np,
    output wire                      txr_sop,
    output wire                      txr_eop,
    output wire [   `TRV_DATA_W-1:0] txr_data,
    output wire [`TRV_LAST_DW_W-1:0] txr_last_dw,

    // Completion data from each port
    input  wire [                                   NUM_PORTS-1:0] cpl_wr_valid,
    input  wire [                       NUM_PORTS*`TRV_DATA_W-1:0] cpl_wr_data,
    input  wire [                                   NUM_PORTS-1:0] cpl_end_valid,
    input  wire [                                   NUM_PORTS-1:0] cpl_end_ok,
    input  wire [                                   NUM_PORTS-1:0] cpl_arrive_valid,
    input  wire [                        NUM_PORTS*`TRV_IBD_W-1:0] cpl_arrive_desc,
    output wire [               NUM_PORTS*(1<<`TRV_TAG_IDX_W)-1:0] tag_pending,
    output wire [NUM_PORTS*(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Completion release
    input  wire                  rel_valid,
    output wire                  rel_ready,
    input  wire [           1:0] rel_port,
    input  wire [`TRV_IBD_W-1:0] rel_desc,

    // Root port configuration headers
    output wire        cfg_req_valid,
    input  wire        cfg_req_ready,
    output wire        cfg_req_write,
    output wire [ 1:0] cfg_req_dev,
    output wire [ 9:0] cfg_req_reg,
    output wire [ 3:0] cfg_req_be,
    output wire [31:0] cfg_req_data,
    // verilator lint_off UNUSEDSIGNAL
    // The response always follows one cycle after the request is taken
    input  wire        cfg_rsp_valid,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [31:0] cfg_rsp_data,

    // Containment and events
    input  wire [NUM_PORTS-1:0] flush,
    output wire [NUM_PORTS-1:0] idle,
    output wire [NUM_PORTS-1:0] trig_cto,
    output wire [NUM_PORTS-1:0] ev_cpl_err
);


  localparam TAGS = 1 << `TRV_TAG_IDX_W;
  localparam LINE_W = `TRV_CP_LINE_W;
  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;

  // ==========================================================================
  // Port configuration
  // ==========================================================================
  reg     [NUM_PORTS-1:0] err_mode;
  integer                 port_index;

  always @* begin
    for (port_index = 0; port_index < NUM_PORTS; port_index = port_index + 1) begin
      err_mode[port_index] = cfg_all[port_index*`TRV_CFG_W+`TRV_CFG_ERR_MODE];
    end
  end

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire                     ar_decoded_valid;
  wire [`TRV_OB_CMD_W-1:0] ar_decoded;
  wire                     ar_busy;
  wire                     ar_hold;
  wire                     ar_cmd_valid;
  wire                     ar_cmd_ready;
  wire [`TRV_OB_CMD_W-1:0] ar_cmd;
  wire                     aw_decoded_valid;
  wire [`TRV_OB_CMD_W-1:0] aw_decoded;
  wire                     aw_busy;
  wire                     aw_hold;
  wire                     aw_cmd_valid;
  wire                     aw_cmd_ready;
  wire [`TRV_OB_CMD_W-1:0] aw_cmd;
  // verilator lint_off UNUSEDSIGNAL
  // The tag table keeps only some fields of the selected read
  wire [`TRV_OB_CMD_W-1:0] rd_sel_cmd;
  // verilator lint_on UNUSEDSIGNAL
  wire [              5:0] ar_offset;

  trv_obreq_decode #(
      .NUM_PORTS(NUM_PORTS),
      .IS_READ  (1)
  ) u_ar_decode (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_all  (cfg_all),
      .ecam_base(ecam_base),
      .hold     (ar_hold),
      .in_valid (s_axi_arvalid),
      .in_ready (s_axi_arready),
      .in_id    (s_axi_arid),
      .in_addr  (s_axi_araddr),
      .in_len   (s_axi_arlen),
      .in_size  (s_axi_arsize),
      .in_burst (s_axi_arburst),
      .out_valid(ar_decoded_valid),
      .out_ready(1'b1),
      .out_cmd  (ar_decoded),
      .busy     (ar_busy)
  );

  trv_obreq_decode #(
      .NUM_PORTS(NUM_PORTS),
      .IS_READ  (0)
  ) u_aw_decode (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_all  (cfg_all),
      .ecam_base(ecam_base),
      .hold     (aw_hold),
      .in_valid (s_axi_awvalid),
      .in_ready (s_axi_awready),
      .in_id    (s_axi_awid),
      .in_addr  (s_axi_awaddr),
      .in_len   (s_axi_awlen),
      .in_size  (s_axi_awsize),
      .in_burst (s_axi_awburst),
      .out_valid(aw_decoded_valid),
      .out_ready(1'b1),
      .out_cmd  (aw_decoded),
      .busy     (aw_busy)
  );

  assign ar_offset = rd_sel_cmd[`TRV_OB_CMD_OFFSET];

  // Routing decisions are made in the decoders only
  assign quiesce   = !ar_busy && !aw_busy;

  // ==========================================================================
  // Decoded request queues
  // ==========================================================================
  // A decoded request that the issue side does not take moves on into a
  // small queue, so the decoders empty within two cycles of commit_pending
  // even while the issue side waits for completions that the receive path
  // holds back until the commit is done. The requests taken are counted over
  // the decoder and its queue together and limited to two, as before.
  reg                      ar_stage1_reg;
  reg                      aw_stage1_reg;
  reg  [  `TRV_S_ID_W-1:0] ar_stage1_id_reg;
  reg  [  `TRV_S_ID_W-1:0] aw_stage1_id_reg;
  reg  [  `TRV_S_ID_W-1:0] ar_tail_id_reg;
  reg  [  `TRV_S_ID_W-1:0] aw_tail_id_reg;
  wire [  `TRV_S_ID_W-1:0] ar_next_id;
  wire [  `TRV_S_ID_W-1:0] aw_next_id;
  wire                     ar_queue_push;
  wire                     aw_queue_push;
  wire [              2:0] ar_held;
  wire [              2:0] aw_held;
  wire                     ar_held_full;
  wire                     aw_held_full;
  wire                     ar_queued_valid;
  wire [`TRV_OB_CMD_W-1:0] ar_queued;
  wire [              1:0] ar_queued_count;
  wire                     aw_queued_valid;
  wire [`TRV_OB_CMD_W-1:0] aw_queued;
  wire [              1:0] aw_queued_count;
  // verilator lint_off UNUSEDSIGNAL
  // The limit keeps both queues from ever being offered a push while full
  wire                     ar_queue_ready;
  wire                     aw_queue_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Mirrors of the first decode stage, which holds a request for one cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_stage1_reg <= 1'b0;
      aw_stage1_reg <= 1'b0;
    end else begin
      ar_stage1_reg <= s_axi_arvalid && s_axi_arready;
      aw_stage1_reg <= s_axi_awvalid && s_axi_awready;
    end
  end

  always @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready) begin
      ar_stage1_id_reg <= s_axi_arid;
    end
    if (s_axi_awvalid && s_axi_awready) begin
      aw_stage1_id_reg <= s_axi_awid;
    end
  end

  // The address ready comes from the held counts alone and never waits for
  // the issue side's take of the cycle, whose admission checks are far too
  // deep to reach a port. A stream is therefore taken at two requests in
  // three cycles.
  assign ar_held = {1'b0, ar_queued_count} + {2'b00, ar_stage1_reg} + {2'b00, ar_decoded_valid};
  assign aw_held = {1'b0, aw_queued_count} + {2'b00, aw_stage1_reg} + {2'b00, aw_decoded_valid};
  assign ar_held_full = (ar_held >= 3'd2);
  assign aw_held_full = (aw_held >= 3'd2);
  assign ar_hold = commit_pending || ar_held_full;
  assign aw_hold = commit_pending || aw_held_full;

  // The head of a queue goes first, a decoded request bypasses an empty one
  assign ar_cmd_valid = ar_queued_valid || ar_decoded_valid;
  assign ar_cmd = ar_queued_valid ? ar_queued : ar_decoded;
  assign aw_cmd_valid = aw_queued_valid || aw_decoded_valid;
  assign aw_cmd = aw_queued_valid ? aw_queued : aw_decoded;

  assign ar_queue_push = ar_decoded_valid && (ar_queued_valid || !ar_cmd_ready);
  assign aw_queue_push = aw_decoded_valid && (aw_queued_valid || !aw_cmd_ready);

  // ID of the request that the issue side sees once the head is taken, so
  // that it can look the order state up one cycle ahead. With two queued,
  // the second is the newest push, and nothing is in the decoder then.
  always @(posedge clk) begin
    if (ar_queue_push) begin
      ar_tail_id_reg <= ar_decoded[`TRV_OB_CMD_ID];
    end
    if (aw_queue_push) begin
      aw_tail_id_reg <= aw_decoded[`TRV_OB_CMD_ID];
    end
  end

  assign ar_next_id = (ar_queued_count == 2'd2) ? ar_tail_id_reg :
      (ar_queued_valid && ar_decoded_valid) ? ar_decoded[`TRV_OB_CMD_ID] : ar_stage1_id_reg;
  assign aw_next_id = (aw_queued_count == 2'd2) ? aw_tail_id_reg :
      (aw_queued_valid && aw_decoded_valid) ? aw_decoded[`TRV_OB_CMD_ID] : aw_stage1_id_reg;

  trv_fifo #(
      .WIDTH  (`TRV_OB_CMD_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_queue_push),
      .in_ready (ar_queue_ready),
      .in_data  (ar_decoded),
      .out_valid(ar_queued_valid),
      .out_ready(ar_cmd_ready),
      .out_data (ar_queued),
      .count    (ar_queued_count)
  );

  trv_fifo #(
      .WIDTH  (`TRV_OB_CMD_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_queue_push),
      .in_ready (aw_queue_ready),
      .in_data  (aw_decoded),
      .out_valid(aw_queued_valid),
      .out_ready(aw_cmd_ready),
      .out_data (aw_queued),
      .count    (aw_queued_count)
  );

  // ==========================================================================
  // Tag allocation
  // ==========================================================================
  wire                            rd_alloc_valid;
  wire [                     1:0] rd_alloc_port;
  wire                            rd_alloc_ready;
  wire                            rd_alloc_config;
  wire [                     3:0] rd_alloc_nblocks;
  wire [                     6:0] rd_alloc_nbeats;
  wire                            wr_alloc_valid;
  wire [                     1:0] wr_alloc_port;
  wire [           `TRV_S_ID_W-1:0] wr_alloc_id;
  wire                            wr_alloc_ready;
  wire                            wr_cfg_queued;
  wire [                     1:0] wr_cfg_queued_port;
  reg                             wr_claim_reg;
  reg  [                     1:0] wr_claim_port_reg;
  wire [           NUM_PORTS-1:0] wr_owns;

  wire [           NUM_PORTS-1:0] alloc_valid;
  wire [           NUM_PORTS-1:0] alloc_ready;
  wire [           NUM_PORTS-1:0] alloc_write;
  wire [NUM_PORTS*`TRV_TAG_W-1:0] alloc_tag;
  wire [           NUM_PORTS-1:0] read_free;
  wire [         NUM_PORTS*7-1:0] pool_avail;
  wire [         NUM_PORTS*7-1:0] beat_budget;
  wire [           NUM_PORTS-1:0] write_free;

  // Configuration writes are rare and go first when both want one port. A
  // write claims its port one cycle before it takes a tag there, so neither
  // channel's ready waits for the other channel's request.
  assign rd_alloc_ready = alloc_ready[rd_alloc_port[PORT_W-1:0]] &&
      !wr_owns[rd_alloc_port[PORT_W-1:0]];
  // A write needs no pool lines or R beats, so its ready is the port's free
  // tag alone and never waits for the read's request fields
  assign wr_alloc_ready = write_free[wr_alloc_port[PORT_W-1:0]] &&
      wr_owns[wr_alloc_port[PORT_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_claim_reg      <= 1'b0;
      wr_claim_port_reg <= 2'd0;
    end else begin
      wr_claim_reg      <= wr_alloc_valid && !wr_alloc_ready;
      wr_claim_port_reg <= wr_alloc_port;
    end
  end

  // ==========================================================================
  // Read admission
  // ==========================================================================
  wire                   hdr_valid;
  wire                   hdr_ready;
  wire [            1:0] hdr_port;
  wire [          127:0] hdr_data;
  wire [            3:0] hdr_last_dw;
  wire                   rd_cfg_valid;
  wire                   rd_cfg_ready;
  wire [            1:0] rd_cfg_dev;
  wire [            9:0] rd_cfg_reg;
  wire [            3:0] rd_cfg_be;
  wire                   rd_local_valid;
  wire [`TRV_S_ID_W-1:0] rd_local_id;
  wire [            1:0] rd_local_resp;
  wire [           31:0] rd_local_fill;
  wire [            8:0] rd_local_nbeats;
  wire                   rd_local_pop;

  trv_obreq_rdissue #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rdissue (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_running (port_running),
      .err_mode     (err_mode),
      .cmd_valid    (ar_cmd_valid),
      .cmd_ready    (ar_cmd_ready),
      .cmd          (ar_cmd),
      .next_id      (ar_next_id),
      .alloc_valid  (rd_alloc_valid),
      .alloc_port   (rd_alloc_port),
      .alloc_ready  (rd_alloc_ready),
      .alloc_config (rd_alloc_config),
      .alloc_nblocks(rd_alloc_nblocks),
      .alloc_nbeats (rd_alloc_nbeats),
      .alloc_tag    (alloc_tag[rd_alloc_port*`TRV_TAG_W+:`TRV_TAG_W]),
      .port_free    (read_free),
      .port_blocks  (pool_avail),
      .port_beats   (beat_budget),
      .hdr_valid    (hdr_valid),
      .hdr_ready    (hdr_ready),
      .hdr_port     (hdr_port),
      .hdr_data     (hdr_data),
      .hdr_last_dw  (hdr_last_dw),
      .cfg_valid    (rd_cfg_valid),
      .cfg_ready    (rd_cfg_ready),
      .cfg_dev      (rd_cfg_dev),
      .cfg_reg      (rd_cfg_reg),
      .cfg_be       (rd_cfg_be),
      .cfg_rsp_data (cfg_rsp_data),
      .local_valid  (rd_local_valid),
      .local_id     (rd_local_id),
      .local_resp   (rd_local_resp),
      .local_fill   (rd_local_fill),
      .local_nbeats (rd_local_nbeats),
      .local_pop    (rd_local_pop),
      .r_done       (s_axi_rvalid && s_axi_rready && s_axi_rlast),
      .r_done_bucket(s_axi_rid[`TRV_OB_BUCKET_W-1:0]),
      .alloc_cmd    (rd_sel_cmd)
  );

  // ==========================================================================
  // Write path
  // ==========================================================================
  wire [     NUM_PORTS-1:0] direct_done;
  wire                      posted_done;
  wire                      posted_b_valid;
  wire [   `TRV_S_ID_W-1:0] posted_b_id;
  wire                      posted_b_pop;
  wire                      run_b_valid;
  wire [   `TRV_S_ID_W-1:0] run_b_id;
  wire                      run_b_pop;
  wire                      b_counted;
  wire                      wr_cfg_valid;
  wire                      wr_cfg_ready;
  wire [               1:0] wr_cfg_dev;
  wire [               9:0] wr_cfg_reg;
  wire [               3:0] wr_cfg_be;
  wire [              31:0] wr_cfg_data;
  wire                      wr_local_valid;
  wire [   `TRV_S_ID_W-1:0] wr_local_id;
  wire [               1:0] wr_local_resp;
  wire                      wr_local_pop;
  wire                      wr_out_valid;
  wire                      wr_out_ready;
  wire [               1:0] wr_out_port;
  wire                      wr_out_np;
  wire                      wr_out_sop;
  wire                      wr_out_eop;
  wire [   `TRV_DATA_W-1:0] wr_out_data;
  wire [`TRV_LAST_DW_W-1:0] wr_out_last_dw;
  wire                      wr_out_burst_end;

  trv_obreq_wr #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_running (port_running),
      .err_mode     (err_mode),
      .port_write_free(write_free),
      .cmd_valid    (aw_cmd_valid),
      .cmd_ready    (aw_cmd_ready),
      .cmd          (aw_cmd),
      .next_id      (aw_next_id),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .alloc_valid  (wr_alloc_valid),
      .alloc_port   (wr_alloc_port),
      .alloc_id     (wr_alloc_id),
      .alloc_ready  (wr_alloc_ready),
      .alloc_tag    (alloc_tag[wr_alloc_port*`TRV_TAG_W+:`TRV_TAG_W]),
      .cfg_queued   (wr_cfg_queued),
      .cfg_queued_port(wr_cfg_queued_port),
      .direct_done  (direct_done),
      .posted_done  (posted_done),
      .posted_b_valid(posted_b_valid),
      .posted_b_id  (posted_b_id),
      .posted_b_pop (posted_b_pop),
      .run_b_valid  (run_b_valid),
      .run_b_id     (run_b_id),
      .run_b_pop    (run_b_pop),
      .cfg_valid    (wr_cfg_valid),
      .cfg_ready    (wr_cfg_ready),
      .cfg_dev      (wr_cfg_dev),
      .cfg_reg      (wr_cfg_reg),
      .cfg_be       (wr_cfg_be),
      .cfg_data     (wr_cfg_data),
      .local_valid  (wr_local_valid),
      .local_id     (wr_local_id),
      .local_resp   (wr_local_resp),
      .local_pop    (wr_local_pop),
      .b_done       (s_axi_bvalid && s_axi_bready && b_counted),
      .b_done_bucket(s_axi_bid[`TRV_OB_BUCKET_W-1:0]),
      .rd_hdr_valid  (hdr_valid),
      .rd_hdr_ready  (hdr_ready),
      .rd_hdr_port   (hdr_port),
      .rd_hdr_data   (hdr_data),
      .rd_hdr_last_dw(hdr_last_dw),
      .out_valid    (wr_out_valid),
      .out_ready    (wr_out_ready),
      .out_port     (wr_out_port),
      .out_np       (wr_out_np),
      .out_sop      (wr_out_sop),
      .out_eop      (wr_out_eop),
      .out_data     (wr_out_data),
      .out_last_dw  (wr_out_last_dw),
      .out_burst_end(wr_out_burst_end)
  );

  // ==========================================================================
  // Root port header access
  // ==========================================================================
  reg  cfg_locked_reg;
  reg  cfg_owner_write_reg;
  wire cfg_pick_write;

  // A request shown to trv_regs stays until it is taken
  assign cfg_pick_write = cfg_locked_reg ? cfg_owner_write_reg : wr_cfg_valid;
  assign cfg_req_valid  = cfg_pick_write ? wr_cfg_valid : rd_cfg_valid;
  assign cfg_req_write  = cfg_pick_write;
  assign cfg_req_dev    = cfg_pick_write ? wr_cfg_dev : rd_cfg_dev;
  assign cfg_req_reg    = cfg_pick_write ? wr_cfg_reg : rd_cfg_reg;
  assign cfg_req_be     = cfg_pick_write ? wr_cfg_be : rd_cfg_be;
  assign cfg_req_data   = cfg_pick_write ? wr_cfg_data : 32'h0000_0000;
  assign wr_cfg_ready   = cfg_req_ready && cfg_pick_write;
  assign rd_cfg_ready   = cfg_req_ready && !cfg_pick_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_locked_reg      <= 1'b0;
      cfg_owner_write_reg <= 1'b0;
    end else begin
      cfg_locked_reg      <= cfg_req_valid && !cfg_req_ready;
      cfg_owner_write_reg <= cfg_pick_write;
    end
  end

  // ==========================================================================
  // Request stream
  // ==========================================================================
  // The output register of the write emitter also takes the read headers and
  // drives the stream. Every valid leaving the unit is gated with the reset,
  // so nothing is offered in the first reset cycle while registers hold
  // random values.
  wire txr_done;

  assign wr_out_ready = txr_ready;
  assign txr_done     = txr_valid && txr_ready;
  assign txr_valid    = wr_out_valid;
  assign txr_port     = wr_out_port;
  assign txr_np       = wr_out_np;
  assign txr_sop      = wr_out_sop;
  assign txr_eop      = wr_out_eop;
  assign txr_data     = wr_out_data;
  assign txr_last_dw  = wr_out_last_dw;

  // ==========================================================================
  // Per-port tags and completion pools
  // ==========================================================================
  wire [               NUM_PORTS-1:0] rel_ready_port;
  wire [               NUM_PORTS-1:0] rq_valid;
  wire [   NUM_PORTS*`TRV_S_ID_W-1:0] rq_id;
  wire [             NUM_PORTS*2-1:0] rq_resp;
  wire [NUM_PORTS*`TRV_OB_MODE_W-1:0] rq_mode;
  wire [               NUM_PORTS-1:0] rq_ones;
  wire [        NUM_PORTS*LINE_W-1:0] rq_head;
  wire [        NUM_PORTS*LINE_W-1:0] rq_tail;
  wire [             NUM_PORTS*7-1:0] rq_nlines;
  wire [             NUM_PORTS*7-1:0] rq_nbeats;
  wire [             NUM_PORTS*3-1:0] rq_size;
  wire [             NUM_PORTS*6-1:0] rq_offset;
  wire [               NUM_PORTS-1:0] rq_pop;
  wire [               NUM_PORTS-1:0] rq_next_valid;
  wire [  NUM_PORTS*`TRV_OB_RQ_W-1:0] rq_next;
  wire [               NUM_PORTS-1:0] bq_valid;
  wire [   NUM_PORTS*`TRV_S_ID_W-1:0] bq_id;
  wire [             NUM_PORTS*2-1:0] bq_resp;
  wire [               NUM_PORTS-1:0] bq_pop;
  wire [               NUM_PORTS-1:0] pool_rd_en;
  wire [                  LINE_W-1:0] pool_rd_line;
  wire [   NUM_PORTS*`TRV_DATA_W-1:0] pool_rd_data;
  wire [        NUM_PORTS*LINE_W-1:0] pool_next;
  wire [               NUM_PORTS-1:0] done_free_valid;
  wire [                  LINE_W-1:0] done_free_head;
  wire [                  LINE_W-1:0] done_free_tail;
  wire [                         6:0] done_free_nlines;
  wire [               NUM_PORTS-1:0] owes;
  wire [               NUM_PORTS-1:0] pool_idle;

  assign rel_ready = rel_ready_port[rel_port[PORT_W-1:0]];

  // Bursts finish in write order, one at most per cycle
  assign posted_done = (direct_done != {NUM_PORTS{1'b0}}) || (txr_done && wr_out_burst_end);

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire              chain_valid;
      wire              chain_pop;
      wire [LINE_W-1:0] chain_head;
      wire [LINE_W-1:0] chain_tail;
      wire [       6:0] chain_nlines;
      wire              chain_bad;
      wire              link_valid;
      wire [LINE_W-1:0] link_from;
      wire [LINE_W-1:0] link_to;
      wire              dead_free_valid;
      wire [LINE_W-1:0] dead_free_head;
      wire [LINE_W-1:0] dead_free_tail;
      wire [       6:0] dead_free_nlines;
      wire              write_selected;
      wire              alloc_config_any;

      assign wr_owns[port] = wr_claim_reg && (wr_claim_port_reg == port);
      assign write_selected = wr_owns[port];
      assign alloc_valid[port] = write_selected ?
          (wr_alloc_valid && (wr_alloc_port == port)) : (rd_alloc_valid && (rd_alloc_port == port));
      assign alloc_write[port] = write_selected;
      assign alloc_config_any = write_selected || rd_alloc_config;

      trv_obreq_tags u_tags (
          .clk             (clk),
          .rst_n           (rst_n),
          .cfg             (cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W]),
          .flush           (flush[port]),
          .alloc_valid     (alloc_valid[port]),
          .alloc_ready     (alloc_ready[port]),
          .alloc_write     (alloc_write[port]),
          .alloc_config    (alloc_config_any),
          .alloc_id        (write_selected ? wr_alloc_id : rd_sel_cmd[`TRV_OB_CMD_ID]),
          .alloc_nblocks   (write_selected ? 4'd0 : rd_alloc_nblocks),
          .alloc_nbeats    (write_selected ? 7'd0 : rd_alloc_nbeats),
          .alloc_size      (rd_sel_cmd[`TRV_OB_CMD_SIZE]),
          .alloc_offset    (ar_offset),
          .alloc_bytes     (alloc_config_any ? 10'd4 : rd_sel_cmd[`TRV_OB_CMD_BYTES]),
          .alloc_lowaddr   (alloc_config_any ? 7'd0 : rd_sel_cmd[`TRV_OB_CMD_LOWADDR]),
          .alloc_tag       (alloc_tag[port*`TRV_TAG_W+:`TRV_TAG_W]),
          .arrive_valid    (cpl_arrive_valid[port]),
          .arrive_desc     (cpl_arrive_desc[port*`TRV_IBD_W+:`TRV_IBD_W]),
          .read_free       (read_free[port]),
          .pool_avail      (pool_avail[port*7+:7]),
          .beat_budget     (beat_budget[port*7+:7]),
          .write_free      (write_free[port]),
          .cfg_queued      (wr_cfg_queued && (wr_cfg_queued_port == port)),
          .rel_valid       (rel_valid && (rel_port == port)),
          .rel_ready       (rel_ready_port[port]),
          .rel_desc        (rel_desc),
          .chain_valid     (chain_valid),
          .chain_pop       (chain_pop),
          .chain_head      (chain_head),
          .chain_tail      (chain_tail),
          .chain_nlines    (chain_nlines),
          .chain_bad       (chain_bad),
          .link_valid      (link_valid),
          .link_from       (link_from),
          .link_to         (link_to),
          .dead_free_valid (dead_free_valid),
          .dead_free_head  (dead_free_head),
          .dead_free_tail  (dead_free_tail),
          .dead_free_nlines(dead_free_nlines),
          .rq_valid        (rq_valid[port]),
          .rq_id           (rq_id[port*`TRV_S_ID_W+:`TRV_S_ID_W]),
          .rq_resp         (rq_resp[port*2+:2]),
          .rq_mode         (rq_mode[port*`TRV_OB_MODE_W+:`TRV_OB_MODE_W]),
          .rq_ones         (rq_ones[port]),
          .rq_head         (rq_head[port*LINE_W+:LINE_W]),
          .rq_tail         (rq_tail[port*LINE_W+:LINE_W]),
          .rq_nlines       (rq_nlines[port*7+:7]),
          .rq_nbeats       (rq_nbeats[port*7+:7]),
          .rq_size         (rq_size[port*3+:3]),
          .rq_offset       (rq_offset[port*6+:6]),
          .rq_pop          (rq_pop[port]),
          .rq_next_valid   (rq_next_valid[port]),
          .rq_next         (rq_next[port*`TRV_OB_RQ_W+:`TRV_OB_RQ_W]),
          .bq_valid        (bq_valid[port]),
          .bq_id           (bq_id[port*`TRV_S_ID_W+:`TRV_S_ID_W]),
          .bq_resp         (bq_resp[port*2+:2]),
          .bq_pop          (bq_pop[port]),
          .tag_pending     (tag_pending[port*TAGS+:TAGS]),
          .tag_gen         (tag_gen[port*TAGS*`TRV_TAG_GEN_W+:TAGS*`TRV_TAG_GEN_W]),
          .owes            (owes[port]),
          .trig_cto        (trig_cto[port]),
          .ev_cpl_err      (ev_cpl_err[port])
      );

      trv_obreq_pool u_pool (
          .clk             (clk),
          .rst_n           (rst_n),
          .cpl_wr_valid    (cpl_wr_valid[port]),
          .cpl_wr_data     (cpl_wr_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .cpl_end_valid   (cpl_end_valid[port]),
          .cpl_end_ok      (cpl_end_ok[port]),
          .chain_valid     (chain_valid),
          .chain_pop       (chain_pop),
          .chain_head      (chain_head),
          .chain_tail      (chain_tail),
          .chain_nlines    (chain_nlines),
          .chain_bad       (chain_bad),
          .link_valid      (link_valid),
          .link_from       (link_from),
          .link_to         (link_to),
          .dead_free_valid (dead_free_valid),
          .dead_free_head  (dead_free_head),
          .dead_free_tail  (dead_free_tail),
          .dead_free_nlines(dead_free_nlines),
          .done_free_valid (done_free_valid[port]),
          .done_free_head  (done_free_head),
          .done_free_tail  (done_free_tail),
          .done_free_nlines(done_free_nlines),
          .rd_en           (pool_rd_en[port]),
          .rd_line         (pool_rd_line),
          .rd_data         (pool_rd_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .next_query      (pool_rd_line),
          .next_answer     (pool_next[port*LINE_W+:LINE_W]),
          .idle            (pool_idle[port])
      );

      assign idle[port] = !owes[port] && pool_idle[port];
    end
  endgenerate

  // ==========================================================================
  // Responses
  // ==========================================================================
  trv_obreq_rresp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rresp (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .rq_valid        (rq_valid),
      .rq_id           (rq_id),
      .rq_resp         (rq_resp),
      .rq_mode         (rq_mode),
      .rq_ones         (rq_ones),
      .rq_head         (rq_head),
      .rq_tail         (rq_tail),
      .rq_nlines       (rq_nlines),
      .rq_nbeats       (rq_nbeats),
      .rq_size         (rq_size),
      .rq_offset       (rq_offset),
      .rq_pop          (rq_pop),
      .rq_next_valid   (rq_next_valid),
      .rq_next         (rq_next),
      .local_valid     (rd_local_valid),
      .local_id        (rd_local_id),
      .local_resp      (rd_local_resp),
      .local_fill      (rd_local_fill),
      .local_nbeats    (rd_local_nbeats),
      .local_pop       (rd_local_pop),
      .pool_rd_en      (pool_rd_en),
      .pool_rd_line    (pool_rd_line),
      .pool_rd_data    (pool_rd_data),
      .pool_next       (pool_next),
      .done_free_valid (done_free_valid),
      .done_free_head  (done_free_head),
      .done_free_tail  (done_free_tail),
      .done_free_nlines(done_free_nlines),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready)
  );

  trv_obreq_bresp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_bresp (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .bq_valid    (bq_valid),
      .bq_id       (bq_id),
      .bq_resp     (bq_resp),
      .bq_pop      (bq_pop),
      .local_valid (wr_local_valid),
      .local_id    (wr_local_id),
      .local_resp  (wr_local_resp),
      .local_pop   (wr_local_pop),
      .posted_valid(posted_b_valid),
      .posted_id   (posted_b_id),
      .posted_pop  (posted_b_pop),
      .run_valid   (run_b_valid),
      .run_id      (run_b_id),
      .run_pop     (run_b_pop),
      .b_counted   (b_counted),
      .s_axi_bid   (s_axi_bid),
      .s_axi_bresp (s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready)
  );

endmodule

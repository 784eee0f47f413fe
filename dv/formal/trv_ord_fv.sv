// ============================================================================
// trv_ord_fv.sv : formal harness for inbound ordering and progress
// ============================================================================

`include "trv_defs.vh"

module trv_ord_fv #(
    parameter NP_BLOCKED = 0,
    parameter WAIT_LIMIT = 6,
    parameter IDS        = 8,
    parameter ID_W       = 3,
    parameter COUNTS     = 0,
    parameter ORDER      = 1,
    parameter PROGRESS   = 1,
    parameter WATCH      = 5'b11111,
    parameter COVERED    = 0,
    parameter NARROW     = 0,
    parameter WITNESS    = 0
) (
    input wire clk,

    // Inbound descriptors and configuration
    input wire [2*`TRV_CFG_W-1:0] cfg_free,
    input wire [             1:0] ibd_offer,
    input wire [2*`TRV_IBD_W-1:0] ibd_free,
    input wire [             1:0] port_running,
    input wire [             1:0] tx_stop,
    input wire [             1:0] flush,

    // Consumers
    input wire [                 1:0] wr0_offer,
    input wire [                 1:0] wr1_offer,
    input wire                        wc0_offer,
    input wire                        wc0_port_pick,
    input wire                        wc1_offer,
    input wire                        wc1_port_pick,
    input wire [                 1:0] np_ready_free,
    input wire                        rel_ready_free,
    input wire [                 1:0] pb_peer_rd_grant,
    input wire [2*`TRV_PB_LINE_W-1:0] pb_peer_rd_next,

    // Choice of the watched TLP
    input wire watch_pick,
    input wire watch_port_pick
);

  localparam PORTS = 2;
  localparam OUTSTANDING = 4;
  localparam W = `TRV_IBD_W;
  localparam [IDS-1:0] ONE = 1;

  localparam KIND_NP = 3'd0;
  localparam KIND_CPL = 3'd1;
  localparam KIND_INTX = 3'd2;
  localparam KIND_WR = 3'd3;
  localparam KIND_PEER = 3'd4;

  // ==========================================================================
  // Reset for the first cycle only
  // ==========================================================================
  reg  started_reg = 1'b0;
  wire rst_n = started_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  wire [              1:0] ibd_ready;
  wire [              1:0] wr0_valid;
  wire [              1:0] wr1_valid;
  wire [              1:0] wr0_ready;
  wire [              1:0] wr1_ready;
  wire [          2*W-1:0] wr0_desc;
  wire [          2*W-1:0] wr1_desc;
  wire                     wc0_valid;
  wire [              1:0] wc0_port;
  wire [ `TRV_EPOCH_W-1:0] wc0_epoch;
  wire [`TRV_STREAM_W-1:0] wc0_stream;
  wire                     wc1_valid;
  wire [              1:0] wc1_port;
  wire [ `TRV_EPOCH_W-1:0] wc1_epoch;
  wire [`TRV_STREAM_W-1:0] wc1_stream;
  wire [              1:0] np_valid;
  wire [              1:0] np_ready;
  wire [          2*W-1:0] np_desc;
  wire [              1:0] np_leave;
  wire [             11:0] np_credits;
  wire                     rel_ready;

  wire [              1:0] ibd_valid;
  reg  [          2*W-1:0] ibd;
  reg  [ 2*`TRV_CFG_W-1:0] cfg_all;

  // The narrow environment of the deep proof: no traffic on port 1, only
  // posted TLPs of stream 0 without IDO on port 0, default ordering mode
  assign ibd_valid = (NARROW != 0) ? {1'b0, ibd_offer[0]} : ibd_offer;

  always @(*) begin
    ibd     = ibd_free;
    cfg_all = cfg_free;
    if (NARROW != 0) begin
      ibd[`TRV_IBD_CLASS]                  = `TRV_CLASS_P;
      ibd[`TRV_IBD_IDO]                    = 1'b0;
      ibd[`TRV_IBD_RID]                    = ibd_free[`TRV_IBD_RID] & 16'hfffc;
      cfg_all[`TRV_CFG_RELAXED]            = 1'b0;
      cfg_all[`TRV_CFG_W+`TRV_CFG_RELAXED] = 1'b0;
    end
  end

  assign np_ready  = (NP_BLOCKED != 0) ? 2'b00 : np_ready_free;
  assign rel_ready = (NP_BLOCKED != 0) ? 1'b1 : rel_ready_free;

  trv_ord #(
      .NUM_PORTS(PORTS)
  ) u_dut (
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
      .ret_nph         (np_leave),
      .ret_npd         (np_credits),
      .rel_valid       (),
      .rel_ready       (rel_ready),
      .rel_port        (),
      .rel_desc        (),
      .intx_valid      (),
      .intx            (),
      .pb_peer_rd_en   (),
      .pb_peer_rd_line (),
      .pb_peer_rd_grant(pb_peer_rd_grant),
      .pb_peer_rd_next (pb_peer_rd_next),
      .pb_rd_data      ({(2 * `TRV_DATA_W) {1'b0}}),
      .pc_free_valid   (),
      .pc_free_head    (),
      .pc_free_tail    (),
      .pc_free_nlines  (),
      .pc_free_pd      (),
      .txr_valid       (1'b0),
      .txr_ready       (),
      .txr_port        (2'd0),
      .txr_np          (1'b0),
      .txr_sop         (1'b0),
      .txr_eop         (1'b0),
      .txr_data        ({`TRV_DATA_W{1'b0}}),
      .txr_last_dw     ({`TRV_LAST_DW_W{1'b0}}),
      .txc_valid       (2'b00),
      .txc_ready       (),
      .txc_sop         (2'b00),
      .txc_eop         (2'b00),
      .txc_data        ({(2 * `TRV_DATA_W) {1'b0}}),
      .txc_last_dw     ({(2 * `TRV_LAST_DW_W) {1'b0}}),
      .txc_ro          (2'b00),
      .tx_head_valid   (),
      .tx_need_pd      (),
      .tx_need_npd     (),
      .tx_need_cpld    (),
      .tx_ok_p         (2'b00),
      .tx_ok_np        (2'b00),
      .tx_ok_cpl       (2'b00),
      .tx_consume_valid(),
      .tx_consume_class(),
      .tx_consume_data (),
      .m_tx_valid      (),
      .m_tx_ready      (2'b00),
      .m_tx_sop        (),
      .m_tx_eop        (),
      .m_tx_data       (),
      .m_tx_last_dw    (),
      .m_tx_nullify    (),
      .port_running    (port_running),
      .tx_stop         (tx_stop),
      .flush           (flush),
      .idle            ()
  );

  // ==========================================================================
  // Observed internal events
  // ==========================================================================
  // The completion offer of each port, INTx release and peer acceptance
  // have no port of their own on trv_ord, so they are read inside the unit.
  wire [1:0] cpl_offer;
  wire [1:0] cpl_take;
  wire [1:0] intx_release;
  wire [1:0] peer_take;
  wire [1:0] peer_accept;
  wire [1:0] peer_running;
  wire [2*W-1:0] peer_desc;
  wire [1:0] drop_offer;

  assign intx_release[0] = u_dut.g_port[0].u_rx.intx_out;
  assign intx_release[1] = u_dut.g_port[1].u_rx.intx_out;
  assign cpl_offer   = u_dut.cpl_valid;
  assign cpl_take    = u_dut.cpl_valid & u_dut.cpl_ready;
  assign peer_take   = u_dut.peer_q_valid & u_dut.peer_q_ready;
  assign peer_accept = u_dut.pc_out_valid & u_dut.pc_out_ready & u_dut.pc_out_eop;
  assign peer_desc   = u_dut.peer_q_desc;

  // A dropped request returns its credits from the output of the
  // non-posted queue, which stands for its offer
  assign drop_offer[0] = !np_valid[0] && (np_leave[0] || (np_credits[5:0] != 6'd0));
  assign drop_offer[1] = !np_valid[1] && (np_leave[1] || (np_credits[11:6] != 6'd0));

  // ==========================================================================
  // Write acceptance, at most four outstanding per master
  // ==========================================================================
  wire [2:0] outstanding0;
  wire [2:0] outstanding1;

  assign outstanding0 = g_port[0].g_master[0].count_reg + g_port[1].g_master[0].count_reg;
  assign outstanding1 = g_port[0].g_master[1].count_reg + g_port[1].g_master[1].count_reg;

  assign wr0_ready = (outstanding0 >= OUTSTANDING) ? 2'b00 : wr0_offer[0] ? 2'b01 : {wr0_offer[1], 1'b0};
  assign wr1_ready = (outstanding1 >= OUTSTANDING) ? 2'b00 : wr1_offer[0] ? 2'b01 : {wr1_offer[1], 1'b0};

  // ==========================================================================
  // Write completions, in issue order per port and master
  // ==========================================================================
  assign wc0_port = {1'b0, wc0_port_pick};
  assign wc1_port = {1'b0, wc1_port_pick};
  assign wc0_valid  = wc0_offer && (wc0_port_pick ? (g_port[1].g_master[0].count_reg != 0)
                                                  : (g_port[0].g_master[0].count_reg != 0));
  assign wc1_valid  = wc1_offer && (wc1_port_pick ? (g_port[1].g_master[1].count_reg != 0)
                                                  : (g_port[0].g_master[1].count_reg != 0));
  assign wc0_epoch = wc0_port_pick ? g_port[1].g_master[0].head_epoch : g_port[0].g_master[0].head_epoch;
  assign wc0_stream = wc0_port_pick ? g_port[1].g_master[0].head_stream : g_port[0].g_master[0].head_stream;
  assign wc1_epoch = wc1_port_pick ? g_port[1].g_master[1].head_epoch : g_port[0].g_master[1].head_epoch;
  assign wc1_stream = wc1_port_pick ? g_port[1].g_master[1].head_stream : g_port[0].g_master[1].head_stream;

  // ==========================================================================
  // Per-port shadow of writes in flight
  // ==========================================================================
  genvar p;
  genvar m;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [           W-1:0] in_desc;
      wire [             1:0] in_class;
      wire [             2:0] in_kind;
      wire [             2:0] in_dest;
      wire                    in_ro;
      wire                    in_ido;
      wire [            15:0] in_rid;
      wire [             1:0] in_stream;
      wire [        ID_W-1:0] in_id;
      wire                    in_posted;
      wire                    in_intx;
      wire                    in_msi;
      wire                    in_peer;
      wire                    in_write;
      wire                    in_np;
      wire                    in_drop;
      wire                    in_cpl;
      wire [             1:0] in_dest_index;
      wire                    relaxed;
      wire                    enq;
      wire [         IDS-1:0] done;
      wire [         IDS-1:0] other_dest;
      wire [         IDS-1:0] same_stream;
      wire                    write_barrier;
      wire                    barrier;
      wire                    held;
      wire [         IDS-1:0] wait_set;
      wire [         IDS-1:0] hold_set;
      reg  [         IDS-1:0] busy_reg;
      reg  [             2:0] uncovered_reg;
      reg  [             1:0] stream_reg     [0:IDS-1];
      reg  [             1:0] dest_reg       [0:IDS-1];
      reg  [`TRV_EPOCH_W-1:0] epoch_reg      [0:IDS-1];
      reg  [             5:0] np_count_reg;
      reg  [             5:0] cpl_count_reg;
      reg  [             3:0] intx_count_reg;
      reg  [             5:0] dq_count_reg   [    0:2];
      reg                     copy_reg;
      reg  [        ID_W-1:0] copy_id_reg;
      wire                    peer_skip;
      wire [        ID_W-1:0] peer_id;
      wire                    np_pop;
      wire                    cpl_pop;
      wire                    intx_pop;
      wire [             2:0] dq_pop;

      assign in_desc       = ibd[p*W+:W];
      assign in_class      = in_desc[`TRV_IBD_CLASS];
      assign in_kind       = in_desc[`TRV_IBD_KIND];
      assign in_dest       = in_desc[`TRV_IBD_DEST];
      assign in_ro         = in_desc[`TRV_IBD_RO];
      assign in_ido        = in_desc[`TRV_IBD_IDO];
      assign in_rid        = in_desc[`TRV_IBD_RID];
      assign in_stream     = in_rid[1:0];
      assign in_id         = in_desc[ID_W-1:0];
      assign in_posted     = (in_class == `TRV_CLASS_P);
      assign in_intx       = in_posted && (in_kind == `TRV_PK_INTX);
      assign in_msi        = in_posted && (in_kind == `TRV_PK_MSI);
      assign in_peer       = in_posted && (in_kind == `TRV_PK_PEER);
      assign in_write      = in_posted && !in_intx;
      assign in_np         = (in_class == `TRV_CLASS_NP);
      assign in_drop       = in_np && (in_kind == `TRV_NK_DROP);
      assign in_cpl        = (in_class == `TRV_CLASS_CPL);
      assign in_dest_index = in_peer ? 2'd2 : {1'b0, in_dest[0]};
      assign relaxed       = cfg_all[p*`TRV_CFG_W+`TRV_CFG_RELAXED];
      assign enq           = ibd_valid[p] && ibd_ready[p];

      // Legal descriptors from the parser
      always @(*) begin
        if (ibd_valid[p]) begin
          assume (in_posted || in_np || in_cpl);
          if (in_posted) begin
            assume (in_kind == `TRV_PK_MEM || in_kind == `TRV_PK_MSI || in_kind ==
            `TRV_PK_PEER
            || in_kind == `TRV_PK_INTX);
            assume (in_desc[`TRV_IBD_LEN] <= 10'd128);
          end
          if (in_np) begin
            assume (in_kind == `TRV_NK_MRD || in_kind == `TRV_NK_UR || in_kind == `TRV_NK_DROP);
          end
          if (in_write && !in_peer) begin
            assume (in_dest[2:1] == 2'b00);
          end
          if (in_peer) begin
            assume (in_dest == {1'b1, 1'b0, (p == 0) ? 1'b1 : 1'b0});
          end


          // Address bits name the write, so a name is never in use twice
          if (in_write) begin
            assume (!busy_reg[in_id]);
          end
        end
      end

      // Completions of this port
      wire [W-1:0] peer_port_desc;
      wire [  2:0] peer_dest;

      assign peer_port_desc = peer_desc[p*W+:W];
      assign peer_dest      = peer_port_desc[`TRV_IBD_DEST];
      assign peer_skip      = peer_take[p] && !port_running[peer_dest[0]];
      assign peer_id        = peer_port_desc[ID_W-1:0];

      wire [IDS-1:0] done_b0;
      wire [IDS-1:0] done_b1;
      wire [IDS-1:0] done_peer;

      assign done_b0 = (wc0_valid && (wc0_port == p)) ? (ONE << g_master[0].head_id) : {IDS{1'b0}};
      assign done_b1 = (wc1_valid && (wc1_port == p)) ? (ONE << g_master[1].head_id) : {IDS{1'b0}};
      assign done_peer = (peer_skip ? (ONE << peer_id) : {IDS{1'b0}})
                         | ((peer_accept[p] && copy_reg) ? (ONE << copy_id_reg) : {IDS{1'b0}});
      assign done = done_b0 | done_b1 | done_peer;

      // Barrier rule of the ordering table, with the registered view of
      // writes in flight as the RTL uses it
      genvar i;
      for (i = 0; i < IDS; i = i + 1) begin : g_id
        assign other_dest[i]  = busy_reg[i] && (dest_reg[i] != in_dest_index);
        assign same_stream[i] = !in_ido || (stream_reg[i] == in_stream);
      end

      assign write_barrier = in_write && !in_msi && !in_ro && !relaxed && (other_dest != 0);
      assign barrier = (in_np && !in_drop) || in_intx || ((in_cpl || in_msi) && !in_ro) || write_barrier;

      // A plain write must wait only for the earlier writes to other
      // destinations, because those to its own share its in-order queue
      assign wait_set = barrier ? (busy_reg & ~done & same_stream & (write_barrier ? other_dest : {IDS{1'b1}}))
                                : {IDS{1'b0}};

      // What the RTL holds for. A plain write is let go when a barrier write
      // of all streams to its destination sits ahead of it with no write to
      // another destination since, which the ordering proofs must justify.
      assign held = barrier && (!write_barrier || uncovered_reg[in_dest_index]);
      assign hold_set = held ? (busy_reg & ~done & same_stream) : {IDS{1'b0}};

      // Queue pops
      assign np_pop    = np_leave[p];
      assign cpl_pop   = cpl_take[p];
      assign intx_pop  = intx_release[p];
      assign dq_pop[0] = wr0_valid[p] && wr0_ready[p];
      assign dq_pop[1] = wr1_valid[p] && wr1_ready[p];
      assign dq_pop[2] = peer_take[p];

      integer k;
      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg       <= {IDS{1'b0}};
          uncovered_reg  <= 3'b000;
          np_count_reg   <= 6'd0;
          cpl_count_reg  <= 6'd0;
          intx_count_reg <= 4'd0;
          copy_reg       <= 1'b0;
          for (k = 0; k < 3; k = k + 1) begin
            dq_count_reg[k] <= 6'd0;
          end
        end else begin
          busy_reg <= (busy_reg & ~done) | ((enq && in_write) ? (ONE << in_id) : {IDS{1'b0}});
          if (enq && in_write) begin
            uncovered_reg <= (uncovered_reg | ~(3'b001 << in_dest_index))
                             & ~((held && !in_ido) ? (3'b001 << in_dest_index) : 3'b000);
          end
          np_count_reg <= np_count_reg + (enq && in_np) - np_pop;
          cpl_count_reg <= cpl_count_reg + (enq && in_cpl) - cpl_pop;
          intx_count_reg <= intx_count_reg + (enq && in_intx) - intx_pop;
          for (k = 0; k < 3; k = k + 1) begin
            dq_count_reg[k] <= dq_count_reg[k] + (enq && in_write && (in_dest_index == k)) - dq_pop[k];
          end
          if (peer_take[p] && !peer_skip) begin
            copy_reg    <= 1'b1;
            copy_id_reg <= peer_id;
          end else if (peer_accept[p]) begin
            copy_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (enq && in_write) begin
          stream_reg[in_id] <= in_stream;
          dest_reg[in_id]   <= in_dest_index;
          epoch_reg[in_id]  <= u_dut.g_port[p].u_rx.enq_ep;
        end
      end

      // Epoch and destination counts equal the writes in flight
      genvar e;
      genvar t;
      for (e = 0; e < `TRV_EPOCHS; e = e + 1) begin : g_epoch
        for (t = 0; t < `TRV_STREAMS; t = t + 1) begin : g_stream
          reg [3:0] flight;
          integer n;
          always @(*) begin
            flight = 4'd0;
            for (n = 0; n < IDS; n = n + 1) begin
              flight = flight + (busy_reg[n] && (epoch_reg[n] == e) && (stream_reg[n] == t));
            end
          end
          always @(posedge clk) begin
            if (rst_n && (COUNTS != 0)) begin
              assert (u_dut.g_port[p].u_rx.u_epoch.cnt_reg[e*`TRV_STREAMS+t] == {5'd0, flight});
            end
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n && (COUNTS != 0)) begin
          assert (u_dut.g_port[p].u_rx.u_epoch.uncovered_reg == uncovered_reg);
        end
      end

      for (e = 0; e < 3; e = e + 1) begin : g_dest_count
        reg [3:0] flight;
        integer n;
        always @(*) begin
          flight = 4'd0;
          for (n = 0; n < IDS; n = n + 1) begin
            flight = flight + (busy_reg[n] && (dest_reg[n] == e));
          end
        end
        always @(posedge clk) begin
          if (rst_n && (COUNTS != 0)) begin
            assert (u_dut.g_port[p].u_rx.u_epoch.dcnt_reg[e] == {5'd0, flight});
          end
        end
      end

      // Issue order per master, four deep
      for (m = 0; m < 2; m = m + 1) begin : g_master
        wire                     take;
        wire [            W-1:0] desc;
        wire [             15:0] desc_rid;
        wire [              4:0] desc_epoch;
        wire                     complete;
        reg  [              2:0] count_reg;
        reg  [         ID_W-1:0] id_reg      [0:OUTSTANDING-1];
        reg  [ `TRV_EPOCH_W-1:0] epoch_reg   [0:OUTSTANDING-1];
        reg  [`TRV_STREAM_W-1:0] strm_reg    [0:OUTSTANDING-1];
        wire [         ID_W-1:0] head_id;
        wire [ `TRV_EPOCH_W-1:0] head_epoch;
        wire [`TRV_STREAM_W-1:0] head_stream;
        wire [              2:0] slot;

        assign take        = (m == 0) ? dq_pop[0] : dq_pop[1];
        assign desc        = (m == 0) ? wr0_desc[p*W+:W] : wr1_desc[p*W+:W];
        assign desc_rid    = desc[`TRV_IBD_RID];
        assign desc_epoch  = desc[`TRV_IBD_EPOCH];
        assign complete    = (m == 0) ? (wc0_valid && (wc0_port == p)) : (wc1_valid && (wc1_port == p));
        assign head_id     = id_reg[0];
        assign head_epoch  = epoch_reg[0];
        assign head_stream = strm_reg[0];
        assign slot        = count_reg - complete;

        integer j;
        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= 3'd0;
          end else begin
            count_reg <= count_reg + take - complete;
            if (complete) begin
              for (j = 0; j < OUTSTANDING - 1; j = j + 1) begin
                id_reg[j]    <= id_reg[j+1];
                epoch_reg[j] <= epoch_reg[j+1];
                strm_reg[j]  <= strm_reg[j+1];
              end
            end
            if (take) begin
              id_reg[slot]    <= desc[ID_W-1:0];
              epoch_reg[slot] <= desc_epoch[`TRV_EPOCH_W-1:0];
              strm_reg[slot]  <= desc_rid[1:0];
            end
          end
        end

        // An issued write is in flight, unissued and meant for this master
        always @(posedge clk) begin
          if (rst_n && (ORDER != 0) && take) begin
            assert (busy_reg[desc[ID_W-1:0]]);
            assert (dest_reg[desc[ID_W-1:0]] == m);
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n && (ORDER != 0) && peer_take[p]) begin
          assert (busy_reg[peer_id]);
          assert (dest_reg[peer_id] == 2'd2);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Watched TLP
  // ==========================================================================
  // One TLP, chosen freely at enqueue, is followed to its release. Its wait
  // set holds the earlier writes it must wait for that are not yet complete.
  reg             watch_reg;
  reg             watch_port_reg;
  reg  [     2:0] watch_kind_reg;
  reg  [     1:0] watch_dest_reg;
  reg  [ID_W-1:0] watch_id_reg;
  reg  [     5:0] watch_ahead_reg;
  reg  [ IDS-1:0] watch_wait_reg;
  reg  [ IDS-1:0] watch_hold_reg;
  reg             watch_covered_reg;
  reg  [     4:0] watch_age_reg;

  wire            start_port = watch_port_pick && (NARROW == 0);
  wire            start;
  wire [     2:0] start_kind;
  wire [     1:0] start_dest;
  wire [     5:0] start_ahead;
  wire [ IDS-1:0] start_wait;
  wire [ IDS-1:0] start_hold;
  wire [ID_W-1:0] start_id;

  wire [     5:0] ahead_np                     [0:1];
  wire [     5:0] ahead_cpl                    [0:1];
  wire [     5:0] ahead_intx                   [0:1];
  wire [     5:0] ahead_dq                     [0:1];

  assign ahead_np[0]   = g_port[0].np_count_reg - g_port[0].np_pop;
  assign ahead_np[1]   = g_port[1].np_count_reg - g_port[1].np_pop;
  assign ahead_cpl[0]  = g_port[0].cpl_count_reg - g_port[0].cpl_pop;
  assign ahead_cpl[1]  = g_port[1].cpl_count_reg - g_port[1].cpl_pop;
  assign ahead_intx[0] = {2'b00, g_port[0].intx_count_reg} - g_port[0].intx_pop;
  assign ahead_intx[1] = {2'b00, g_port[1].intx_count_reg} - g_port[1].intx_pop;
  assign ahead_dq[0]   = g_port[0].dq_count_reg[g_port[0].in_dest_index] - g_port[0].dq_pop[g_port[0].in_dest_index];
  assign ahead_dq[1]   = g_port[1].dq_count_reg[g_port[1].in_dest_index] - g_port[1].dq_pop[g_port[1].in_dest_index];

  wire in_np = start_port ? g_port[1].in_np : g_port[0].in_np;
  wire in_cpl = start_port ? g_port[1].in_cpl : g_port[0].in_cpl;
  wire in_intx = start_port ? g_port[1].in_intx : g_port[0].in_intx;
  wire in_peer = start_port ? g_port[1].in_peer : g_port[0].in_peer;

  // WATCH selects the kinds that may be watched, one bit per KIND_* value,
  // so that one proof can be split across cores by kind.
  assign start_kind = in_np ? KIND_NP : in_cpl ? KIND_CPL : in_intx ? KIND_INTX : in_peer ? KIND_PEER : KIND_WR;
  assign start = rst_n && watch_pick && !watch_reg && WATCH[start_kind] && (start_port ? g_port[1].enq : g_port[0].enq)
                 && ((COVERED == 0) || ((start_wait != 0) && (start_hold == 0)));
  assign start_dest = start_port ? g_port[1].in_dest_index : g_port[0].in_dest_index;
  assign start_id = start_port ? g_port[1].in_id : g_port[0].in_id;
  assign start_wait = start_port ? g_port[1].wait_set : g_port[0].wait_set;
  assign start_hold = start_port ? g_port[1].hold_set : g_port[0].hold_set;
  assign start_ahead = in_np ? ahead_np[start_port] : in_cpl ? ahead_cpl[start_port]
                     : in_intx ? ahead_intx[start_port] : ahead_dq[start_port];

  // Events of the watched port
  wire [IDS-1:0] watch_done;
  wire           watch_pop;
  wire           watch_offer;
  wire [  W-1:0] watch_wr_desc;
  wire           watch_wr_valid;
  wire           watch_peer_valid;
  wire           watch_np_valid;

  assign watch_done = watch_port_reg ? g_port[1].done : g_port[0].done;
  assign watch_wr_desc = (watch_dest_reg == 2'd1) ? wr1_desc[watch_port_reg*W+:W]
                       : (watch_dest_reg == 2'd2) ? peer_desc[watch_port_reg*W+:W] : wr0_desc[watch_port_reg*W+:W];
  assign watch_wr_valid = (watch_dest_reg == 2'd1) ? wr1_valid[watch_port_reg] : wr0_valid[watch_port_reg];
  assign watch_peer_valid = u_dut.peer_q_valid[watch_port_reg];
  assign watch_np_valid = np_valid[watch_port_reg];

  // The watched TLP is offered to its consumer
  reg watch_pop_any;
  reg offer_any;
  always @(*) begin
    case (watch_kind_reg)
      KIND_NP: begin
        offer_any     = (watch_np_valid || drop_offer[watch_port_reg]) && (watch_ahead_reg == 0);
        watch_pop_any = watch_port_reg ? g_port[1].np_pop : g_port[0].np_pop;
      end
      KIND_CPL: begin
        offer_any     = cpl_offer[watch_port_reg] && (watch_ahead_reg == 0);
        watch_pop_any = watch_port_reg ? g_port[1].cpl_pop : g_port[0].cpl_pop;
      end
      KIND_INTX: begin
        offer_any     = intx_release[watch_port_reg] && (watch_ahead_reg == 0);
        watch_pop_any = intx_release[watch_port_reg];
      end
      KIND_PEER: begin
        offer_any     = watch_peer_valid && (watch_wr_desc[ID_W-1:0] == watch_id_reg);
        watch_pop_any = peer_take[watch_port_reg];
      end
      default: begin
        offer_any     = watch_wr_valid && (watch_wr_desc[ID_W-1:0] == watch_id_reg);
        watch_pop_any = watch_port_reg ? g_port[1].dq_pop[watch_dest_reg] : g_port[0].dq_pop[watch_dest_reg];
      end
    endcase
  end

  assign watch_offer = watch_reg && offer_any;
  assign watch_pop   = watch_reg && watch_pop_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= 1'b0;
    end else if (start) begin
      watch_reg         <= 1'b1;
      watch_port_reg    <= start_port;
      watch_kind_reg    <= start_kind;
      watch_dest_reg    <= start_dest;
      watch_id_reg      <= start_id;
      watch_ahead_reg   <= start_ahead;
      watch_wait_reg    <= start_wait;
      watch_hold_reg    <= start_hold;
      watch_covered_reg <= (start_wait != 0) && (start_hold == 0);
    end else if (watch_reg) begin
      watch_wait_reg <= watch_wait_reg & ~watch_done;
      watch_hold_reg <= watch_hold_reg & ~watch_done;
      if (watch_pop) begin
        if (watch_ahead_reg == 0) begin
          watch_reg <= 1'b0;
        end else begin
          watch_ahead_reg <= watch_ahead_reg - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Ordering: the watched TLP is offered only once its wait set is empty.
  // A write leaves its queue in order, so it is offered only at the head.
  always @(posedge clk) begin
    if (rst_n && (ORDER != 0) && watch_offer) begin
      assert (watch_wait_reg == {IDS{1'b0}});
    end
    if (rst_n && (ORDER != 0) && watch_reg && (watch_kind_reg >= KIND_WR) && offer_any) begin
      assert (watch_ahead_reg == 0);
    end
  end

  // Progress: once the watched TLP is at the head of its queue and every
  // write the RTL holds it for is complete, it is offered within WAIT_LIMIT
  // cycles.
  wire waiting = watch_reg && (watch_ahead_reg == 0) && (watch_hold_reg == 0) && !offer_any;

  always @(posedge clk) begin
    if (!rst_n || !waiting) begin
      watch_age_reg <= 5'd0;
    end else begin
      watch_age_reg <= watch_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && (PROGRESS != 0)) begin
      assert (!waiting || (watch_age_reg < WAIT_LIMIT));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // A cover run may narrow the traffic further, because a trace found in a
  // narrower environment is also one of the proof's environment.
  always @(*) begin
    if (WITNESS != 0) begin
      assume (port_running == 2'b00);
      if (ibd_valid[0]) begin
        assume (g_port[0].in_kind == `TRV_PK_MEM || g_port[0].in_kind == `TRV_PK_PEER);
        assume (!g_port[0].in_ro);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (COVERED == 0)) begin
      // Full epoch ring holding an enqueue
      cover (ibd_valid[0] && u_dut.g_port[0].u_rx.enq_hold);

      // Four writes outstanding on a master
      cover (outstanding0 == OUTSTANDING);

      // The watched barrier offered after its writes complete
      cover (watch_offer && (watch_kind_reg != KIND_WR) && (watch_kind_reg != KIND_PEER));

      // A dropped request leaving ahead of the watched read
      cover (watch_reg && (watch_kind_reg == KIND_NP) && (watch_ahead_reg != 0) && drop_offer[watch_port_reg]
             && np_leave[watch_port_reg]);
    end

    if (rst_n && (COVERED == 0)) begin
      // A write let go with writes to other destinations incomplete
      cover (watch_reg && watch_covered_reg);
    end

    if (rst_n && (COVERED != 0)) begin
      // That write offered once they are complete
      cover (watch_offer && watch_covered_reg);
    end
  end

endmodule

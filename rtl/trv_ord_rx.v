// ============================================================================
// trv_ord_rx.v : per-port inbound queues and release
// ============================================================================

`include "trv_defs.vh"

module trv_ord_rx (
    input wire clk,
    input wire rst_n,
    input wire relaxed,
    input wire port_running,

    // Descriptors from the parser
    input  wire                  ibd_valid,
    output wire                  ibd_ready,
    input  wire [`TRV_IBD_W-1:0] ibd,

    // Posted issue per master
    output wire                  wr0_valid,
    input  wire                  wr0_ready,
    output wire [`TRV_IBD_W-1:0] wr0_desc,
    output wire                  wr1_valid,
    input  wire                  wr1_ready,
    output wire [`TRV_IBD_W-1:0] wr1_desc,

    // Peer writes toward the copy engine
    output wire                  peer_valid,
    input  wire                  peer_ready,
    output wire [`TRV_IBD_W-1:0] peer_desc,

    // Non-posted issue
    output wire                  np_valid,
    input  wire                  np_ready,
    output wire [`TRV_IBD_W-1:0] np_desc,
    output wire                  ret_nph,
    output wire [           5:0] ret_npd,

    // Completions toward the release arbiter
    output wire                  cpl_valid,
    input  wire                  cpl_ready,
    output wire [`TRV_IBD_W-1:0] cpl_desc,

    // INTx level change
    output wire       intx_valid,
    output wire [2:0] intx,

    // Completed writes of this port
    input wire                     wc0_valid,
    input wire [ `TRV_EPOCH_W-1:0] wc0_epoch,
    input wire [`TRV_STREAM_W-1:0] wc0_stream,
    input wire                     wc1_valid,
    input wire [ `TRV_EPOCH_W-1:0] wc1_epoch,
    input wire [`TRV_STREAM_W-1:0] wc1_stream,
    input wire                     pc_done_valid,
    input wire [ `TRV_EPOCH_W-1:0] pc_done_epoch,
    input wire [`TRV_STREAM_W-1:0] pc_done_stream,

    output wire idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // One posted slot and one non-posted entry per advertised header credit
  localparam SLOTS = 32;
  localparam SLOT_W = $clog2(SLOTS);
  localparam NP_DEPTH = 32;
  localparam NP_PTR_W = $clog2(NP_DEPTH);
  // The 32 tags and 64 reserved pool lines of a port allow at most 96 queued
  // completions, rounded up here to a power of two
  localparam CPL_DEPTH = 128;
  localparam CPL_PTR_W = $clog2(CPL_DEPTH);

  // Completion entry fields
  localparam LEN_W = 10;
  localparam RID_W = 16;
  localparam TC_W = 3;
  localparam ATTR_W = 4;
  localparam CLASS_W = 2;
  localparam STATUS_W = 3;
  localparam BYTECNT_W = 13;
  localparam LOWADDR_W = 7;
  localparam PD_W = 6;
  localparam CPL_W = LEN_W + RID_W + `TRV_TAG_W + TC_W + ATTR_W + CLASS_W + STATUS_W + BYTECNT_W +
                     LOWADDR_W + PD_W + 1;
  localparam INTX_DEPTH = 4;
  localparam INTX_PTR_W = $clog2(INTX_DEPTH);
  localparam SEQ_W = 8;
  localparam [SEQ_W-1:0] RING = `TRV_EPOCHS;
  localparam NZ_W = `TRV_EPOCHS * `TRV_STREAMS;
  localparam META_W = 1 + SEQ_W + `TRV_STREAMS;
  localparam GAP_W = `TRV_EPOCH_W + 1;
  localparam GAPS_W = `TRV_STREAMS * GAP_W;
  localparam DESTS = 3;
  localparam DEST_PEER = 2;
  localparam [5:0] PD_STEP = 6'd63;

  // ==========================================================================
  // Release condition
  // ==========================================================================
  // A barrier waits for the epochs from old up to its boundary. A distance
  // of a whole ring or more means old has already passed it. The boundary
  // is compared with the nearest busy epoch of each stream it waits on.
  function release_ok;
    input [META_W-1:0] meta;
    input [SEQ_W-1:0] old;
    input [GAPS_W-1:0] gaps;
    reg                        bar;
    reg     [       SEQ_W-1:0] bseq;
    reg     [`TRV_STREAMS-1:0] smask;
    reg     [       SEQ_W-1:0] distance;
    integer                    t;
    begin
      {bar, bseq, smask} = meta;
      distance = bseq - old;
      release_ok = 1'b1;
      if (bar && (distance != {SEQ_W{1'b0}}) && (distance < RING)) begin
        for (t = 0; t < `TRV_STREAMS; t = t + 1) begin
          if (smask[t] && (gaps[t*GAP_W+:GAP_W] < distance[GAP_W-1:0])) begin
            release_ok = 1'b0;
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Enqueue decode
  // ==========================================================================
  wire [             1:0] in_class;
  wire [             2:0] in_kind;
  wire [             2:0] in_dest;
  wire [            15:0] in_rid;
  wire                    in_posted;
  wire                    in_intx;
  wire                    in_msi;
  wire                    in_write;
  wire                    in_np;
  wire                    in_drop;
  wire                    in_cpl;
  wire                    in_ro;
  wire [             1:0] in_dest_index;
  wire                    in_barrier_kind;
  wire                    enq;
  wire                    enq_hold;
  wire                    enq_barrier;
  wire [       SEQ_W-1:0] enq_bseq;
  wire [`TRV_STREAMS-1:0] enq_smask;
  wire [`TRV_EPOCH_W-1:0] enq_ep;
  wire [      META_W-1:0] enq_meta;
  wire                    enq_release_now;
  wire [       SEQ_W-1:0] old_seq;
  wire [        NZ_W-1:0] nonzero;
  reg  [  `TRV_IBD_W-1:0] in_word;
  reg                     class_room;

  assign in_class        = ibd[`TRV_IBD_CLASS];
  assign in_kind         = ibd[`TRV_IBD_KIND];
  assign in_dest         = ibd[`TRV_IBD_DEST];
  assign in_rid          = ibd[`TRV_IBD_RID];
  assign in_ro           = ibd[`TRV_IBD_RO];
  assign in_posted       = (in_class == `TRV_CLASS_P);
  assign in_intx         = in_posted && (in_kind == `TRV_PK_INTX);
  assign in_msi          = in_posted && (in_kind == `TRV_PK_MSI);
  assign in_write        = in_posted && !in_intx;
  assign in_np           = (in_class == `TRV_CLASS_NP);
  assign in_drop         = in_np && (in_kind == `TRV_NK_DROP);
  assign in_cpl          = (in_class == `TRV_CLASS_CPL);
  assign in_dest_index   = in_dest[`TRV_DEST_PEER_BIT] ? DEST_PEER[1:0] : {1'b0, in_dest[0]};
  assign in_barrier_kind = (in_np && !in_drop) || in_intx || ((in_cpl || in_msi) && !in_ro);

  assign ibd_ready       = class_room && !enq_hold;
  assign enq             = ibd_valid && ibd_ready;

  always @(*) begin
    in_word                 = ibd;
    in_word[`TRV_IBD_EPOCH] = enq_ep;
  end

  assign enq_meta = {enq_barrier, enq_bseq, enq_smask};

  // An entry that finds nothing unreleased ahead of it is released as it
  // enters when it waits for no epoch, which keeps a cycle off MMIO reads.
  assign enq_release_now = !enq_barrier || (enq_bseq == old_seq);

  trv_ord_epoch u_epoch (
      .clk             (clk),
      .rst_n           (rst_n),
      .relaxed         (relaxed),
      .enq_take        (enq),
      .enq_write       (in_write),
      .enq_msi         (in_msi),
      .enq_barrier_kind(in_barrier_kind),
      .enq_dest        (in_dest_index),
      .enq_ro          (in_ro),
      .enq_ido         (ibd[`TRV_IBD_IDO]),
      .enq_stream      (in_rid[`TRV_STREAM_W-1:0]),
      .enq_hold        (enq_hold),
      .enq_barrier     (enq_barrier),
      .enq_bseq        (enq_bseq),
      .enq_smask       (enq_smask),
      .enq_ep          (enq_ep),
      .wc0_valid       (wc0_valid),
      .wc0_epoch       (wc0_epoch),
      .wc0_stream      (wc0_stream),
      .wc1_valid       (wc1_valid),
      .wc1_epoch       (wc1_epoch),
      .wc1_stream      (wc1_stream),
      .pc_valid        (pc_done_valid),
      .pc_epoch        (pc_done_epoch),
      .pc_stream       (pc_done_stream),
      .old_seq         (old_seq),
      .nonzero         (nonzero)
  );

  // ==========================================================================
  // Nearest busy epoch per stream
  // ==========================================================================
  // Distance from old to the first epoch with writes in flight, or a whole
  // ring when the stream has none. Every release check shares it.
  wire [GAPS_W-1:0] gaps;

  genvar st;
  genvar ep;
  generate
    for (st = 0; st < `TRV_STREAMS; st = st + 1) begin : g_gap
      wire    [  `TRV_EPOCHS-1:0] busy;
      wire    [2*`TRV_EPOCHS-1:0] busy_twice;
      wire    [  `TRV_EPOCHS-1:0] ahead;
      reg     [        GAP_W-1:0] gap;
      integer                     e;

      for (ep = 0; ep < `TRV_EPOCHS; ep = ep + 1) begin : g_epoch
        assign busy[ep] = nonzero[ep*`TRV_STREAMS+st];
      end

      assign busy_twice = {busy, busy};
      assign ahead = busy_twice[{1'b0, old_seq[`TRV_EPOCH_W-1:0]}+:`TRV_EPOCHS];

      always @(*) begin
        gap = RING[GAP_W-1:0];
        for (e = `TRV_EPOCHS - 1; e >= 0; e = e - 1) begin
          if (ahead[e]) begin
            gap = e[GAP_W-1:0];
          end
        end
      end

      assign gaps[st*GAP_W+:GAP_W] = gap;
    end
  endgenerate

  // ==========================================================================
  // Posted descriptor store
  // ==========================================================================
  reg     [     SLOTS-1:0] slot_free_reg;
  reg     [    META_W-1:0] slot_meta_reg   [0:SLOTS-1];
  reg     [    SLOT_W-1:0] alloc_slot;
  wire                     slot_available;
  wire                     store_write;
  wire                     store_read;
  wire    [    SLOT_W-1:0] store_read_slot;
  wire    [`TRV_IBD_W-1:0] store_rd_data;

  integer                  s;
  always @(*) begin
    alloc_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (slot_free_reg[s]) begin
        alloc_slot = s[SLOT_W-1:0];
      end
    end
  end

  assign slot_available = (slot_free_reg != {SLOTS{1'b0}});
  assign store_write    = enq && in_write;

  trv_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (`TRV_IBD_W),
      .ADDR_W(SLOT_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_write),
      .wr_addr(alloc_slot),
      .wr_data(in_word),
      .rd_en  (store_read),
      .rd_addr(store_read_slot),
      .rd_data(store_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_free_reg <= {SLOTS{1'b1}};
    end else begin
      if (store_write) begin
        slot_free_reg[alloc_slot] <= 1'b0;
      end
      if (store_read) begin
        slot_free_reg[store_read_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (store_write) begin
      slot_meta_reg[alloc_slot] <= enq_meta;
    end
  end

  // ==========================================================================
  // Destination queues
  // ==========================================================================
  // Each queue keeps three pointers: write, release and read. The release
  // pointer checks one entry per cycle even while the head is blocked, so a
  // boundary never falls more than one queue depth behind old.
  reg  [        SLOT_W:0] dq_wr_reg          [0:DESTS-1];
  reg  [        SLOT_W:0] dq_rel_reg         [0:DESTS-1];
  reg  [        SLOT_W:0] dq_rd_reg          [0:DESTS-1];
  reg  [      SLOT_W-1:0] dq_slot_reg        [0:DESTS-1] [0:SLOTS-1];
  reg  [       DESTS-1:0] out_valid_reg;
  reg  [  `TRV_IBD_W-1:0] out_word_reg       [0:DESTS-1];
  wire [       DESTS-1:0] dq_push;
  wire [       DESTS-1:0] out_take;
  wire [       DESTS-1:0] read_request;
  wire [       DESTS-1:0] read_grant;
  wire [DESTS*SLOT_W-1:0] read_slot;
  reg                     read_pend_reg;
  reg  [       DESTS-1:0] read_pend_dest_reg;

  genvar d;
  generate
    for (d = 0; d < DESTS; d = d + 1) begin : g_dest
      wire              check_valid;
      wire [SLOT_W-1:0] check_slot;
      wire              check_pass;
      wire              enter_released;
      wire              advance;

      assign dq_push[d] = store_write && (in_dest_index == d);
      assign check_valid = (dq_rel_reg[d] != dq_wr_reg[d]);
      assign check_slot = dq_slot_reg[d][dq_rel_reg[d][SLOT_W-1:0]];
      assign check_pass = check_valid && release_ok(slot_meta_reg[check_slot], old_seq, gaps);
      assign enter_released = dq_push[d] && !check_valid && enq_release_now;
      assign advance = check_pass || enter_released;
      assign read_request[d] = (dq_rd_reg[d] != dq_rel_reg[d]) && (!out_valid_reg[d] || out_take[d])
                               && !(read_pend_reg && read_pend_dest_reg[d]);
      assign read_slot[d*SLOT_W+:SLOT_W] = dq_slot_reg[d][dq_rd_reg[d][SLOT_W-1:0]];

      always @(posedge clk) begin
        if (!rst_n) begin
          dq_wr_reg[d]  <= {(SLOT_W + 1) {1'b0}};
          dq_rel_reg[d] <= {(SLOT_W + 1) {1'b0}};
          dq_rd_reg[d]  <= {(SLOT_W + 1) {1'b0}};
        end else begin
          if (dq_push[d]) begin
            dq_wr_reg[d] <= dq_wr_reg[d] + 1'b1;
          end
          if (advance) begin
            dq_rel_reg[d] <= dq_rel_reg[d] + 1'b1;
          end
          if (store_read && read_grant[d]) begin
            dq_rd_reg[d] <= dq_rd_reg[d] + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (dq_push[d]) begin
          dq_slot_reg[d][dq_wr_reg[d][SLOT_W-1:0]] <= alloc_slot;
        end
        if (read_pend_reg && read_pend_dest_reg[d]) begin
          out_word_reg[d] <= store_rd_data;
        end
      end
    end
  endgenerate

  trv_rr_arb #(
      .N(DESTS)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(read_request),
      .advance(store_read),
      .grant  (read_grant)
  );

  assign store_read = (read_request != {DESTS{1'b0}});
  assign store_read_slot = read_grant[2] ? read_slot[2*SLOT_W+:SLOT_W] :
                           read_grant[1] ? read_slot[SLOT_W+:SLOT_W] : read_slot[SLOT_W-1:0];

  assign wr0_valid = out_valid_reg[0];
  assign wr0_desc = out_word_reg[0];
  assign wr1_valid = out_valid_reg[1];
  assign wr1_desc = out_word_reg[1];
  assign peer_valid = out_valid_reg[DEST_PEER];
  assign peer_desc = out_word_reg[DEST_PEER];
  assign out_take[0] = wr0_valid && wr0_ready;
  assign out_take[1] = wr1_valid && wr1_ready;
  assign out_take[2] = peer_valid && peer_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg      <= {DESTS{1'b0}};
      read_pend_reg      <= 1'b0;
      read_pend_dest_reg <= {DESTS{1'b0}};
    end else begin
      out_valid_reg      <= (out_valid_reg & ~out_take) | (read_pend_reg ? read_pend_dest_reg : {DESTS{1'b0}});
      read_pend_reg <= store_read;
      read_pend_dest_reg <= read_grant;
    end
  end

  // ==========================================================================
  // Non-posted queue
  // ==========================================================================
  reg  [    NP_PTR_W:0] np_wr_reg;
  reg  [    NP_PTR_W:0] np_rel_reg;
  reg  [    NP_PTR_W:0] np_rd_reg;
  reg  [    META_W-1:0] np_meta_reg      [0:NP_DEPTH-1];
  reg                   np_out_valid_reg;
  wire                  np_push;
  wire                  np_check_valid;
  wire                  np_advance;
  wire                  np_read;
  wire                  np_take;
  wire                  np_out_drop;
  wire                  np_leave;
  wire [          10:0] drop_len_dw;
  wire [           8:0] drop_credits;
  wire [           8:0] drop_left;
  wire                  drop_last;
  reg  [           8:0] drop_sent_reg;
  wire [`TRV_IBD_W-1:0] np_word;

  assign np_push = enq && in_np;
  assign np_take = np_valid && np_ready;
  assign np_leave = np_take || (np_out_valid_reg && np_out_drop && drop_last);
  assign np_check_valid = (np_rel_reg != np_wr_reg);
  assign np_advance = (np_check_valid && release_ok(
      np_meta_reg[np_rel_reg[NP_PTR_W-1:0]], old_seq, gaps
  )) || (np_push && !np_check_valid && enq_release_now);
  assign np_read = (np_rd_reg != np_rel_reg) && (!np_out_valid_reg || np_leave);

  trv_ram_1r1w #(
      .DEPTH (NP_DEPTH),
      .WIDTH (`TRV_IBD_W),
      .ADDR_W(NP_PTR_W)
  ) u_np_ram (
      .clk    (clk),
      .wr_en  (np_push),
      .wr_addr(np_wr_reg[NP_PTR_W-1:0]),
      .wr_data(in_word),
      .rd_en  (np_read),
      .rd_addr(np_rd_reg[NP_PTR_W-1:0]),
      .rd_data(np_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      np_wr_reg        <= {(NP_PTR_W + 1) {1'b0}};
      np_rel_reg       <= {(NP_PTR_W + 1) {1'b0}};
      np_rd_reg        <= {(NP_PTR_W + 1) {1'b0}};
      np_out_valid_reg <= 1'b0;
      drop_sent_reg    <= 9'd0;
    end else begin
      if (np_push) begin
        np_wr_reg <= np_wr_reg + 1'b1;
      end
      if (np_advance) begin
        np_rel_reg <= np_rel_reg + 1'b1;
      end
      if (np_read) begin
        np_rd_reg <= np_rd_reg + 1'b1;
      end
      np_out_valid_reg <= np_read || (np_out_valid_reg && !np_leave);
      drop_sent_reg    <= (np_out_valid_reg && np_out_drop && !drop_last) ?
                          drop_sent_reg + {3'd0, PD_STEP} : 9'd0;
    end
  end

  always @(posedge clk) begin
    if (np_push) begin
      np_meta_reg[np_wr_reg[NP_PTR_W-1:0]] <= enq_meta;
    end
  end

  // A drop entry leaves the queue by itself and only returns its credits.
  // They are counted from LEN, because a malformed TLP can claim more data
  // credits than PD holds, and go back at most 63 per cycle.
  assign np_out_drop = (np_word[`TRV_IBD_KIND] == `TRV_NK_DROP);
  assign drop_len_dw = (np_word[`TRV_IBD_LEN] == 10'd0) ? 11'd1024 : {1'b0, np_word[`TRV_IBD_LEN]};
  assign drop_credits = np_word[`TRV_IBD_DATA] ? drop_len_dw[10:2] + {8'd0, (drop_len_dw[1:0] != 2'b00)} : 9'd0;
  assign drop_left = drop_credits - drop_sent_reg;
  assign drop_last = (drop_left <= {3'd0, PD_STEP});

  assign np_valid = np_out_valid_reg && !np_out_drop;
  assign np_desc = np_word;
  assign ret_nph = np_leave;
  assign ret_npd      = np_take ? np_word[`TRV_IBD_PD] :
                        (np_out_valid_reg && np_out_drop) ? (drop_last ? drop_left[5:0] : PD_STEP) : 6'd0;

  // ==========================================================================
  // Completion queue
  // ==========================================================================
  reg  [   CPL_PTR_W:0] cpl_wr_reg;
  reg  [   CPL_PTR_W:0] cpl_rel_reg;
  reg  [   CPL_PTR_W:0] cpl_rd_reg;
  reg  [    META_W-1:0] cpl_meta_reg     [0:CPL_DEPTH-1];
  wire [     CPL_W-1:0] cpl_in_word;
  wire [     CPL_W-1:0] cpl_out_word;
  wire [     CPL_W-1:0] cpl_ram_word;
  wire [ CPL_PTR_W-1:0] cpl_head_next;
  reg  [     CPL_W-1:0] cpl_new_word_reg;
  reg                   cpl_head_new_reg;
  reg  [`TRV_IBD_W-1:0] cpl_out_desc;
  wire                  cpl_push;
  wire                  cpl_check_valid;
  wire                  cpl_advance;
  wire                  cpl_take;
  wire                  cpl_room;

  assign cpl_push = enq && in_cpl;
  assign cpl_take = cpl_valid && cpl_ready;
  assign cpl_room = ((cpl_wr_reg - cpl_rd_reg) != CPL_DEPTH[CPL_PTR_W:0]);
  assign cpl_check_valid = (cpl_rel_reg != cpl_wr_reg);
  assign cpl_advance = (cpl_check_valid && release_ok(
      cpl_meta_reg[cpl_rel_reg[CPL_PTR_W-1:0]], old_seq, gaps
  )) || (cpl_push && !cpl_check_valid && enq_release_now);

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_wr_reg  <= {(CPL_PTR_W + 1) {1'b0}};
      cpl_rel_reg <= {(CPL_PTR_W + 1) {1'b0}};
      cpl_rd_reg  <= {(CPL_PTR_W + 1) {1'b0}};
    end else begin
      if (cpl_push) begin
        cpl_wr_reg <= cpl_wr_reg + 1'b1;
      end
      if (cpl_advance) begin
        cpl_rel_reg <= cpl_rel_reg + 1'b1;
      end
      if (cpl_take) begin
        cpl_rd_reg <= cpl_rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_push) begin
      cpl_meta_reg[cpl_wr_reg[CPL_PTR_W-1:0]] <= enq_meta;
    end
  end

  // Completion entries keep only the completion fields, the rest leave as zero
  assign cpl_in_word = {
    ibd[`TRV_IBD_LEN],
    ibd[`TRV_IBD_RID],
    ibd[`TRV_IBD_TAG],
    ibd[`TRV_IBD_TC],
    ibd[`TRV_IBD_RO],
    ibd[`TRV_IBD_IDO],
    ibd[`TRV_IBD_NS],
    ibd[`TRV_IBD_EP],
    ibd[`TRV_IBD_CLASS],
    ibd[`TRV_IBD_STATUS],
    ibd[`TRV_IBD_BYTECNT],
    ibd[`TRV_IBD_LOWADDR],
    ibd[`TRV_IBD_PD],
    ibd[`TRV_IBD_DATA]
  };

  // The RAM reads the entry that is the head in the next cycle, every cycle.
  // An entry written in the cycle it becomes the head is not in the RAM
  // output yet, so it is shown from a copy of the last word written.
  assign cpl_head_next = cpl_rd_reg[CPL_PTR_W-1:0] + {{(CPL_PTR_W - 1) {1'b0}}, cpl_take};

  trv_ram_1r1w #(
      .DEPTH (CPL_DEPTH),
      .WIDTH (CPL_W),
      .ADDR_W(CPL_PTR_W)
  ) u_cpl_ram (
      .clk    (clk),
      .wr_en  (cpl_push),
      .wr_addr(cpl_wr_reg[CPL_PTR_W-1:0]),
      .wr_data(cpl_in_word),
      .rd_en  (1'b1),
      .rd_addr(cpl_head_next),
      .rd_data(cpl_ram_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_head_new_reg <= 1'b0;
    end else begin
      cpl_head_new_reg <= cpl_push && (cpl_wr_reg[CPL_PTR_W-1:0] == cpl_head_next);
    end
  end

  always @(posedge clk) begin
    if (cpl_push) begin
      cpl_new_word_reg <= cpl_in_word;
    end
  end

  assign cpl_out_word = cpl_head_new_reg ? cpl_new_word_reg : cpl_ram_word;

  always @(*) begin
    cpl_out_desc = {`TRV_IBD_W{1'b0}};
    {cpl_out_desc[`TRV_IBD_LEN], cpl_out_desc[`TRV_IBD_RID], cpl_out_desc[`TRV_IBD_TAG],
     cpl_out_desc[`TRV_IBD_TC], cpl_out_desc[`TRV_IBD_RO], cpl_out_desc[`TRV_IBD_IDO],
     cpl_out_desc[`TRV_IBD_NS], cpl_out_desc[`TRV_IBD_EP], cpl_out_desc[`TRV_IBD_CLASS],
     cpl_out_desc[`TRV_IBD_STATUS], cpl_out_desc[`TRV_IBD_BYTECNT], cpl_out_desc[`TRV_IBD_LOWADDR],
     cpl_out_desc[`TRV_IBD_PD], cpl_out_desc[`TRV_IBD_DATA]} = cpl_out_word;
  end

  assign cpl_valid = (cpl_rd_reg != cpl_rel_reg);
  assign cpl_desc  = cpl_out_desc;

  // ==========================================================================
  // INTx queue
  // ==========================================================================
  reg  [INTX_PTR_W:0] intx_wr_reg;
  reg  [INTX_PTR_W:0] intx_rel_reg;
  reg  [INTX_PTR_W:0] intx_rd_reg;
  reg  [  META_W-1:0] intx_meta_reg    [0:INTX_DEPTH-1];
  reg  [         2:0] intx_value_reg   [0:INTX_DEPTH-1];
  wire                intx_push;
  wire                intx_check_valid;
  wire                intx_advance;
  wire                intx_out;
  wire                intx_room;

  assign intx_push = enq && in_intx;
  assign intx_room = ((intx_wr_reg - intx_rd_reg) != INTX_DEPTH[INTX_PTR_W:0]);
  assign intx_check_valid = (intx_rel_reg != intx_wr_reg);
  assign intx_advance = (intx_check_valid && release_ok(
      intx_meta_reg[intx_rel_reg[INTX_PTR_W-1:0]], old_seq, gaps
  )) || (intx_push && !intx_check_valid && enq_release_now);
  assign intx_out = (intx_rd_reg != intx_rel_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      intx_wr_reg  <= {(INTX_PTR_W + 1) {1'b0}};
      intx_rel_reg <= {(INTX_PTR_W + 1) {1'b0}};
      intx_rd_reg  <= {(INTX_PTR_W + 1) {1'b0}};
    end else begin
      if (intx_push) begin
        intx_wr_reg <= intx_wr_reg + 1'b1;
      end
      if (intx_advance) begin
        intx_rel_reg <= intx_rel_reg + 1'b1;
      end
      if (intx_out) begin
        intx_rd_reg <= intx_rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (intx_push) begin
      intx_meta_reg[intx_wr_reg[INTX_PTR_W-1:0]]  <= enq_meta;
      intx_value_reg[intx_wr_reg[INTX_PTR_W-1:0]] <= ibd[`TRV_IBD_INTX];
    end
  end

  // A message released while the port is not running changes no level
  assign intx_valid = intx_out && port_running;
  assign intx       = intx_value_reg[intx_rd_reg[INTX_PTR_W-1:0]];

  // ==========================================================================
  // Room per class
  // ==========================================================================
  // Credits and tags keep every queue but INTx from filling. The room check
  // guards the INTx queue and any neighbour that breaks those limits.
  always @(*) begin
    if (in_np) begin
      class_room = ((np_wr_reg - np_rd_reg) != NP_DEPTH[NP_PTR_W:0]);
    end else if (in_cpl) begin
      class_room = cpl_room;
    end else if (in_intx) begin
      class_room = intx_room;
    end else begin
      class_room = slot_available;
    end
  end

  assign idle = (slot_free_reg == {SLOTS{1'b1}}) && (out_valid_reg == {DESTS{1'b0}}) && !read_pend_reg
                && (np_wr_reg == np_rd_reg) && !np_out_valid_reg && (cpl_wr_reg == cpl_rd_reg)
                && (intx_wr_reg == intx_rd_reg);

  // Fields of the Requester ID beyond the stream are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, in_rid[15:`TRV_STREAM_W], in_dest[1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

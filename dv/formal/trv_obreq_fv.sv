// ============================================================================
// trv_obreq_fv.sv : formal harness for tag answers and release
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_fv #(
    parameter CPL_DEPTH = 4
) (
    input wire clk,

    input wire [`TRV_CFG_W-1:0] cfg,
    input wire                  flush,

    // Allocation
    input wire                   alloc_valid,
    input wire                   alloc_write,
    input wire                   alloc_config,
    input wire [`TRV_S_ID_W-1:0] alloc_id,
    input wire [            3:0] alloc_nblocks,
    input wire [            6:0] alloc_nbeats,
    input wire [            2:0] alloc_size,
    input wire [            5:0] alloc_offset,
    input wire [            9:0] alloc_bytes,
    input wire [            6:0] alloc_lowaddr,
    input wire                   cfg_queued,

    // Completions from the link and their release by the ordering engine
    input wire                  arrive_valid,
    input wire [`TRV_IBD_W-1:0] arrive_fields,
    input wire                  rel_offer,
    input wire [`TRV_IBD_W-1:0] rel_fields,
    input wire                  chain_valid,
    input wire [           6:0] chain_nlines,
    input wire                  chain_bad,

    // Answer consumers
    input wire rq_take,
    input wire bq_take,

    input wire watch_pick
);

  localparam TAGS = 1 << `TRV_TAG_IDX_W;
  localparam IDX_W = `TRV_TAG_IDX_W;
  localparam GEN_W = `TRV_TAG_GEN_W;
  localparam UPPER_W = `TRV_TAG_W - IDX_W;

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
  wire                  alloc_ready;
  wire [`TRV_TAG_W-1:0] alloc_tag;
  wire                  rel_valid;
  wire                  rel_ready;
  reg  [`TRV_IBD_W-1:0] rel_desc;
  wire                  rq_valid;
  wire                  rq_pop;
  wire                  bq_valid;
  wire                  bq_pop;
  wire [      TAGS-1:0] tag_pending;
  wire [TAGS*GEN_W-1:0] tag_gen;

  trv_obreq_tags u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .flush           (flush),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc_write     (alloc_write),
      .alloc_config    (alloc_config),
      .alloc_id        (alloc_id),
      .alloc_nblocks   (alloc_nblocks),
      .alloc_nbeats    (alloc_nbeats),
      .alloc_size      (alloc_size),
      .alloc_offset    (alloc_offset),
      .alloc_bytes     (alloc_bytes),
      .alloc_lowaddr   (alloc_lowaddr),
      .alloc_tag       (alloc_tag),
      .arrive_valid    (arrive_valid),
      .arrive_desc     (arrive_fields),
      .read_free       (),
      .pool_avail      (),
      .beat_budget     (),
      .write_free      (),
      .cfg_queued      (cfg_queued),
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel_desc        (rel_desc),
      .chain_valid     (chain_valid),
      .chain_pop       (),
      .chain_head      ({`TRV_CP_LINE_W{1'b0}}),
      .chain_tail      ({`TRV_CP_LINE_W{1'b0}}),
      .chain_nlines    (chain_nlines),
      .chain_bad       (chain_bad),
      .link_valid      (),
      .link_from       (),
      .link_to         (),
      .dead_free_valid (),
      .dead_free_head  (),
      .dead_free_tail  (),
      .dead_free_nlines(),
      .rq_valid        (rq_valid),
      .rq_id           (),
      .rq_resp         (),
      .rq_mode         (),
      .rq_ones         (),
      .rq_head         (),
      .rq_tail         (),
      .rq_nlines       (),
      .rq_nbeats       (),
      .rq_size         (),
      .rq_offset       (),
      .rq_pop          (rq_pop),
      .rq_next_valid   (),
      .rq_next         (),
      .bq_valid        (bq_valid),
      .bq_id           (),
      .bq_resp         (),
      .bq_pop          (bq_pop),
      .tag_pending     (tag_pending),
      .tag_gen         (tag_gen),
      .owes            (),
      .trig_cto        (),
      .ev_cpl_err      ()
  );

  // Internal state read by the properties
  wire [   TAGS-1:0] alloc_state = u_dut.alloc_reg;
  wire [   TAGS-1:0] answered_state = u_dut.answered_reg;
  wire [  IDX_W-1:0] rq_index = u_dut.rq_index;
  wire [  IDX_W-1:0] bq_index = u_dut.bq_index;
  wire               bq_config = u_dut.bq_config;
  wire               retire = u_dut.retire_found;
  wire [  IDX_W-1:0] retire_index = u_dut.retire_index;
  wire               timeout = u_dut.timeout_fire;
  wire [  IDX_W-1:0] expired_index = u_dut.expired_index;

  // ==========================================================================
  // Environment
  // ==========================================================================
  wire                  alloc_fire = alloc_valid && alloc_ready;
  wire [`TRV_TAG_W-1:0] arrival_tag = arrive_fields[`TRV_IBD_TAG];
  wire [     IDX_W-1:0] arrival_index = arrival_tag[IDX_W-1:0];
  wire [   UPPER_W-1:0] arrival_upper = arrival_tag[`TRV_TAG_W-1:IDX_W];
  wire                  arrival = arrive_valid;
  wire                  arrival_last = u_dut.arrive_last;
  wire [      TAGS-1:0] arrived_state = u_dut.arrived_reg;

  // The parser passes only completions for a pending tag of the right
  // generation, with FINAL set from the byte count and the payload bytes
  // from the lower address, and the ordering engine has room for every one
  reg  [        2:0] cpl_count_reg;
  wire [        9:0] arrival_length = arrive_fields[`TRV_IBD_LEN];
  wire [        6:0] arrival_lowaddr = arrive_fields[`TRV_IBD_LOWADDR];
  wire [       13:0] arrival_payload =
      ((arrival_length == 10'd0) ? 14'd4096 : {2'b00, arrival_length, 2'b00}) -
      {12'd0, arrival_lowaddr[1:0]};

  always @(*) begin
    if (arrival) begin
      assume (tag_pending[arrival_index]);
      assume (arrival_upper == tag_gen[arrival_index*GEN_W+:GEN_W]);
      assume (cpl_count_reg < CPL_DEPTH);
      assume (arrive_fields[`TRV_IBD_FINAL] ==
              ({1'b0, arrive_fields[`TRV_IBD_BYTECNT]} <= arrival_payload));
    end
  end

  // Completions leave the ordering engine in arrival order
  reg  [`TRV_TAG_W-1:0] cpl_tag_reg                         [0:CPL_DEPTH-1];
  wire                  rel_fire = rel_valid && rel_ready;
  wire [           2:0] cpl_slot = cpl_count_reg - rel_fire;

  assign rel_valid = rel_offer && (cpl_count_reg != 3'd0);

  always @(*) begin
    rel_desc = rel_fields;
    rel_desc[`TRV_IBD_TAG] = cpl_tag_reg[0];
  end

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_count_reg <= 3'd0;
    end else begin
      cpl_count_reg <= cpl_count_reg + arrival - rel_fire;
      if (rel_fire) begin
        for (k = 0; k < CPL_DEPTH - 1; k = k + 1) begin
          cpl_tag_reg[k] <= cpl_tag_reg[k+1];
        end
      end
      if (arrival) begin
        cpl_tag_reg[cpl_slot] <= arrival_tag;
      end
    end
  end

  // One configuration write at a time waits for its CfgWr to be queued
  reg w_due_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_due_reg <= 1'b0;
    end else if (alloc_fire && alloc_write) begin
      w_due_reg <= 1'b1;
    end else if (cfg_queued) begin
      w_due_reg <= 1'b0;
    end
  end

  always @(*) begin
    if (rst_n && w_due_reg) begin
      assume (!(alloc_valid && alloc_write));
    end
  end

  // Answers are taken only when offered
  assign rq_pop = rq_take && rq_valid;
  assign bq_pop = bq_take && bq_valid;

  // ==========================================================================
  // Watched allocation
  // ==========================================================================
  reg watch_reg;
  reg [IDX_W-1:0] watch_index_reg;
  reg watch_read_reg;
  reg [1:0] answers_reg;
  reg [2:0] pending_reg;
  reg flushed_reg;
  reg answered_prev_reg;
  reg cause_prev_reg;
  reg dead_reg;
  reg watch_w_due_reg;

  wire watch_start = watch_pick && !watch_reg && alloc_fire;
  wire [IDX_W-1:0] alloc_index = alloc_tag[IDX_W-1:0];
  wire rel_index_hit = rel_fire && (cpl_tag_reg[0][IDX_W-1:0] == watch_index_reg);
  wire arrival_hit = arrival && (arrival_index == watch_index_reg);
  wire delivered = (rq_pop && (rq_index == watch_index_reg) && watch_read_reg)
                   || (bq_pop && bq_config && (bq_index == watch_index_reg) && !watch_read_reg);
  wire retired = retire && (retire_index == watch_index_reg);
  wire cause = flush || (timeout && (expired_index == watch_index_reg)) || rel_index_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= 1'b0;
    end else if (watch_start) begin
      watch_reg         <= 1'b1;
      watch_index_reg   <= alloc_index;
      watch_read_reg    <= !alloc_write;
      answers_reg       <= 2'd0;
      pending_reg       <= 3'd0;
      flushed_reg       <= 1'b0;
      answered_prev_reg <= 1'b0;
      cause_prev_reg    <= 1'b0;
      dead_reg          <= 1'b0;
      watch_w_due_reg   <= alloc_write;
    end else if (watch_reg) begin
      if (cfg_queued) begin
        watch_w_due_reg <= 1'b0;
      end
      dead_reg <= dead_reg || (flush && (pending_reg != 3'd0));
      if (retired) begin
        watch_reg <= 1'b0;
      end
      answers_reg       <= answers_reg + delivered;
      pending_reg       <= pending_reg + arrival_hit - rel_index_hit;
      flushed_reg       <= flush && !answered_state[watch_index_reg];
      answered_prev_reg <= answered_state[watch_index_reg];
      cause_prev_reg    <= cause;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && watch_reg) begin
      // Answered once, freed once answered and nothing more is due
      if (delivered) begin
        assert (answers_reg == 2'd0);
      end
      if (retired) begin
        assert (answers_reg == 2'd1);
        assert (pending_reg == 3'd0);
      end

      // The answer comes from a release, a timeout or the flush
      if (answered_state[watch_index_reg] && !answered_prev_reg) begin
        assert (cause_prev_reg);
      end

      // The flush answers at once
      if (flushed_reg) begin
        assert (answered_state[watch_index_reg]);
      end

      // No write answer before its W beat
      if (delivered) begin
        assert (!watch_w_due_reg);
      end

      // The tag stays allocated while it is watched
      assert (alloc_state[watch_index_reg]);
    end
  end

  // The last completion wins over a timeout in its cycle and stops the
  // timer, and it stays due until its release answers the tag
  always @(posedge clk) begin
    if (rst_n && timeout) begin
      assert (!arrived_state[expired_index]);
      assert (!(arrival && arrival_last && (arrival_index == expired_index)));
    end
  end

  // The timeout on trig_cto is the one the tag table applies
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_dut.tag_timeout == (timeout ? u_dut.expired_pick_reg : {TAGS{1'b0}}));
    end
  end

  // A configuration write never times out before its CfgWr is queued
  always @(posedge clk) begin
    if (rst_n && timeout) begin
      assert (!(w_due_reg && (u_dut.w_due_index_reg == expired_index)));
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================
  // Each allocation with its answer not yet taken sits exactly once in its
  // order queue, and the completions held by the ordering engine are exactly
  // those the tag table counts, all of the live generation.
  wire [ TAGS-1:0] issued_state = u_dut.issued_reg;
  wire [IDX_W-1:0] read_rd = u_dut.u_read_order.rd_ptr_reg;
  wire [IDX_W-1:0] read_wr = u_dut.u_read_order.wr_ptr_reg;
  wire [  IDX_W:0] read_count = u_dut.u_read_order.count_reg;
  wire [IDX_W-1:0] write_rd = u_dut.u_write_order.rd_ptr_reg;
  wire [IDX_W-1:0] write_wr = u_dut.u_write_order.wr_ptr_reg;
  wire [  IDX_W:0] write_count = u_dut.u_write_order.count_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (read_count <= TAGS);
      assert (write_count <= TAGS);
      assert (read_wr == read_rd + read_count[IDX_W-1:0]);
      assert (write_wr == write_rd + write_count[IDX_W-1:0]);
      assert (cpl_count_reg <= CPL_DEPTH);
      assert (w_due_reg == u_dut.w_due_reg);
      if (u_dut.expired_found_reg) begin
        assert (u_dut.expired_remain_reg == u_dut.remain_reg[u_dut.expired_index_reg]);
        assert (u_dut.expired_next_addr_reg == u_dut.next_addr_reg[u_dut.expired_index_reg]);
        assert (u_dut.expired_pick_reg == (1 << u_dut.expired_index_reg));
      end else begin
        assert (u_dut.expired_pick_reg == {TAGS{1'b0}});
      end
      if (w_due_reg) begin
        assert (u_dut.age_reg[u_dut.w_due_index_reg] == 3'd0);
        assert (!u_dut.cool_reg[u_dut.w_due_index_reg]);
      end
      if (watch_reg && watch_w_due_reg) begin
        assert (w_due_reg && (u_dut.w_due_index_reg == watch_index_reg) && !watch_read_reg);
      end
      assert (u_dut.bq_valid == (u_dut.bq_has && u_dut.answered_reg[u_dut.bq_index] &&
                                 !(u_dut.w_due_reg && (u_dut.w_due_index_reg == u_dut.bq_index))));
      if (write_count != 0) begin
        assert (u_dut.w_due_index_reg == u_dut.u_write_order.mem[write_wr-1'b1]);
      end
    end
  end

  // Each queued write records the write queued after it
  integer link;

  always @(posedge clk) begin
    if (rst_n) begin
      for (link = 0; link < TAGS; link = link + 1) begin
        if (({1'b0, link[IDX_W-1:0] - write_rd} + 1) < write_count) begin
          assert (u_dut.bq_behind_reg[u_dut.u_write_order.mem[link]] ==
                  u_dut.u_write_order.mem[link[IDX_W-1:0]+1'b1]);
        end
      end
    end
  end

  // Each queued read records the read queued after it, and the read behind
  // the head and the last read queued are kept beside the queue
  integer read_link;

  always @(posedge clk) begin
    if (rst_n) begin
      for (read_link = 0; read_link < TAGS; read_link = read_link + 1) begin
        if (({1'b0, read_link[IDX_W-1:0] - read_rd} + 1) < read_count) begin
          assert (u_dut.rq_behind_reg[u_dut.u_read_order.mem[read_link]] ==
                  u_dut.u_read_order.mem[read_link[IDX_W-1:0]+1'b1]);
        end
      end
      if (read_count != 0) begin
        assert (u_dut.rq_last_reg == u_dut.u_read_order.mem[read_wr-1'b1]);
      end
      if (read_count > 1) begin
        assert (u_dut.rq_second_reg == u_dut.u_read_order.mem[read_rd+1'b1]);
        assert (u_dut.rq_next_valid == answered_state[u_dut.rq_second_reg]);
      end
    end
  end

  genvar tag;
  genvar slot;
  generate
    for (slot = 0; slot < CPL_DEPTH; slot = slot + 1) begin : g_held
      wire [  IDX_W-1:0] index = cpl_tag_reg[slot][IDX_W-1:0];
      wire [UPPER_W-1:0] upper = cpl_tag_reg[slot][`TRV_TAG_W-1:IDX_W];

      always @(posedge clk) begin
        if (rst_n && (slot < cpl_count_reg)) begin
          assert (alloc_state[index]);
          assert (upper == tag_gen[index*GEN_W+:GEN_W]);
        end
      end
    end

    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_lemma
      wire          write = u_dut.write_reg[tag];
      wire          owed = alloc_state[tag] && !issued_state[tag];
      reg     [2:0] read_entries;
      reg     [2:0] write_entries;
      reg     [3:0] held;
      integer       j;

      always @(*) begin
        read_entries  = 3'd0;
        write_entries = 3'd0;
        held          = 4'd0;
        for (j = 0; j < TAGS; j = j + 1) begin
          if (({1'b0, j[IDX_W-1:0] - read_rd} < read_count) && (u_dut.u_read_order.mem[j] == tag)) begin
            read_entries = read_entries + 3'd1;
          end
          if (({1'b0, j[IDX_W-1:0] - write_rd} < write_count) && (u_dut.u_write_order.mem[j] == tag)) begin
            write_entries = write_entries + 3'd1;
          end
        end
        for (j = 0; j < CPL_DEPTH; j = j + 1) begin
          if ((j < cpl_count_reg) && (cpl_tag_reg[j][IDX_W-1:0] == tag)) begin
            held = held + 4'd1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert (read_entries == ((owed && !write) ? 3'd1 : 3'd0));
          assert (write_entries == ((owed && write) ? 3'd1 : 3'd0));
          assert (u_dut.queued_reg[tag] == held);
          if (alloc_state[tag] && arrived_state[tag] && !answered_state[tag]) begin
            assert (held != 4'd0);
            assert (!tag_pending[tag]);
          end
          if (alloc_state[tag] && issued_state[tag]) begin
            assert (answered_state[tag]);
          end
        end
      end
    end
  endgenerate

  // The watched allocation as the tag table holds it
  always @(posedge clk) begin
    if (rst_n && watch_reg) begin
      assert (answers_reg == {1'b0, issued_state[watch_index_reg]});
      assert (pending_reg == u_dut.queued_reg[watch_index_reg][2:0]);
      assert (watch_read_reg == !u_dut.write_reg[watch_index_reg]);
      assert (!flushed_reg || alloc_state[watch_index_reg]);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  reg [TAGS-1:0] expired_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expired_seen_reg <= {TAGS{1'b0}};
    end else if (timeout) begin
      expired_seen_reg[expired_index] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Every tag of the port allocated at once
      cover (alloc_state == {TAGS{1'b1}});

      // Flush while a completion of the watched tag is queued
      cover (watch_reg && flush && (pending_reg != 3'd0));

      // Retirement of that tag after its dead completion
      cover (watch_reg && retired && dead_reg);

      // A timeout answer for the watched tag
      cover (watch_reg && timeout && (expired_index == watch_index_reg));

      // A tag allocated again after its timeout and cooling period
      cover (alloc_fire && expired_seen_reg[alloc_index]);
    end
  end

endmodule

// ============================================================================
// trv_obreq_tags.v : per-port tag table, timers and answer queues
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_tags (
    input wire                  clk,
    input wire                  rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Shared bundles, only some fields are used here
    input wire [`TRV_CFG_W-1:0] cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire                  flush,

    // Tag allocation
    input  wire                   alloc_valid,
    output wire                   alloc_ready,
    input  wire                   alloc_write,
    input  wire                   alloc_config,
    input  wire [`TRV_S_ID_W-1:0] alloc_id,
    input  wire [            3:0] alloc_nblocks,
    input  wire [            6:0] alloc_nbeats,
    input  wire [            2:0] alloc_size,
    input  wire [            5:0] alloc_offset,
    input  wire [            9:0] alloc_bytes,
    input  wire [            6:0] alloc_lowaddr,
    output wire [ `TRV_TAG_W-1:0] alloc_tag,

    // Room for a read, seen by the read side queue
    output wire       read_free,
    output wire [6:0] pool_avail,
    output wire [6:0] beat_budget,

    // Free tag for a configuration write, and its CfgWr queued
    output wire write_free,
    input  wire cfg_queued,

    // Completion arrival
    input wire                  arrive_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`TRV_IBD_W-1:0] arrive_desc,
    // verilator lint_on UNUSEDSIGNAL

    // Completion release
    input  wire                  rel_valid,
    output wire                  rel_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`TRV_IBD_W-1:0] rel_desc,
    // verilator lint_on UNUSEDSIGNAL

    // Pool chains
    input  wire                      chain_valid,
    output wire                      chain_pop,
    input  wire [`TRV_CP_LINE_W-1:0] chain_head,
    input  wire [`TRV_CP_LINE_W-1:0] chain_tail,
    input  wire [               6:0] chain_nlines,
    input  wire                      chain_bad,
    output wire                      link_valid,
    output wire [`TRV_CP_LINE_W-1:0] link_from,
    output wire [`TRV_CP_LINE_W-1:0] link_to,
    output wire                      dead_free_valid,
    output wire [`TRV_CP_LINE_W-1:0] dead_free_head,
    output wire [`TRV_CP_LINE_W-1:0] dead_free_tail,
    output wire [               6:0] dead_free_nlines,

    // Read answer at the head of the port
    output wire                      rq_valid,
    output wire [   `TRV_S_ID_W-1:0] rq_id,
    output wire [               1:0] rq_resp,
    output wire [`TRV_OB_MODE_W-1:0] rq_mode,
    output wire                      rq_ones,
    output wire [`TRV_CP_LINE_W-1:0] rq_head,
    output wire [`TRV_CP_LINE_W-1:0] rq_tail,
    output wire [               6:0] rq_nlines,
    output wire [               6:0] rq_nbeats,
    output wire [               2:0] rq_size,
    output wire [               5:0] rq_offset,
    input  wire                      rq_pop,

    // Read answer queued behind the head
    output wire                      rq_next_valid,
    output wire [  `TRV_OB_RQ_W-1:0] rq_next,

    // Configuration write answer at the head of the port
    output wire                   bq_valid,
    output wire [`TRV_S_ID_W-1:0] bq_id,
    output wire [            1:0] bq_resp,
    input  wire                   bq_pop,

    // Expected completions, events
    output wire [               (1<<`TRV_TAG_IDX_W)-1:0] tag_pending,
    output wire [(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,
    output wire                                          owes,
    output wire                                          trig_cto,
    output wire                                          ev_cpl_err
);

  localparam TAGS = 1 << `TRV_TAG_IDX_W;
  localparam IDX_W = `TRV_TAG_IDX_W;
  localparam GEN_W = `TRV_TAG_GEN_W;
  localparam LINE_W = `TRV_CP_LINE_W;
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_EXPIRED = 3'd5;
  localparam [AGE_W-1:0] AGE_LAST_TICK = 3'd4;
  localparam [6:0] POOL_LINES = `TRV_CP_LINES;
  localparam [6:0] BEAT_BUDGET = `TRV_R_BEAT_BUDGET;
  localparam COUNT_W = IDX_W + 1;
  localparam BYTES_W = 10;
  localparam [COUNT_W-1:0] ONE_ENTRY = 1;
  localparam [COUNT_W-1:0] TWO_ENTRIES = 2;

  // ==========================================================================
  // Tag table
  // ==========================================================================
  // Control state
  reg  [          TAGS-1:0] alloc_reg;
  reg  [          TAGS-1:0] answered_reg;
  reg  [          TAGS-1:0] arrived_reg;
  reg  [          TAGS-1:0] ended_error_reg;
  reg  [          TAGS-1:0] issued_reg;
  reg  [          TAGS-1:0] cool_reg;
  reg  [          TAGS-1:0] error_reg;
  reg  [               3:0] queued_reg      [0:TAGS-1];
  reg  [         AGE_W-1:0] age_reg         [0:TAGS-1];
  reg  [         GEN_W-1:0] gen_reg         [0:TAGS-1];
  reg  [               6:0] nlines_reg      [0:TAGS-1];

  // Request and answer fields
  reg  [   `TRV_S_ID_W-1:0] id_reg          [0:TAGS-1];
  reg                       write_reg       [0:TAGS-1];
  reg                       config_reg      [0:TAGS-1];
  reg  [               3:0] nblocks_reg     [0:TAGS-1];
  reg  [               6:0] nbeats_reg      [0:TAGS-1];
  reg  [               2:0] size_reg        [0:TAGS-1];
  reg  [               5:0] offset_reg      [0:TAGS-1];
  reg  [               1:0] resp_reg        [0:TAGS-1];
  reg  [`TRV_OB_MODE_W-1:0] mode_reg        [0:TAGS-1];
  reg                       ones_reg        [0:TAGS-1];
  reg  [        LINE_W-1:0] head_reg        [0:TAGS-1];
  reg  [        LINE_W-1:0] tail_reg        [0:TAGS-1];
  reg  [       BYTES_W-1:0] remain_reg      [0:TAGS-1];
  reg  [               6:0] next_addr_reg   [0:TAGS-1];

  // Port resources
  reg  [               6:0] pool_avail_reg;
  reg  [               6:0] budget_reg;
  reg  [              31:0] tick_count_reg;

  wire                      err_mode;
  wire [              31:0] tick_period;
  wire                      tick;

  assign err_mode    = cfg[`TRV_CFG_ERR_MODE];
  assign tick_period = cfg[`TRV_CFG_CPL_TIMEOUT] >> 2;
  assign tick        = (tick_count_reg + 32'd1 >= tick_period);

  // ==========================================================================
  // Allocation
  // ==========================================================================
  reg     [IDX_W-1:0] free_index;
  reg                 free_found;
  wire                alloc_fire;
  wire                rq_in_ready;
  wire                bq_in_ready;
  wire                queue_ready;
  integer             tag;

  always @* begin
    free_found = 1'b0;
    free_index = {IDX_W{1'b0}};
    for (tag = TAGS - 1; tag >= 0; tag = tag - 1) begin
      if (!alloc_reg[tag]) begin
        free_found = 1'b1;
        free_index = tag[IDX_W-1:0];
      end
    end
  end

  assign queue_ready = alloc_write ? bq_in_ready : rq_in_ready;
  assign alloc_ready = free_found && queue_ready &&
      (pool_avail_reg >= {3'd0, alloc_nblocks}) && (budget_reg >= alloc_nbeats);
  assign alloc_fire = alloc_valid && alloc_ready;
  assign alloc_tag = {gen_reg[free_index] + 1'b1, free_index};

  assign read_free = free_found && rq_in_ready;
  assign write_free = free_found && bq_in_ready;
  assign pool_avail = pool_avail_reg;
  assign beat_budget = budget_reg;

  // ==========================================================================
  // Release
  // ==========================================================================
  wire [`TRV_TAG_W-1:0] rel_tag;
  wire [     IDX_W-1:0] rel_index;
  wire [     GEN_W-1:0] rel_gen;
  wire                  rel_data;
  wire                  rel_fire;
  reg  [      TAGS-1:0] tag_last;
  reg  [      TAGS-1:0] rel_hot;
  reg  [      TAGS-1:0] rel_counted;
  reg  [      TAGS-1:0] rel_update;
  reg  [     GEN_W-1:0] rel_entry_gen;
  reg                   rel_entry_alloc;
  reg                   rel_entry_answered;
  reg                   rel_entry_last;
  reg                   rel_entry_ended_error;
  reg                   rel_entry_error;
  reg                   rel_entry_config;
  reg                   rel_entry_write;
  reg  [           3:0] rel_entry_nblocks;
  reg  [           6:0] rel_entry_nlines;
  reg  [    LINE_W-1:0] rel_entry_head;
  reg  [    LINE_W-1:0] rel_entry_tail;
  wire                  rel_known;
  wire                  rel_live;
  wire                  rel_error;
  wire                  rel_last;
  wire [           6:0] rel_nlines;
  wire                  rel_short;
  wire [    LINE_W-1:0] rel_head;
  wire [    LINE_W-1:0] rel_tail;

  assign rel_tag   = rel_desc[`TRV_IBD_TAG];
  assign rel_index = rel_tag[IDX_W-1:0];
  assign rel_gen   = rel_tag[`TRV_TAG_W-1:IDX_W];
  assign rel_data  = rel_desc[`TRV_IBD_DATA];
  assign rel_ready = !rel_data || chain_valid;
  assign rel_fire  = rel_valid && rel_ready;

  // Entry of the released tag, through the index decode and an AND-OR
  always @* begin
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      tag_last[tag] = arrived_reg[tag] && (queued_reg[tag] == 4'd1);
    end
    rel_entry_gen         = {GEN_W{1'b0}};
    rel_entry_alloc       = 1'b0;
    rel_entry_answered    = 1'b0;
    rel_entry_last        = 1'b0;
    rel_entry_ended_error = 1'b0;
    rel_entry_error       = 1'b0;
    rel_entry_config      = 1'b0;
    rel_entry_write       = 1'b0;
    rel_entry_nblocks     = 4'd0;
    rel_entry_nlines      = 7'd0;
    rel_entry_head        = {LINE_W{1'b0}};
    rel_entry_tail        = {LINE_W{1'b0}};
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      rel_hot[tag]          = (rel_index == tag[IDX_W-1:0]);
      rel_entry_gen         = rel_entry_gen | ({GEN_W{rel_hot[tag]}} & gen_reg[tag]);
      rel_entry_alloc       = rel_entry_alloc | (rel_hot[tag] && alloc_reg[tag]);
      rel_entry_answered    = rel_entry_answered | (rel_hot[tag] && answered_reg[tag]);
      rel_entry_last        = rel_entry_last | (rel_hot[tag] && tag_last[tag]);
      rel_entry_ended_error = rel_entry_ended_error | (rel_hot[tag] && ended_error_reg[tag]);
      rel_entry_error       = rel_entry_error | (rel_hot[tag] && error_reg[tag]);
      rel_entry_config      = rel_entry_config | (rel_hot[tag] && config_reg[tag]);
      rel_entry_write       = rel_entry_write | (rel_hot[tag] && write_reg[tag]);
      rel_entry_nblocks     = rel_entry_nblocks | ({4{rel_hot[tag]}} & nblocks_reg[tag]);
      rel_entry_nlines      = rel_entry_nlines | ({7{rel_hot[tag]}} & nlines_reg[tag]);
      rel_entry_head        = rel_entry_head | ({LINE_W{rel_hot[tag]}} & head_reg[tag]);
      rel_entry_tail        = rel_entry_tail | ({LINE_W{rel_hot[tag]}} & tail_reg[tag]);
    end
  end

  assign rel_known = rel_entry_alloc && (rel_entry_gen == rel_gen);
  assign rel_live  = rel_known && !rel_entry_answered;

  // Each tag also matches the generation itself, so that its update waits
  // for the decode only, not for the picked fields
  always @* begin
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      rel_counted[tag] = rel_fire && rel_hot[tag] && alloc_reg[tag] && (gen_reg[tag] == rel_gen);
      rel_update[tag]  = rel_counted[tag] && !answered_reg[tag];
    end
  end

  // Completions leave in arrival order and none arrives after the one that
  // ended the read, so the last release of an ended tag is that completion.
  // Poisoned or lost data only marks the read for the answer.
  assign rel_last = rel_entry_last;
  assign rel_error = (rel_last && rel_entry_ended_error) || rel_desc[`TRV_IBD_EP] ||
      (rel_data && chain_bad) || rel_entry_error;
  assign rel_nlines = rel_entry_nlines + (rel_data ? chain_nlines : 7'd0);
  assign rel_short = (rel_nlines != {3'd0, rel_entry_nblocks});

  // The line list of the tag is written at every update, from values picked
  // once, so that rel_data drives few gates on its way to chain_pop
  assign rel_head = (rel_data && (rel_entry_nlines == 7'd0)) ? chain_head : rel_entry_head;
  assign rel_tail = rel_data ? chain_tail : rel_entry_tail;

  assign chain_pop = rel_fire && rel_data;

  // The pool link, the return of a dead chain and the error event leave one
  // cycle after the release, from flops, because the tag state that decides
  // them is picked by the release index. The R channel reads the lines of a
  // tag two cycles after its last release at the earliest, so it never meets
  // a next pointer still to be written.
  reg              link_valid_reg;
  reg [LINE_W-1:0] link_from_reg;
  reg [LINE_W-1:0] link_to_reg;
  reg              dead_free_valid_reg;
  reg [LINE_W-1:0] dead_free_head_reg;
  reg [LINE_W-1:0] dead_free_tail_reg;
  reg [       6:0] dead_free_nlines_reg;
  reg              ev_cpl_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_valid_reg      <= 1'b0;
      dead_free_valid_reg <= 1'b0;
      ev_cpl_err_reg      <= 1'b0;
    end else begin
      link_valid_reg      <= rel_fire && rel_live && rel_data && (rel_entry_nlines != 7'd0);
      dead_free_valid_reg <= rel_fire && !rel_live && rel_data && (chain_nlines != 7'd0);
      ev_cpl_err_reg      <= rel_fire && rel_live && rel_last && rel_entry_ended_error;
    end
  end

  always @(posedge clk) begin
    link_from_reg        <= rel_entry_tail;
    link_to_reg          <= chain_head;
    dead_free_head_reg   <= chain_head;
    dead_free_tail_reg   <= chain_tail;
    dead_free_nlines_reg <= chain_nlines;
  end

  assign link_valid       = link_valid_reg;
  assign link_from        = link_from_reg;
  assign link_to          = link_to_reg;
  assign dead_free_valid  = dead_free_valid_reg;
  assign dead_free_head   = dead_free_head_reg;
  assign dead_free_tail   = dead_free_tail_reg;
  assign dead_free_nlines = dead_free_nlines_reg;
  assign ev_cpl_err       = ev_cpl_err_reg;

  // ==========================================================================
  // Arrival
  // ==========================================================================
  // A completion arrives in the cycle after its eop beat is accepted, and only
  // for a tag that is still expected. A status other than SC, a byte count or
  // lower address that does not continue the read, or the last bytes (FINAL,
  // from trv_tlrx) end the read there.
  // verilator lint_off UNUSEDSIGNAL
  // The receive unit has matched the generation. The bytes owed and the next
  // address wrap at their width, so only the low bits of the length reach them.
  wire [`TRV_TAG_W-1:0] arrive_tag;
  wire [           9:0] arrive_length;
  wire [           2:0] arrive_part;
  // verilator lint_on UNUSEDSIGNAL
  wire [     IDX_W-1:0] arrive_index;
  reg  [      TAGS-1:0] arrive_hot;
  reg  [   BYTES_W-1:0] arrive_entry_remain;
  reg  [           6:0] arrive_entry_next_addr;
  wire                  arrive_status_error;
  wire                  arrive_mismatch;
  wire                  arrive_last;
  wire [   BYTES_W-3:0] arrive_whole;
  wire [   BYTES_W-1:0] arrive_remain;
  wire [           6:0] arrive_next_addr;

  assign arrive_tag   = arrive_desc[`TRV_IBD_TAG];
  assign arrive_index = arrive_tag[IDX_W-1:0];

  // Entry of the arriving tag
  // It is read through the index decode and an AND-OR, not a mux on the
  // index bits, so that the index and arrive_valid drive few gates besides
  // those of trig_cto.
  always @* begin
    arrive_entry_remain    = {BYTES_W{1'b0}};
    arrive_entry_next_addr = 7'd0;
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      arrive_hot[tag] = arrive_valid && (arrive_index == tag[IDX_W-1:0]);
      arrive_entry_remain = arrive_entry_remain | ({BYTES_W{arrive_hot[tag]}} & remain_reg[tag]);
      arrive_entry_next_addr = arrive_entry_next_addr | ({7{arrive_hot[tag]}} & next_addr_reg[tag]);
    end
  end

  assign arrive_status_error = (arrive_desc[`TRV_IBD_STATUS] != `TRV_CPL_SC);
  assign arrive_mismatch = !arrive_status_error &&
      ((arrive_desc[`TRV_IBD_BYTECNT] != {3'd0, arrive_entry_remain}) ||
       (arrive_desc[`TRV_IBD_LOWADDR] != arrive_entry_next_addr));
  assign arrive_last = arrive_status_error || arrive_mismatch || arrive_desc[`TRV_IBD_FINAL];

  // Bytes owed and next address after a completion that continues the read.
  // Its lower address is then the one expected, so the update is taken from
  // the entry and the length, and the lower address and byte count inputs
  // drive only the compares.
  assign arrive_length = arrive_desc[`TRV_IBD_LEN];
  assign arrive_part = {1'b0, arrive_entry_remain[1:0]} + {1'b0, arrive_entry_next_addr[1:0]};
  assign arrive_whole = arrive_entry_remain[BYTES_W-1:2] - arrive_length[BYTES_W-3:0] +
      {{(BYTES_W - 3) {1'b0}}, arrive_part[2]};
  assign arrive_remain = {arrive_whole, arrive_part[1:0]};
  assign arrive_next_addr = arrive_entry_next_addr + {arrive_length[4:0], 2'b00} -
      {5'd0, arrive_entry_next_addr[1:0]};

  // ==========================================================================
  // Completion timer
  // ==========================================================================
  reg  [   TAGS-1:0] tag_open;
  reg  [   TAGS-1:0] tag_expired;
  reg  [   TAGS-1:0] tag_waiting;
  reg  [   TAGS-1:0] tag_due;
  reg  [   TAGS-1:0] first_waiting;
  reg  [   TAGS-1:0] first_due;
  reg                waiting_seen;
  reg                due_seen;
  reg  [   TAGS-1:0] search_pick;
  reg  [  IDX_W-1:0] search_index;
  reg                search_found;
  reg  [BYTES_W-1:0] search_remain;
  reg  [        6:0] search_next_addr;
  reg  [   TAGS-1:0] expired_pick_reg;
  reg  [  IDX_W-1:0] expired_index_reg;
  reg                expired_found_reg;
  reg  [BYTES_W-1:0] expired_remain_reg;
  reg  [        6:0] expired_next_addr_reg;
  wire [  IDX_W-1:0] expired_index;
  wire               expired_still;
  wire               expired_ends;
  wire               arrive_expired;
  wire               timeout_fire;
  reg  [   TAGS-1:0] tag_timeout;

  // Search
  // The search looks one cycle ahead and is registered, so the timeout
  // trigger leaves the unit a few gates after the arrival input. A tag that
  // expires at this tick is taken in, and the tag tried now is left out. The
  // lowest tag is found both without the tick (waiting) and with it (due),
  // so that the tick, which comes from the timeout register, only chooses
  // between the two.
  always @* begin
    waiting_seen = 1'b0;
    due_seen     = 1'b0;
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      tag_open[tag] = alloc_reg[tag] && !answered_reg[tag] && !arrived_reg[tag];
      tag_expired[tag] = tag_open[tag] && (age_reg[tag] == AGE_EXPIRED);
      tag_waiting[tag] = tag_expired[tag] && !expired_pick_reg[tag];
      tag_due[tag]       = tag_open[tag] && !expired_pick_reg[tag] &&
          ((age_reg[tag] == AGE_EXPIRED) || (age_reg[tag] == AGE_LAST_TICK));
      first_waiting[tag] = tag_waiting[tag] && !waiting_seen;
      first_due[tag] = tag_due[tag] && !due_seen;
      waiting_seen = waiting_seen || tag_waiting[tag];
      due_seen = due_seen || tag_due[tag];
    end
  end

  always @* begin
    search_pick      = tick ? first_due : first_waiting;
    search_found     = tick ? due_seen : waiting_seen;
    search_index     = {IDX_W{1'b0}};
    search_remain    = {BYTES_W{1'b0}};
    search_next_addr = 7'd0;
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      search_index     = search_index | ({IDX_W{search_pick[tag]}} & tag[IDX_W-1:0]);
      search_remain    = search_remain | ({BYTES_W{search_pick[tag]}} & remain_reg[tag]);
      search_next_addr = search_next_addr | ({7{search_pick[tag]}} & next_addr_reg[tag]);
    end
  end

  // The pick is kept one-hot as well, to check it again cheaply
  always @(posedge clk) begin
    if (!rst_n) begin
      expired_found_reg <= 1'b0;
      expired_index_reg <= {IDX_W{1'b0}};
      expired_pick_reg  <= {TAGS{1'b0}};
    end else begin
      expired_found_reg <= search_found;
      expired_index_reg <= search_index;
      expired_pick_reg  <= search_pick;
    end
  end

  // Bytes owed by the pick, copied as they stand after this cycle's
  // arrival, so that an arrival in the firing cycle is tested against flops
  // only. No allocation can reach a picked tag.
  always @(posedge clk) begin
    if ((arrive_hot & search_pick) != {TAGS{1'b0}}) begin
      expired_remain_reg    <= arrive_remain;
      expired_next_addr_reg <= arrive_next_addr;
    end else begin
      expired_remain_reg    <= search_remain;
      expired_next_addr_reg <= search_next_addr;
    end
  end

  // Firing
  // The registered tag is checked again, because a completion or an answer
  // may have reached it in the cycle the search was registered
  assign expired_index = expired_index_reg;
  assign expired_still = ((expired_pick_reg & tag_expired) != {TAGS{1'b0}});

  // End test of an arrival at the pick, the one of arrive_last on the copies
  assign expired_ends = arrive_status_error || arrive_desc[`TRV_IBD_FINAL] ||
      (arrive_desc[`TRV_IBD_BYTECNT] != {3'd0, expired_remain_reg}) ||
      (arrive_desc[`TRV_IBD_LOWADDR] != expired_next_addr_reg);
  assign arrive_expired = arrive_valid && (arrive_index == expired_index_reg);

  // The last completion arriving for the tag in this cycle wins
  assign timeout_fire = expired_found_reg && expired_still && !flush &&
      !(arrive_expired && expired_ends);
  assign trig_cto = timeout_fire;

  // The tag table takes the timeout from its own end test, not from the
  // copies, so that trig_cto drives the port alone. Only answered_reg and
  // cool_reg need the exact outcome. The age and the answer of the pick are
  // written whenever it has expired, even when a completion wins, because
  // the age of an arrived tag is never used and every answer writes resp_reg.
  always @* begin
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      tag_timeout[tag] = expired_pick_reg[tag] && tag_expired[tag] && !flush &&
          !(arrive_hot[tag] && arrive_last);
    end
  end

  // ==========================================================================
  // Answer queues
  // ==========================================================================
  wire [  IDX_W-1:0] rq_index;
  wire               rq_has;
  wire [COUNT_W-1:0] rq_count;
  wire               bq_has;
  wire [COUNT_W-1:0] bq_count;
  wire [  IDX_W-1:0] bq_index;
  // verilator lint_off UNUSEDSIGNAL
  // Every write answer here is a configuration write, as the bound tag
  // answer checker expects to be told
  wire               bq_config;
  // verilator lint_on UNUSEDSIGNAL

  assign bq_config = 1'b1;

  trv_fifo #(
      .WIDTH  (IDX_W),
      .DEPTH  (TAGS),
      .ADDR_W (IDX_W),
      .COUNT_W(COUNT_W)
  ) u_read_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_fire && !alloc_write),
      .in_ready (rq_in_ready),
      .in_data  (free_index),
      .out_valid(rq_has),
      .out_ready(rq_pop),
      .out_data (rq_index),
      .count    (rq_count)
  );

  trv_fifo #(
      .WIDTH  (IDX_W),
      .DEPTH  (TAGS),
      .ADDR_W (IDX_W),
      .COUNT_W(COUNT_W)
  ) u_write_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_fire && alloc_write),
      .in_ready (bq_in_ready),
      .in_data  (free_index),
      .out_valid(bq_has),
      .out_ready(bq_pop),
      .out_data (bq_index),
      .count    (bq_count)
  );

  assign rq_valid  = rq_has && answered_reg[rq_index];
  assign rq_id     = id_reg[rq_index];
  assign rq_resp   = resp_reg[rq_index];
  assign rq_mode   = mode_reg[rq_index];
  assign rq_ones   = ones_reg[rq_index];
  assign rq_head   = head_reg[rq_index];
  assign rq_tail   = tail_reg[rq_index];
  assign rq_nlines = nlines_reg[rq_index];
  assign rq_nbeats = nbeats_reg[rq_index];
  assign rq_size   = size_reg[rq_index];
  assign rq_offset = offset_reg[rq_index];

  // The read behind the head is kept in rq_second_reg, so that the R stage
  // can load it in the cycle that pops the head. As for writes, every read
  // tag records the read queued after it, and rq_last_reg holds the last
  // read queued.
  reg  [IDX_W-1:0] rq_behind_reg   [0:TAGS-1];
  reg  [IDX_W-1:0] rq_last_reg;
  reg  [IDX_W-1:0] rq_second_reg;
  wire             rq_push;
  wire             rq_second_push;

  assign rq_push = alloc_fire && !alloc_write;

  always @(posedge clk) begin
    rq_behind_reg[rq_last_reg] <= free_index;
  end

  // A push becomes the second entry when exactly one entry stays ahead of it
  assign rq_second_push = rq_push && (rq_count == (rq_pop ? TWO_ENTRIES : ONE_ENTRY));

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_last_reg   <= {IDX_W{1'b0}};
      rq_second_reg <= {IDX_W{1'b0}};
    end else begin
      if (rq_push) begin
        rq_last_reg <= free_index;
      end
      if (rq_second_push) begin
        rq_second_reg <= free_index;
      end else if (rq_pop) begin
        rq_second_reg <= rq_behind_reg[rq_second_reg];
      end
    end
  end

  assign rq_next_valid = (rq_count > ONE_ENTRY) && answered_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_ID]     = id_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_RESP]   = resp_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_MODE]   = mode_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_ONES]   = ones_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_HEAD]   = head_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_TAIL]   = tail_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_NLINES] = nlines_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_NBEATS] = nbeats_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_SIZE]   = size_reg[rq_second_reg];
  assign rq_next[`TRV_OB_RQ_OFFSET] = offset_reg[rq_second_reg];

  // A configuration write takes its tag a cycle or more before its CfgWr
  // is queued, and before its W beat when it comes from the decoder. Until
  // the CfgWr is queued its timer is held at zero and its answer, which only
  // the flush can decide by then, is kept at the head of the B order, because
  // AXI allows no B before the last W handshake. Only one write of the port
  // can be waiting at a time.
  reg             w_due_reg;
  reg [IDX_W-1:0] w_due_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_due_reg       <= 1'b0;
      w_due_index_reg <= {IDX_W{1'b0}};
    end else if (alloc_fire && alloc_write) begin
      w_due_reg       <= 1'b1;
      w_due_index_reg <= free_index;
    end else if (cfg_queued) begin
      w_due_reg <= 1'b0;
    end
  end

  // The B offer comes from a flop, loaded each cycle with what the head of
  // the next cycle will show, which is the head itself or, when the head
  // leaves, the write queued behind it. The FIFO shows only its head, so
  // every write tag records the one queued after it. w_due_index_reg always
  // holds the last write queued.
  reg  [IDX_W-1:0] bq_behind_reg   [0:TAGS-1];
  reg              bq_valid_reg;
  reg  [ TAGS-1:0] answered_next;
  wire [IDX_W-1:0] bq_behind_index;
  wire             w_due_stays;
  wire             bq_head_next;
  wire             bq_behind_next;

  // The entry of the last write is written in every cycle, not only on a
  // push, to keep alloc_fire off its enables. It is first read once the next
  // write is queued, and from then on it is no longer written.
  always @(posedge clk) begin
    bq_behind_reg[w_due_index_reg] <= free_index;
  end

  // Queued tags are allocated, so the clear of a new allocation never
  // reaches them
  always @* begin
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      answered_next[tag] = answered_reg[tag] || (flush && alloc_reg[tag]) || tag_timeout[tag] ||
          (rel_update[tag] && rel_last);
    end
  end

  assign bq_behind_index = bq_behind_reg[bq_index];
  assign w_due_stays = w_due_reg && !cfg_queued && !(alloc_fire && alloc_write);
  assign bq_head_next = bq_has && answered_next[bq_index] &&
      !(w_due_stays && (w_due_index_reg == bq_index));
  assign bq_behind_next = (bq_count > 1) && answered_next[bq_behind_index] &&
      !(w_due_stays && (w_due_index_reg == bq_behind_index));

  always @(posedge clk) begin
    if (!rst_n) begin
      bq_valid_reg <= 1'b0;
    end else begin
      bq_valid_reg <= bq_pop ? bq_behind_next : bq_head_next;
    end
  end

  assign bq_valid = bq_valid_reg;
  assign bq_id = id_reg[bq_index];
  assign bq_resp = resp_reg[bq_index];

  // ==========================================================================
  // Tag retirement
  // ==========================================================================
  reg [IDX_W-1:0] retire_index;
  reg             retire_found;

  always @* begin
    retire_found = 1'b0;
    retire_index = {IDX_W{1'b0}};
    for (tag = TAGS - 1; tag >= 0; tag = tag - 1) begin
      if (alloc_reg[tag] && answered_reg[tag] && issued_reg[tag] && !cool_reg[tag] &&
          (queued_reg[tag] == 4'd0)) begin
        retire_found = 1'b1;
        retire_index = tag[IDX_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Error answers
  // ==========================================================================
  // Configuration accesses answer all-ones or OKAY on every error, whatever
  // the mode
  function [4:0] error_answer;
    input is_config;
    input mode_ones;
    begin
      if (is_config || mode_ones) begin
        error_answer = {`TRV_AXI_RESP_OKAY, `TRV_OB_MODE_FILL, 1'b1};
      end else begin
        error_answer = {`TRV_AXI_RESP_SLVERR, `TRV_OB_MODE_FILL, 1'b0};
      end
    end
  endfunction

  wire [4:0] rel_answer;
  wire [4:0] timeout_answer;

  assign rel_answer = (rel_error || rel_short) ? error_answer(
      rel_entry_config, err_mode
  ) : {`TRV_AXI_RESP_OKAY, (rel_entry_config ? `TRV_OB_MODE_POOL_DW0 :
                            (rel_entry_write ? `TRV_OB_MODE_FILL : `TRV_OB_MODE_POOL)), 1'b0};
  assign timeout_answer = error_answer(config_reg[expired_index], err_mode);

  // ==========================================================================
  // Control state update
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg       <= {TAGS{1'b0}};
      answered_reg    <= {TAGS{1'b0}};
      arrived_reg     <= {TAGS{1'b0}};
      ended_error_reg <= {TAGS{1'b0}};
      issued_reg      <= {TAGS{1'b0}};
      cool_reg        <= {TAGS{1'b0}};
      error_reg       <= {TAGS{1'b0}};
      pool_avail_reg  <= POOL_LINES;
      budget_reg      <= BEAT_BUDGET;
      tick_count_reg  <= 32'd0;
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        queued_reg[tag] <= 4'd0;
        age_reg[tag]    <= {AGE_W{1'b0}};
        gen_reg[tag]    <= {GEN_W{1'b0}};
        nlines_reg[tag] <= 7'd0;
      end
    end else begin
      // Prescaled tick
      tick_count_reg <= tick ? 32'd0 : tick_count_reg + 32'd1;
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (tick && (age_reg[tag] != AGE_EXPIRED) &&
            ((alloc_reg[tag] && !answered_reg[tag] &&
              !(w_due_reg && (w_due_index_reg == tag[IDX_W-1:0]))) || cool_reg[tag])) begin
          age_reg[tag] <= age_reg[tag] + 1'b1;
        end
        if (cool_reg[tag] && (age_reg[tag] == AGE_EXPIRED)) begin
          cool_reg[tag] <= 1'b0;
        end
      end

      // Flush answers every open tag with the error response
      if (flush) begin
        for (tag = 0; tag < TAGS; tag = tag + 1) begin
          if (alloc_reg[tag] && !answered_reg[tag]) begin
            answered_reg[tag] <= 1'b1;
          end
        end
      end

      // Timeout
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (expired_pick_reg[tag] && tag_expired[tag]) begin
          age_reg[tag] <= {AGE_W{1'b0}};
        end
        if (tag_timeout[tag]) begin
          answered_reg[tag] <= 1'b1;
          cool_reg[tag]     <= 1'b1;
        end
      end

      // Arrival, and the release counted against it
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        queued_reg[tag] <= queued_reg[tag] + {3'd0, arrive_hot[tag]} - {3'd0, rel_counted[tag]};
        if (arrive_hot[tag] && arrive_last) begin
          arrived_reg[tag]     <= 1'b1;
          ended_error_reg[tag] <= arrive_status_error || arrive_mismatch;
        end
      end

      // Release
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (rel_update[tag]) begin
          nlines_reg[tag] <= rel_nlines;
          error_reg[tag]  <= rel_error;
          if (rel_last) begin
            answered_reg[tag] <= 1'b1;
          end
        end
      end

      // Answer sent
      if (rq_pop) begin
        issued_reg[rq_index] <= 1'b1;
      end
      if (bq_pop) begin
        issued_reg[bq_index] <= 1'b1;
      end

      // Retire, then allocate
      pool_avail_reg <= pool_avail_reg -
          (alloc_fire ? {3'd0, alloc_nblocks} : 7'd0) +
          (retire_found ? {3'd0, nblocks_reg[retire_index]} : 7'd0);
      budget_reg <= budget_reg - (alloc_fire ? alloc_nbeats : 7'd0) +
          (retire_found ? nbeats_reg[retire_index] : 7'd0);
      if (retire_found) begin
        alloc_reg[retire_index] <= 1'b0;
      end
      if (alloc_fire) begin
        alloc_reg[free_index]    <= 1'b1;
        answered_reg[free_index] <= 1'b0;
        arrived_reg[free_index]  <= 1'b0;
        issued_reg[free_index]   <= 1'b0;
        cool_reg[free_index]     <= 1'b0;
        error_reg[free_index]    <= 1'b0;
        age_reg[free_index]      <= {AGE_W{1'b0}};
        gen_reg[free_index]      <= gen_reg[free_index] + 1'b1;
        nlines_reg[free_index]   <= 7'd0;
      end
    end
  end

  // ==========================================================================
  // Request and answer fields
  // ==========================================================================
  always @(posedge clk) begin
    if (flush) begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (alloc_reg[tag] && !answered_reg[tag]) begin
          {resp_reg[tag], mode_reg[tag], ones_reg[tag]} <= error_answer(config_reg[tag], err_mode);
        end
      end
    end
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      if (expired_pick_reg[tag] && tag_expired[tag]) begin
        {resp_reg[tag], mode_reg[tag], ones_reg[tag]} <= timeout_answer;
      end
    end
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      if (arrive_hot[tag]) begin
        remain_reg[tag]    <= arrive_remain;
        next_addr_reg[tag] <= arrive_next_addr;
      end
    end
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      if (rel_update[tag]) begin
        if (rel_last) begin
          {resp_reg[tag], mode_reg[tag], ones_reg[tag]} <= rel_answer;
        end
        head_reg[tag] <= rel_head;
        tail_reg[tag] <= rel_tail;
      end
    end
    if (alloc_fire) begin
      id_reg[free_index]        <= alloc_id;
      write_reg[free_index]     <= alloc_write;
      config_reg[free_index]    <= alloc_config;
      nblocks_reg[free_index]   <= alloc_nblocks;
      nbeats_reg[free_index]    <= alloc_nbeats;
      size_reg[free_index]      <= alloc_size;
      offset_reg[free_index]    <= alloc_offset;
      remain_reg[free_index]    <= alloc_bytes;
      next_addr_reg[free_index] <= alloc_lowaddr;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  genvar index;
  generate
    for (index = 0; index < TAGS; index = index + 1) begin : g_out
      assign tag_gen[index*GEN_W+:GEN_W] = gen_reg[index];
    end
  endgenerate

  reg queued_any;
  always @* begin
    queued_any = 1'b0;
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      if (queued_reg[tag] != 4'd0) begin
        queued_any = 1'b1;
      end
    end
  end

  assign tag_pending = alloc_reg & ~answered_reg & ~arrived_reg;
  assign owes = ((alloc_reg & ~(answered_reg & issued_reg)) != {TAGS{1'b0}}) ||
      (rq_count != {COUNT_W{1'b0}}) || (bq_count != {COUNT_W{1'b0}}) || queued_any;


endmodule

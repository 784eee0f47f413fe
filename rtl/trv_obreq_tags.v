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
  reg  [               3:0] queued_reg       [0:TAGS-1];
  reg  [         AGE_W-1:0] age_reg          [0:TAGS-1];
  reg  [         GEN_W-1:0] gen_reg          [0:TAGS-1];
  reg  [               6:0] nlines_reg       [0:TAGS-1];

  // Request and answer fields
  reg  [   `TRV_S_ID_W-1:0] id_reg           [0:TAGS-1];
  reg                       write_reg        [0:TAGS-1];
  reg                       config_reg       [0:TAGS-1];
  reg  [               3:0] nblocks_reg      [0:TAGS-1];
  reg  [               6:0] nbeats_reg       [0:TAGS-1];
  reg  [               2:0] size_reg         [0:TAGS-1];
  reg  [               5:0] offset_reg       [0:TAGS-1];
  reg  [               1:0] resp_reg         [0:TAGS-1];
  reg  [`TRV_OB_MODE_W-1:0] mode_reg         [0:TAGS-1];
  reg                       ones_reg         [0:TAGS-1];
  reg  [        LINE_W-1:0] head_reg         [0:TAGS-1];
  reg  [        LINE_W-1:0] tail_reg         [0:TAGS-1];
  reg  [       BYTES_W-1:0] remain_reg       [0:TAGS-1];
  reg  [               6:0] next_addr_reg    [0:TAGS-1];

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

  assign read_free   = free_found && rq_in_ready;
  assign write_free  = free_found && bq_in_ready;
  assign pool_avail  = pool_avail_reg;
  assign beat_budget = budget_reg;

  // ==========================================================================
  // Release
  // ==========================================================================
  wire [`TRV_TAG_W-1:0] rel_tag;
  wire [     IDX_W-1:0] rel_index;
  wire [     GEN_W-1:0] rel_gen;
  wire                  rel_data;
  wire                  rel_fire;
  wire                  rel_known;
  wire                  rel_live;
  wire                  rel_error;
  wire                  rel_last;
  wire [           6:0] rel_nlines;
  wire                  rel_short;

  assign rel_tag = rel_desc[`TRV_IBD_TAG];
  assign rel_index = rel_tag[IDX_W-1:0];
  assign rel_gen = rel_tag[`TRV_TAG_W-1:IDX_W];
  assign rel_data = rel_desc[`TRV_IBD_DATA];
  assign rel_ready = !rel_data || chain_valid;
  assign rel_fire = rel_valid && rel_ready;
  assign rel_known = alloc_reg[rel_index] && (gen_reg[rel_index] == rel_gen);
  assign rel_live = rel_known && !answered_reg[rel_index];

  // Completions leave in arrival order and none arrives after the one that
  // ended the read, so the last release of an ended tag is that completion.
  // Poisoned or lost data only marks the read for the answer.
  assign rel_last = arrived_reg[rel_index] && (queued_reg[rel_index] == 4'd1);
  assign rel_error = (rel_last && ended_error_reg[rel_index]) || rel_desc[`TRV_IBD_EP] ||
      (rel_data && chain_bad) || error_reg[rel_index];
  assign rel_nlines = nlines_reg[rel_index] + (rel_data ? chain_nlines : 7'd0);
  assign rel_short = (rel_nlines != {3'd0, nblocks_reg[rel_index]});

  assign chain_pop = rel_fire && rel_data;
  assign link_valid = rel_fire && rel_live && rel_data && (nlines_reg[rel_index] != 7'd0);
  assign link_from = tail_reg[rel_index];
  assign link_to = chain_head;
  assign dead_free_valid = rel_fire && !rel_live && rel_data && (chain_nlines != 7'd0);
  assign dead_free_head = chain_head;
  assign dead_free_tail = chain_tail;
  assign dead_free_nlines = chain_nlines;
  assign ev_cpl_err = rel_fire && rel_live && rel_last && ended_error_reg[rel_index];

  // ==========================================================================
  // Arrival
  // ==========================================================================
  // A completion arrives in the cycle after its eop beat is accepted, and only
  // for a tag that is still expected. A status other than SC, a byte count or
  // lower address that does not continue the read, or the last bytes end the
  // read there.
  // verilator lint_off UNUSEDSIGNAL
  // The receive unit has matched the generation
  wire [`TRV_TAG_W-1:0] arrive_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire [     IDX_W-1:0] arrive_index;
  wire                  arrive_status_error;
  wire                  arrive_mismatch;
  wire [          12:0] arrive_carried;
  wire                  arrive_last;

  assign arrive_tag = arrive_desc[`TRV_IBD_TAG];
  assign arrive_index = arrive_tag[IDX_W-1:0];
  assign arrive_status_error = (arrive_desc[`TRV_IBD_STATUS] != `TRV_CPL_SC);
  assign arrive_carried = {(arrive_desc[`TRV_IBD_LEN] == 10'd0), arrive_desc[`TRV_IBD_LEN], 2'b00} -
      {6'd0, arrive_desc[`TRV_IBD_LOWADDR] & 7'h03};
  assign arrive_mismatch = !arrive_status_error &&
      ((arrive_desc[`TRV_IBD_BYTECNT] != {3'd0, remain_reg[arrive_index]}) ||
       (arrive_desc[`TRV_IBD_LOWADDR] != next_addr_reg[arrive_index]));
  assign arrive_last = arrive_status_error || arrive_mismatch ||
      (arrive_desc[`TRV_IBD_BYTECNT] <= arrive_carried);

  // ==========================================================================
  // Completion timer
  // ==========================================================================
  reg  [ TAGS-1:0] tag_open;
  reg  [ TAGS-1:0] tag_expired;
  reg  [ TAGS-1:0] tag_candidate;
  reg  [IDX_W-1:0] search_index;
  reg              search_found;
  reg  [ TAGS-1:0] expired_pick_reg;
  reg  [IDX_W-1:0] expired_index_reg;
  reg              expired_found_reg;
  wire [IDX_W-1:0] expired_index;
  wire             expired_still;
  wire             timeout_fire;

  // The search looks one cycle ahead and is registered, so the timeout
  // trigger leaves the unit a few gates after the arrival input. A tag that
  // expires at this tick is taken in, and the tag tried now is left out.
  always @* begin
    search_found = 1'b0;
    search_index = {IDX_W{1'b0}};
    for (tag = TAGS - 1; tag >= 0; tag = tag - 1) begin
      tag_open[tag] = alloc_reg[tag] && !answered_reg[tag] && !arrived_reg[tag];
      tag_expired[tag] = tag_open[tag] && (age_reg[tag] == AGE_EXPIRED);
      tag_candidate[tag] = tag_open[tag] && !expired_pick_reg[tag] &&
          ((age_reg[tag] == AGE_EXPIRED) || (tick && (age_reg[tag] == AGE_LAST_TICK)));
      if (tag_candidate[tag]) begin
        search_found = 1'b1;
        search_index = tag[IDX_W-1:0];
      end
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
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        expired_pick_reg[tag] <= search_found && (search_index == tag[IDX_W-1:0]);
      end
    end
  end

  // The registered tag is checked again, because a completion or an answer
  // may have reached it in the cycle the search was registered
  assign expired_index = expired_index_reg;
  assign expired_still = ((expired_pick_reg & tag_expired) != {TAGS{1'b0}});

  // The last completion arriving for the tag in this cycle wins
  assign timeout_fire = expired_found_reg && expired_still && !flush &&
      !(arrive_valid && arrive_last && (arrive_index == expired_index));
  assign trig_cto = timeout_fire;

  // ==========================================================================
  // Answer queues
  // ==========================================================================
  wire [IDX_W-1:0] rq_index;
  wire             rq_has;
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

  assign rq_valid     = rq_has && answered_reg[rq_index];
  assign rq_id        = id_reg[rq_index];
  assign rq_resp      = resp_reg[rq_index];
  assign rq_mode      = mode_reg[rq_index];
  assign rq_ones      = ones_reg[rq_index];
  assign rq_head      = head_reg[rq_index];
  assign rq_tail      = tail_reg[rq_index];
  assign rq_nlines    = nlines_reg[rq_index];
  assign rq_nbeats    = nbeats_reg[rq_index];
  assign rq_size      = size_reg[rq_index];
  assign rq_offset    = offset_reg[rq_index];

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

  assign bq_valid     = bq_has && answered_reg[bq_index] &&
      !(w_due_reg && (w_due_index_reg == bq_index));
  assign bq_id        = id_reg[bq_index];
  assign bq_resp      = resp_reg[bq_index];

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
      config_reg[rel_index], err_mode
  ) : {`TRV_AXI_RESP_OKAY, (config_reg[rel_index] ? `TRV_OB_MODE_POOL_DW0 :
                            (write_reg[rel_index] ? `TRV_OB_MODE_FILL : `TRV_OB_MODE_POOL)), 1'b0};
  assign timeout_answer = error_answer(
      config_reg[expired_index], err_mode
  );

  // ==========================================================================
  // Control state update
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg        <= {TAGS{1'b0}};
      answered_reg     <= {TAGS{1'b0}};
      arrived_reg      <= {TAGS{1'b0}};
      ended_error_reg  <= {TAGS{1'b0}};
      issued_reg       <= {TAGS{1'b0}};
      cool_reg         <= {TAGS{1'b0}};
      error_reg        <= {TAGS{1'b0}};
      pool_avail_reg   <= POOL_LINES;
      budget_reg       <= BEAT_BUDGET;
      tick_count_reg   <= 32'd0;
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
      if (timeout_fire) begin
        answered_reg[expired_index] <= 1'b1;
        cool_reg[expired_index]     <= 1'b1;
        age_reg[expired_index]      <= {AGE_W{1'b0}};
      end

      // Arrival
      if (arrive_valid) begin
        queued_reg[arrive_index] <= queued_reg[arrive_index] + 1'b1;
        if (arrive_last) begin
          arrived_reg[arrive_index]     <= 1'b1;
          ended_error_reg[arrive_index] <= arrive_status_error || arrive_mismatch;
        end
      end

      // Release
      if (rel_fire && rel_known) begin
        if (arrive_valid && (arrive_index == rel_index)) begin
          queued_reg[rel_index] <= queued_reg[rel_index];
        end else begin
          queued_reg[rel_index] <= queued_reg[rel_index] - 1'b1;
        end
      end
      if (rel_fire && rel_live) begin
        nlines_reg[rel_index] <= rel_nlines;
        error_reg[rel_index]  <= rel_error;
        if (rel_last) begin
          answered_reg[rel_index] <= 1'b1;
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
          {resp_reg[tag], mode_reg[tag], ones_reg[tag]} <=
              error_answer(config_reg[tag], err_mode);
        end
      end
    end
    if (timeout_fire) begin
      {resp_reg[expired_index], mode_reg[expired_index], ones_reg[expired_index]} <= timeout_answer;
    end
    if (arrive_valid) begin
      remain_reg[arrive_index]    <= remain_reg[arrive_index] - arrive_carried[BYTES_W-1:0];
      next_addr_reg[arrive_index] <= next_addr_reg[arrive_index] + arrive_carried[6:0];
    end
    if (rel_fire && rel_live) begin
      if (rel_last) begin
        {resp_reg[rel_index], mode_reg[rel_index], ones_reg[rel_index]} <= rel_answer;
      end
      if (rel_data) begin
        tail_reg[rel_index] <= chain_tail;
        if (nlines_reg[rel_index] == 7'd0) begin
          head_reg[rel_index] <= chain_head;
        end
      end
    end
    if (alloc_fire) begin
      id_reg[free_index]      <= alloc_id;
      write_reg[free_index]   <= alloc_write;
      config_reg[free_index]  <= alloc_config;
      nblocks_reg[free_index] <= alloc_nblocks;
      nbeats_reg[free_index]  <= alloc_nbeats;
      size_reg[free_index]    <= alloc_size;
      offset_reg[free_index]  <= alloc_offset;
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

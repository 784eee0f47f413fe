// ============================================================================
// trv_obreq_pool.v : per-port completion pool and line lists
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_pool (
    input wire clk,
    input wire rst_n,

    // Completion data from the receive side
    input wire                   cpl_wr_valid,
    input wire [`TRV_DATA_W-1:0] cpl_wr_data,
    input wire                   cpl_end_valid,
    input wire                   cpl_end_ok,

    // Chains of accepted completions, arrival order
    output wire                      chain_valid,
    input  wire                      chain_pop,
    output wire [`TRV_CP_LINE_W-1:0] chain_head,
    output wire [`TRV_CP_LINE_W-1:0] chain_tail,
    output wire [               6:0] chain_nlines,
    output wire                      chain_bad,

    // Append one chain behind another
    input wire                      link_valid,
    input wire [`TRV_CP_LINE_W-1:0] link_from,
    input wire [`TRV_CP_LINE_W-1:0] link_to,

    // Chains returned by a dead completion and by an answered tag
    input wire                      dead_free_valid,
    input wire [`TRV_CP_LINE_W-1:0] dead_free_head,
    input wire [`TRV_CP_LINE_W-1:0] dead_free_tail,
    input wire [               6:0] dead_free_nlines,
    input wire                      done_free_valid,
    input wire [`TRV_CP_LINE_W-1:0] done_free_head,
    input wire [`TRV_CP_LINE_W-1:0] done_free_tail,
    input wire [               6:0] done_free_nlines,

    // Answer reads
    input  wire                      rd_en,
    input  wire [`TRV_CP_LINE_W-1:0] rd_line,
    output wire [   `TRV_DATA_W-1:0] rd_data,
    input  wire [`TRV_CP_LINE_W-1:0] next_query,
    output wire [`TRV_CP_LINE_W-1:0] next_answer,

    output wire idle
);

  localparam LINES = `TRV_CP_LINES;
  localparam LINE_W = `TRV_CP_LINE_W;
  localparam CHAIN_W = 2 * LINE_W + 8;
  localparam SOURCES = 3;
  localparam CHAIN_COUNT_W = `TRV_OB_CHAIN_ADDR_W + 1;

  // ==========================================================================
  // Line lists
  // ==========================================================================
  reg  [LINE_W-1:0] next_reg           [0:LINES-1];
  reg  [LINE_W-1:0] free_head_reg;
  reg  [LINE_W-1:0] free_tail_reg;
  reg  [       6:0] free_count_reg;

  // Completion being received
  reg               current_active_reg;
  reg  [LINE_W-1:0] current_head_reg;
  reg  [LINE_W-1:0] current_tail_reg;
  reg  [       6:0] current_nlines_reg;
  reg               current_bad_reg;

  wire              take_line;
  wire              drop_line;
  wire [LINE_W-1:0] new_line;

  assign take_line = cpl_wr_valid && (free_count_reg != 7'd0);
  assign drop_line = cpl_wr_valid && (free_count_reg == 7'd0);
  assign new_line  = free_head_reg;

  // ==========================================================================
  // Completion storage
  // ==========================================================================
  trv_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (`TRV_DATA_W),
      .ADDR_W(LINE_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (take_line),
      .wr_addr(new_line),
      .wr_data(cpl_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_line),
      .rd_data(rd_data)
  );

  // ==========================================================================
  // End of a completion
  // ==========================================================================
  wire               ending_active;
  wire [ LINE_W-1:0] ending_head;
  wire [ LINE_W-1:0] ending_tail;
  wire [        6:0] ending_nlines;
  wire               ending_bad;
  wire               chain_push;
  wire               chain_in_ready;
  wire               fail_free;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker
  wire               chain_push_lost;
  // verilator lint_on UNUSEDSIGNAL
  wire [CHAIN_COUNT_W-1:0] chain_count;
  wire [CHAIN_W-1:0] chain_out;

  assign ending_active = current_active_reg || cpl_wr_valid;
  assign ending_head   = (current_active_reg && (current_nlines_reg != 7'd0)) ?
      current_head_reg : new_line;
  assign ending_tail = take_line ? new_line : current_tail_reg;
  assign ending_nlines = current_nlines_reg + {6'd0, take_line};
  assign ending_bad = current_bad_reg || drop_line;
  assign chain_push = cpl_end_valid && cpl_end_ok && ending_active;
  assign fail_free = cpl_end_valid && !cpl_end_ok && (ending_nlines != 7'd0);
  assign chain_push_lost = chain_push && !chain_in_ready;

  trv_fifo #(
      .WIDTH  (CHAIN_W),
      .DEPTH  (`TRV_OB_CHAIN_DEPTH),
      .ADDR_W (`TRV_OB_CHAIN_ADDR_W),
      .COUNT_W(CHAIN_COUNT_W)
  ) u_chains (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain_push),
      .in_ready (chain_in_ready),
      .in_data  ({ending_bad, ending_nlines, ending_tail, ending_head}),
      .out_valid(chain_valid),
      .out_ready(chain_pop),
      .out_data (chain_out),
      .count    (chain_count)
  );

  assign chain_head   = chain_out[LINE_W-1:0];
  assign chain_tail   = chain_out[2*LINE_W-1:LINE_W];
  assign chain_nlines = chain_out[2*LINE_W+6:2*LINE_W];
  assign chain_bad    = chain_out[CHAIN_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      current_active_reg <= 1'b0;
      current_nlines_reg <= 7'd0;
      current_bad_reg    <= 1'b0;
    end else if (cpl_end_valid) begin
      current_active_reg <= 1'b0;
      current_nlines_reg <= 7'd0;
      current_bad_reg    <= 1'b0;
    end else if (cpl_wr_valid) begin
      current_active_reg <= 1'b1;
      current_nlines_reg <= ending_nlines;
      current_bad_reg    <= ending_bad;
    end
  end

  always @(posedge clk) begin
    if (cpl_wr_valid) begin
      current_head_reg <= ending_head;
      current_tail_reg <= ending_tail;
    end
  end

  // ==========================================================================
  // Free list splice
  // ==========================================================================
  // Up to three chains return in one cycle. They are joined in a fixed order
  // behind the free tail, with one next-pointer write per join.
  reg     [SOURCES-1:0] source_valid;
  reg     [ LINE_W-1:0] source_head     [0:SOURCES-1];
  reg     [ LINE_W-1:0] source_tail     [0:SOURCES-1];
  reg     [        6:0] source_nlines   [0:SOURCES-1];

  reg                   join_write      [0:SOURCES-1];
  reg     [ LINE_W-1:0] join_from       [0:SOURCES-1];
  reg     [ LINE_W-1:0] join_to         [0:SOURCES-1];
  reg     [ LINE_W-1:0] free_head_next;
  reg     [ LINE_W-1:0] free_tail_next;
  reg     [        6:0] free_count_next;
  reg                   list_open;
  reg                   head_pending;
  reg     [ LINE_W-1:0] last_tail;
  integer               source;

  always @* begin
    source_valid[0]  = fail_free;
    source_head[0]   = ending_head;
    source_tail[0]   = ending_tail;
    source_nlines[0] = ending_nlines;
    source_valid[1]  = dead_free_valid;
    source_head[1]   = dead_free_head;
    source_tail[1]   = dead_free_tail;
    source_nlines[1] = dead_free_nlines;
    source_valid[2]  = done_free_valid;
    source_head[2]   = done_free_head;
    source_tail[2]   = done_free_tail;
    source_nlines[2] = done_free_nlines;
  end

  always @* begin
    free_count_next = free_count_reg - {6'd0, take_line};
    list_open       = (free_count_next != 7'd0);
    head_pending    = !list_open;
    last_tail       = free_tail_reg;
    free_tail_next  = free_tail_reg;
    free_head_next  = take_line ? next_reg[free_head_reg] : free_head_reg;
    for (source = 0; source < SOURCES; source = source + 1) begin
      join_write[source] = 1'b0;
      join_from[source]  = last_tail;
      join_to[source]    = source_head[source];
      if (source_valid[source]) begin
        if (head_pending) begin
          free_head_next = source_head[source];
          head_pending   = 1'b0;
        end else begin
          join_write[source] = 1'b1;
        end
        last_tail       = source_tail[source];
        free_tail_next  = source_tail[source];
        free_count_next = free_count_next + source_nlines[source];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_head_reg  <= {LINE_W{1'b0}};
      free_tail_reg  <= LINES[LINE_W-1:0] - 1'b1;
      free_count_reg <= LINES[6:0];
    end else begin
      free_head_reg  <= free_head_next;
      free_tail_reg  <= free_tail_next;
      free_count_reg <= free_count_next;
    end
  end

  // Next pointers: reset builds the free list 0, 1, ..., LINES-1
  integer line;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (line = 0; line < LINES; line = line + 1) begin
        next_reg[line] <= line[LINE_W-1:0] + 1'b1;
      end
    end else begin
      if (take_line && current_active_reg && (current_nlines_reg != 7'd0)) begin
        next_reg[current_tail_reg] <= new_line;
      end
      if (link_valid) begin
        next_reg[link_from] <= link_to;
      end
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (join_write[source]) begin
          next_reg[join_from[source]] <= join_to[source];
        end
      end
    end
  end

  assign next_answer = next_reg[next_query];
  assign idle = (free_count_reg == LINES[6:0]) && !current_active_reg && (chain_count == {CHAIN_COUNT_W{1'b0}});

endmodule

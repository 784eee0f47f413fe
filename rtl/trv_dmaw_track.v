// ============================================================================
// trv_dmaw_track.v : write tracking lists of one AXI master
// ============================================================================

`include "trv_defs.vh"

module trv_dmaw_track #(
    parameter NUM_PORTS   = 4,
    parameter OUTSTANDING = `TRV_WR_OUTSTANDING
) (
    input wire clk,
    input wire rst_n,

    // Write issued
    input wire                     aw_fire,
    input wire [  `TRV_M_ID_W-1:0] aw_id,
    input wire [ `TRV_EPOCH_W-1:0] aw_epoch,
    input wire [`TRV_STREAM_W-1:0] aw_stream,

    // Write response, epoch and stream one cycle later
    input  wire                     b_fire,
    input  wire [  `TRV_M_ID_W-1:0] b_id,
    output wire                     b_match,
    output wire [ `TRV_EPOCH_W-1:0] b_epoch,
    output wire [`TRV_STREAM_W-1:0] b_stream
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam INDEX_W = $clog2(OUTSTANDING);
  localparam COUNT_W = $clog2(OUTSTANDING + 1);
  localparam TRACK_W = `TRV_EPOCH_W + `TRV_STREAM_W;

  genvar p;

  // ==========================================================================
  // Entry allocation
  // ==========================================================================
  // The lowest free entry, found by a tree of pairs. The master holds AW
  // while OUTSTANDING writes are in flight, so a free entry exists whenever
  // AW fires.
  reg  [        OUTSTANDING-1:0] busy_reg;
  wire [        OUTSTANDING-1:0] level_free [0:INDEX_W];
  wire [OUTSTANDING*INDEX_W-1:0] level_index[0:INDEX_W];
  wire [            INDEX_W-1:0] free_index;

  assign level_free[0]  = ~busy_reg;
  assign level_index[0] = {(OUTSTANDING * INDEX_W) {1'b0}};

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= INDEX_W; level = level + 1) begin : g_level
      for (node = 0; node < (OUTSTANDING >> level); node = node + 1) begin : g_node
        wire               low_free;
        wire               high_free;
        wire [INDEX_W-1:0] low_index;
        wire [INDEX_W-1:0] high_index;

        assign low_free = level_free[level-1][2*node];
        assign high_free = level_free[level-1][2*node+1];
        assign low_index = level_index[level-1][(2*node)*INDEX_W+:INDEX_W];
        assign high_index = level_index[level-1][(2*node+1)*INDEX_W+:INDEX_W];

        assign level_free[level][node] = low_free || high_free;
        assign level_index[level][node*INDEX_W+:INDEX_W] =
            low_free ? low_index : (high_index | ({{(INDEX_W - 1) {1'b0}}, 1'b1} << (level - 1)));
      end

      assign level_free[level][OUTSTANDING-1:(OUTSTANDING>>level)] = {(OUTSTANDING - (OUTSTANDING >> level)) {1'b0}};
      assign level_index[level][OUTSTANDING*INDEX_W-1:(OUTSTANDING>>level)*INDEX_W] =
          {((OUTSTANDING - (OUTSTANDING >> level)) * INDEX_W) {1'b0}};
    end
  endgenerate

  assign free_index = level_index[INDEX_W][INDEX_W-1:0];

  // ==========================================================================
  // Lists
  // ==========================================================================
  // B responses with one AWID return in AW order, so each AWID keeps a list
  // of its writes through the shared table
  reg  [          INDEX_W-1:0] next_reg  [0:OUTSTANDING-1];
  wire [        NUM_PORTS-1:0] aw_sel;
  wire [        NUM_PORTS-1:0] b_sel;
  wire [        NUM_PORTS-1:0] list_busy;
  wire [NUM_PORTS*INDEX_W-1:0] list_head;
  wire [NUM_PORTS*INDEX_W-1:0] list_tail;
  reg  [          INDEX_W-1:0] aw_tail;
  reg                          aw_linked;
  reg  [          INDEX_W-1:0] b_head;
  wire [          INDEX_W-1:0] b_next;

  assign b_match = b_fire && ((b_sel & list_busy) != {NUM_PORTS{1'b0}});
  assign b_next  = next_reg[b_head];

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_list
      localparam [`TRV_M_ID_W-1:0] PORT_ID = p;

      reg  [INDEX_W-1:0] head_reg;
      reg  [INDEX_W-1:0] tail_reg;
      reg  [COUNT_W-1:0] count_reg;
      wire               push;
      wire               pop;
      wire               empty_after_pop;

      assign aw_sel[p]                     = (aw_id == PORT_ID);
      assign b_sel[p]                      = (b_id == PORT_ID);
      assign list_busy[p]                  = (count_reg != {COUNT_W{1'b0}});
      assign list_head[p*INDEX_W+:INDEX_W] = head_reg;
      assign list_tail[p*INDEX_W+:INDEX_W] = tail_reg;
      assign push                          = aw_fire && aw_sel[p];
      assign pop                           = b_match && b_sel[p];
      assign empty_after_pop               = (count_reg == {{(COUNT_W - 1) {1'b0}}, pop});

      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg  <= {INDEX_W{1'b0}};
          tail_reg  <= {INDEX_W{1'b0}};
          count_reg <= {COUNT_W{1'b0}};
        end else begin
          if (push && empty_after_pop) begin
            head_reg <= free_index;
          end else if (pop) begin
            head_reg <= b_next;
          end
          if (push) begin
            tail_reg <= free_index;
          end
          if (push && !pop) begin
            count_reg <= count_reg + 1'b1;
          end else if (pop && !push) begin
            count_reg <= count_reg - 1'b1;
          end
        end
      end
    end
  endgenerate

  always @* begin : list_select
    integer port;

    aw_tail   = {INDEX_W{1'b0}};
    aw_linked = 1'b0;
    b_head    = {INDEX_W{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      if (aw_sel[port]) begin
        aw_tail   = list_tail[port*INDEX_W+:INDEX_W];
        aw_linked = list_busy[port];
      end
      if (b_sel[port]) begin
        b_head = list_head[port*INDEX_W+:INDEX_W];
      end
    end
  end

  // A new write is linked behind the tail of its list, even when that tail
  // leaves in the same cycle, because the head then takes the new entry.
  always @(posedge clk) begin
    if (aw_fire && aw_linked) begin
      next_reg[aw_tail] <= free_index;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {OUTSTANDING{1'b0}};
    end else begin
      busy_reg <= (busy_reg | ({{(OUTSTANDING - 1) {1'b0}}, aw_fire} << free_index)) &
                  ~({{(OUTSTANDING - 1) {1'b0}}, b_match} << b_head);
    end
  end

  // ==========================================================================
  // Epoch and stream of each entry
  // ==========================================================================
  trv_ram_1r1w #(
      .DEPTH (OUTSTANDING),
      .WIDTH (TRACK_W),
      .ADDR_W(INDEX_W)
  ) u_track (
      .clk    (clk),
      .wr_en  (aw_fire),
      .wr_addr(free_index),
      .wr_data({aw_epoch, aw_stream}),
      .rd_en  (b_match),
      .rd_addr(b_head),
      .rd_data({b_epoch, b_stream})
  );

endmodule

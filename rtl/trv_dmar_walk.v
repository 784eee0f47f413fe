// ============================================================================
// trv_dmar_walk.v : line reads and line buffer of one port
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_walk #(
    parameter RUN_W = 32
) (
    input wire clk,
    input wire rst_n,

    // Runs from the planner
    input  wire             run_push,
    output wire             run_ready,
    input  wire [RUN_W-1:0] run_entry,

    // Line reads, one request per master and bank
    output wire [                 3:0] rd_req,
    output wire [`TRV_ROB_TABLE_W-1:0] rd_addr,
    output wire                        rd_discard,
    output wire                        rd_free_slot,
    output wire [  `TRV_AR_SLOT_W-1:0] rd_slot,
    input  wire [                 3:0] rd_grant,
    input  wire [                 3:0] line_valid,
    input  wire [   4*`TRV_DATA_W-1:0] line_data,

    // Line buffer toward the formatter
    output wire [`TRV_DATA_W-1:0] peek0,
    output wire [`TRV_DATA_W-1:0] peek1,
    output wire [            2:0] line_count,
    input  wire [            1:0] line_pop,
    output wire                   idle
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam SLOT_W = `TRV_AR_SLOT_W;
  localparam TABLE_W = `TRV_ROB_TABLE_W;
  localparam BEATS = 9;
  localparam LINE_DEPTH = 4;

  wire                   run_valid;
  wire                   run_pop;
  wire [      RUN_W-1:0] run_head;
  wire [            1:0] run_count_unused;

  reg                    walk_valid_reg;
  reg                    walk_master_reg;
  reg  [     SLOT_W-1:0] walk_slot_reg;
  reg  [    TABLE_W-1:0] walk_addr_reg;
  reg  [            3:0] walk_left_reg;
  reg                    walk_discard_reg;
  reg                    walk_free_reg;
  reg  [      BEATS-1:0] walk_banks_reg;
  reg  [            2:0] claim_reg;
  wire                   granted;
  wire                   walk_load;
  wire                   walk_end;
  wire                   asking;

  reg  [`TRV_DATA_W-1:0] line_reg         [0:LINE_DEPTH-1];
  reg  [            1:0] line_rd_reg;
  reg  [            1:0] line_wr_reg;
  reg  [            2:0] line_count_reg;
  reg  [`TRV_DATA_W-1:0] line_in;

  // ==========================================================================
  // Run queue
  // ==========================================================================
  trv_fifo #(
      .WIDTH  (RUN_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_run (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_push),
      .in_ready (run_ready),
      .in_data  (run_entry),
      .out_valid(run_valid),
      .out_ready(run_pop),
      .out_data (run_head),
      .count    (run_count_unused)
  );

  // ==========================================================================
  // Walker
  // ==========================================================================
  assign granted   = (rd_grant != 4'd0);
  assign walk_end  = granted && (walk_left_reg == 4'd0);
  assign walk_load = run_valid && (!walk_valid_reg || walk_end);
  assign run_pop   = walk_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= 1'b0;
    end else if (walk_load) begin
      walk_valid_reg <= 1'b1;
    end else if (walk_end) begin
      walk_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      {walk_master_reg, walk_slot_reg, walk_addr_reg, walk_left_reg, walk_discard_reg,
       walk_free_reg, walk_banks_reg} <= run_head;
    end else if (granted) begin
      walk_addr_reg  <= walk_addr_reg + 1'b1;
      walk_left_reg  <= walk_left_reg - 4'd1;
      walk_banks_reg <= {1'b0, walk_banks_reg[BEATS-1:1]};
    end
  end

  // The bank of the next line selects one of the four read requests
  assign asking = walk_valid_reg && (walk_discard_reg || (claim_reg < LINE_DEPTH));
  assign rd_req = asking ? (4'd1 << {walk_master_reg, walk_banks_reg[0]}) : 4'd0;
  assign rd_addr = walk_addr_reg;
  assign rd_discard = walk_discard_reg;
  assign rd_free_slot = walk_free_reg && (walk_left_reg == 4'd0);
  assign rd_slot = walk_slot_reg;

  // Lines claimed in the buffer or still in the read pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_reg <= 3'd0;
    end else begin
      claim_reg <= claim_reg + {2'b00, granted && !walk_discard_reg} - {1'b0, line_pop};
    end
  end

  // ==========================================================================
  // Line buffer
  // ==========================================================================
  // At most one bank returns a line of this port in a cycle
  integer source;
  always @(*) begin
    line_in = {`TRV_DATA_W{1'b0}};
    for (source = 0; source < 4; source = source + 1) begin
      if (line_valid[source]) begin
        line_in = line_in | line_data[source*`TRV_DATA_W+:`TRV_DATA_W];
      end
    end
  end

  assign peek0      = line_reg[line_rd_reg];
  assign peek1      = line_reg[line_rd_reg+2'd1];
  assign line_count = line_count_reg;

  always @(posedge clk) begin
    if (line_valid != 4'd0) begin
      line_reg[line_wr_reg] <= line_in;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_rd_reg    <= 2'd0;
      line_wr_reg    <= 2'd0;
      line_count_reg <= 3'd0;
    end else begin
      line_rd_reg    <= line_rd_reg + line_pop;
      line_wr_reg    <= line_wr_reg + {1'b0, line_valid != 4'd0};
      line_count_reg <= line_count_reg + {2'b00, line_valid != 4'd0} - {1'b0, line_pop};
    end
  end

  assign idle = !run_valid && !walk_valid_reg && (claim_reg == 3'd0);

endmodule

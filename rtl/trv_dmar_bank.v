// ============================================================================
// trv_dmar_bank.v : one bank of a master's reorder buffer
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_bank #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // Beat writes from the R intake
    input  wire                        wr_en,
    input  wire [`TRV_ROB_TABLE_W-1:0] wr_table_addr,
    input  wire [     `TRV_DATA_W-1:0] wr_data,
    output wire                        line_avail,

    // Line reads from the walkers
    input  wire [                 NUM_PORTS-1:0] rd_req,
    input  wire [NUM_PORTS*`TRV_ROB_TABLE_W-1:0] rd_addr,
    input  wire [                 NUM_PORTS-1:0] rd_discard,
    input  wire [                 NUM_PORTS-1:0] rd_free_slot,
    input  wire [  NUM_PORTS*`TRV_AR_SLOT_W-1:0] rd_slot,
    output wire [                 NUM_PORTS-1:0] rd_grant,

    // Line data toward the walkers
    output wire                   out_valid,
    output wire [  NUM_PORTS-1:0] out_port,
    output wire [`TRV_DATA_W-1:0] out_data,

    // Releases
    output wire [     NUM_PORTS-1:0] free_line,
    output wire [     NUM_PORTS-1:0] free_slot,
    output wire                      free_slot_valid,
    output wire [`TRV_AR_SLOT_W-1:0] free_slot_index
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam SLOT_W = `TRV_AR_SLOT_W;
  localparam TABLE_W = `TRV_ROB_TABLE_W;
  localparam LINE_W = `TRV_ROB_BANK_LINE_W;
  localparam LINES = `TRV_ROB_BANK_LINES;
  localparam ROW_LINES = 128;
  localparam ROW_ADDR_W = 7;
  localparam ROWS = LINES / ROW_LINES;

  wire [           LINE_W-1:0] head_line;
  wire [      ROWS*LINE_W-1:0] head_copy;

  reg                          a_valid_reg;
  reg                          a_discard_reg;
  reg                          a_free_reg;
  reg  [           SLOT_W-1:0] a_slot_reg;
  reg  [        NUM_PORTS-1:0] a_port_reg;
  reg                          b_valid_reg;
  reg  [        NUM_PORTS-1:0] b_port_reg;
  reg  [LINE_W-ROW_ADDR_W-1:0] b_row_reg;

  wire [        NUM_PORTS-1:0] grant;
  wire                         read_any;
  wire [          TABLE_W-1:0] read_addr;
  wire                         read_discard;
  wire                         read_free;
  wire [           SLOT_W-1:0] read_slot;
  wire [           LINE_W-1:0] table_line;
  wire [ ROWS*`TRV_DATA_W-1:0] row_data;

  // ==========================================================================
  // Free lines
  // ==========================================================================
  trv_dmar_freelist #(
      .DEPTH (LINES),
      .ADDR_W(LINE_W),
      .COPIES(ROWS)
  ) u_freelist (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(a_valid_reg),
      .push_line (table_line),
      .pop       (wr_en),
      .head_valid(line_avail),
      .head_line (head_line),
      .head_copy (head_copy)
  );

  // ==========================================================================
  // Line table and buffer
  // ==========================================================================
  // Line of every beat held in this bank, indexed by slot * 9 + beat
  trv_ram_1r1w #(
      .DEPTH (`TRV_AR_SLOTS * 9),
      .WIDTH (LINE_W),
      .ADDR_W(TABLE_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_table_addr),
      .wr_data(head_line),
      .rd_en  (read_any),
      .rd_addr(read_addr),
      .rd_data(table_line)
  );

  // One wrapper per macro row, each written through its own address copy
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [LINE_W-1:0] write_line;

      assign write_line = head_copy[row*LINE_W+:LINE_W];

      trv_ram_1r1w #(
          .DEPTH (ROW_LINES),
          .WIDTH (`TRV_DATA_W),
          .ADDR_W(ROW_ADDR_W)
      ) u_buffer (
          .clk    (clk),
          .wr_en  (wr_en && (write_line[LINE_W-1:ROW_ADDR_W] == row)),
          .wr_addr(write_line[ROW_ADDR_W-1:0]),
          .wr_data(wr_data),
          .rd_en  (a_valid_reg && !a_discard_reg && (table_line[LINE_W-1:ROW_ADDR_W] == row)),
          .rd_addr(table_line[ROW_ADDR_W-1:0]),
          .rd_data(row_data[row*`TRV_DATA_W+:`TRV_DATA_W])
      );
    end
  endgenerate

  assign out_data = row_data[b_row_reg*`TRV_DATA_W+:`TRV_DATA_W];

  // ==========================================================================
  // Read pipeline
  // ==========================================================================
  trv_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rd_req),
      .advance(1'b1),
      .grant  (grant)
  );

  assign rd_grant = grant;
  assign read_any = (rd_req != {NUM_PORTS{1'b0}});

  // One-hot select of the granted request
  function [TABLE_W+SLOT_W+1:0] select_read;
    input [NUM_PORTS-1:0] onehot;
    input [NUM_PORTS*TABLE_W-1:0] addr;
    input [NUM_PORTS-1:0] discard;
    input [NUM_PORTS-1:0] free;
    input [NUM_PORTS*SLOT_W-1:0] slot_in;
    integer i;
    begin
      select_read = {(TABLE_W + SLOT_W + 2) {1'b0}};
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        if (onehot[i]) begin
          select_read = select_read | {addr[i*TABLE_W+:TABLE_W], discard[i], free[i],
                                       slot_in[i*SLOT_W+:SLOT_W]};
        end
      end
    end
  endfunction

  assign {read_addr, read_discard, read_free, read_slot} = select_read(
      grant, rd_addr, rd_discard, rd_free_slot, rd_slot
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= read_any;
      b_valid_reg <= a_valid_reg && !a_discard_reg;
    end
  end

  always @(posedge clk) begin
    a_discard_reg <= read_discard;
    a_free_reg    <= read_free;
    a_slot_reg    <= read_slot;
    a_port_reg    <= grant;
    b_port_reg    <= a_port_reg;
    b_row_reg     <= table_line[LINE_W-1:ROW_ADDR_W];
  end

  assign out_valid       = b_valid_reg;
  assign out_port        = b_port_reg;
  assign free_line       = a_valid_reg ? a_port_reg : {NUM_PORTS{1'b0}};
  assign free_slot       = (a_valid_reg && a_free_reg) ? a_port_reg : {NUM_PORTS{1'b0}};
  assign free_slot_valid = a_valid_reg && a_free_reg;
  assign free_slot_index = a_slot_reg;

endmodule

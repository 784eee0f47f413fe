// ============================================================================
// trv_ram_1r1w.v : 1R1W RAM wrapper with registered read
// ============================================================================

module trv_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 512,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef TRV_ASAP7_MACROS
  // --------------------------------------------------------------------------
  // Macro tiling
  // --------------------------------------------------------------------------
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;
  localparam TOTAL_BITS = DEPTH * WIDTH;

  generate
    if (TOTAL_BITS > 4096) begin : g_macro
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? (ADDR_W - MACRO_ADDR_W) : 1;

      wire [COLS*MACRO_WIDTH-1:0] wr_data_padded;
      wire [ROWS*COLS*MACRO_WIDTH-1:0] row_data;
      reg [ROW_W-1:0] rd_row_reg;
      wire [MACRO_ADDR_W-1:0] wr_addr_low;
      wire [MACRO_ADDR_W-1:0] rd_addr_low;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;

      assign wr_data_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};

      if (ROWS > 1) begin : g_rows
        assign wr_addr_low = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_addr_low = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row
        assign wr_addr_low = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_addr_low = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row_tile
        for (col = 0; col < COLS; col = col + 1) begin : g_col_tile
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(row_data[(row*COLS+col)*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_en && (wr_row == row)),
              .ren_in   (rd_en && (rd_row == row)),
              .raddr_in (rd_addr_low),
              .waddr_in (wr_addr_low),
              .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end

      assign rd_data = row_data[rd_row_reg*COLS*MACRO_WIDTH+:WIDTH];
    end else begin : g_flops
`else
  generate
    begin : g_flops
`endif

      // ----------------------------------------------------------------------
      // Behavioural array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // A read of the word written in the same cycle returns the old word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule

// ============================================================================
// trv_fifo.v : synchronous flop FIFO with valid/ready ports
// ============================================================================

module trv_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter ADDR_W  = 2,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  reg  [  WIDTH-1:0] mem                                     [0:DEPTH-1];
  reg  [ ADDR_W-1:0] wr_ptr_reg;
  reg  [ ADDR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push;
  wire               pop;

  localparam integer DEPTH_COUNT = DEPTH;
  localparam integer LAST_INDEX = DEPTH_COUNT - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam [COUNT_W-1:0] FULL = DEPTH_COUNT[COUNT_W-1:0];

  assign in_ready  = (count_reg != FULL);
  assign out_valid = (count_reg != {COUNT_W{1'b0}});
  assign out_data  = mem[rd_ptr_reg];
  assign count     = count_reg;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // Storage
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= in_data;
    end
  end

  // Pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule

// ============================================================================
// fakeregfile_128x64.v : register file macro model for gate level
// ============================================================================

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam DEPTH = 128;
  localparam WIDTH = 64;

  reg     [WIDTH-1:0] mem       [0:DEPTH-1];
  reg     [WIDTH-1:0] rdata_reg;
  integer             index;

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------
  // An unknown enable or address corrupts what it could have written, so that
  // a write still unresolved after reset shows up as X on a later read.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= {WIDTH{1'bx}};
    end else if (wen_in !== 1'b0) begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        mem[index] <= {WIDTH{1'bx}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // The word is sampled at the rising edge of rclk and held while ren_in is
  // low. A read of the word written on the same edge returns the old word,
  // because both ports sample the array before it changes.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_reg <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_reg <= {WIDTH{1'bx}};
    end
  end

  assign rdata_out = rdata_reg;

endmodule

// ============================================================================
// trv_dmar_freelist.v : free list of one reorder buffer bank
// ============================================================================

module trv_dmar_freelist #(
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter COPIES = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     push_valid,
    input  wire [       ADDR_W-1:0] push_line,
    input  wire                     pop,
    output wire                     head_valid,
    output wire [       ADDR_W-1:0] head_line,
    output wire [COPIES*ADDR_W-1:0] head_copy
);

  // ==========================================================================
  // Free map
  // ==========================================================================
  reg  [ DEPTH-1:0] free_reg;
  reg               head_valid_reg;
  reg  [ADDR_W-1:0] head_line_reg;

  // Each copy drives the write address of one macro row of the bank
  (* keep *)
  reg  [ADDR_W-1:0] head_copy_reg  [0:COPIES-1];

  wire [ DEPTH-1:0] pop_mask;
  wire [ DEPTH-1:0] push_mask;
  wire [ DEPTH-1:0] free_next;

  assign pop_mask  = pop ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << head_line_reg) : {DEPTH{1'b0}};
  assign push_mask = push_valid ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << push_line) : {DEPTH{1'b0}};
  assign free_next = (free_reg & ~pop_mask) | push_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {DEPTH{1'b1}};
    end else begin
      free_reg <= free_next;
    end
  end

  // ==========================================================================
  // Lowest free line
  // ==========================================================================
  // Searched in the next state of the map, so the head register is loaded
  // with a line freed or taken in this cycle accounted for
  wire              any_free;
  wire [ADDR_W-1:0] lowest_free;

  trv_first_set #(
      .WIDTH  (DEPTH),
      .INDEX_W(ADDR_W)
  ) u_lowest (
      .bits (free_next),
      .found(any_free),
      .index(lowest_free)
  );

  // ==========================================================================
  // Registered head
  // ==========================================================================
  // The head is loaded from the next state of the map, so the search stays
  // off the write address path of the buffer.
  integer copy;
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= any_free;
    end
    head_line_reg <= lowest_free;
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      head_copy_reg[copy] <= lowest_free;
    end
  end

  assign head_valid = head_valid_reg;
  assign head_line  = head_line_reg;

  genvar row;
  generate
    for (row = 0; row < COPIES; row = row + 1) begin : g_copy
      assign head_copy[row*ADDR_W+:ADDR_W] = head_copy_reg[row];
    end
  endgenerate

endmodule

// ============================================================================
// trv_obreq_parkroom.v : side queue room per wait class
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_parkroom #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // Entries taken and freed, each with its classes
    input wire               push,
    input wire [NUM_PORTS:0] push_mask,
    input wire               pop,
    input wire [NUM_PORTS:0] pop_mask,

    // Room for an entry with these classes
    input  wire [NUM_PORTS:0] ask_mask,
    output wire               ask_room
);

  localparam CLASSES = NUM_PORTS + 1;
  localparam COUNT_W = `TRV_OB_PARK_COUNT_W;
  localparam [COUNT_W-1:0] OWN = `TRV_OB_PARK_OWN;
  localparam [COUNT_W-1:0] SHARED = `TRV_OB_PARK_SHARED;

  reg     [COUNT_W-1:0] count_reg       [0:CLASSES-1];
  reg     [COUNT_W-1:0] count_next      [0:CLASSES-1];
  reg     [CLASSES-1:0] own_full_reg;
  reg     [COUNT_W-1:0] shared_free_reg;
  reg     [COUNT_W-1:0] shared_next;
  reg     [COUNT_W-1:0] ask_shared;
  integer               wait_class;

  // ==========================================================================
  // Entries per class
  // ==========================================================================
  always @* begin
    shared_next = {COUNT_W{1'b0}};
    for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
      count_next[wait_class] = count_reg[wait_class] +
          {{(COUNT_W - 1) {1'b0}}, push && push_mask[wait_class]} -
          {{(COUNT_W - 1) {1'b0}}, pop && pop_mask[wait_class]};
      if (count_next[wait_class] > OWN) begin
        shared_next = shared_next + count_next[wait_class] - OWN;
      end
    end
  end

  // The state that an admission reads is kept in flops
  always @(posedge clk) begin
    if (!rst_n) begin
      own_full_reg    <= {CLASSES{1'b0}};
      shared_free_reg <= SHARED;
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class] <= {COUNT_W{1'b0}};
      end
    end else begin
      shared_free_reg <= SHARED - shared_next;
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class]    <= count_next[wait_class];
        own_full_reg[wait_class] <= (count_next[wait_class] >= OWN);
      end
    end
  end

  // ==========================================================================
  // Room
  // ==========================================================================
  // Each class of the entry whose own entries are used up takes a shared one
  always @* begin
    ask_shared = {COUNT_W{1'b0}};
    for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
      ask_shared = ask_shared + {{(COUNT_W - 1) {1'b0}}, ask_mask[wait_class] && own_full_reg[wait_class]};
    end
  end

  assign ask_room = (ask_shared <= shared_free_reg);

endmodule

// ============================================================================
// trv_obreq_parkroom.v : side queue room per wait wait_class
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_parkroom #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // Entries taken and freed, each with its wait wait_class
    input wire                      push,
    input wire [`TRV_OB_DEST_W-1:0] push_class,
    input wire                      pop,
    input wire [`TRV_OB_DEST_W-1:0] pop_class,

    // Class may take one more entry
    output reg [NUM_PORTS:0] room
);

  localparam CLASSES = NUM_PORTS + 1;
  localparam COUNT_W = `TRV_OB_PARK_COUNT_W;
  localparam [COUNT_W-1:0] OWN = `TRV_OB_PARK_OWN;
  localparam [COUNT_W-1:0] SHARED = `TRV_OB_PARK_SHARED;

  reg     [COUNT_W-1:0] count_reg  [0:CLASSES-1];
  reg     [COUNT_W-1:0] count_next [0:CLASSES-1];
  reg     [COUNT_W-1:0] shared_next;
  integer               wait_class;

  // ==========================================================================
  // Entries per wait_class
  // ==========================================================================
  always @* begin
    shared_next = {COUNT_W{1'b0}};
    for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
      count_next[wait_class] = count_reg[wait_class] +
          {{(COUNT_W - 1) {1'b0}}, push && (push_class == wait_class[`TRV_OB_DEST_W-1:0])} -
          {{(COUNT_W - 1) {1'b0}}, pop && (pop_class == wait_class[`TRV_OB_DEST_W-1:0])};
      if (count_next[wait_class] > OWN) begin
        shared_next = shared_next + count_next[wait_class] - OWN;
      end
    end
  end

  // Room is kept in flops, so the admission that reads it starts from them
  always @(posedge clk) begin
    if (!rst_n) begin
      room <= {CLASSES{1'b1}};
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class] <= count_next[wait_class];
        room[wait_class]      <= (count_next[wait_class] < OWN) || (shared_next < SHARED);
      end
    end
  end

endmodule

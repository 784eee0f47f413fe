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

    // Entries taken and freed, each with its one-hot class
    input wire               push,
    input wire [NUM_PORTS:0] push_mask,
    input wire               pop,
    input wire [NUM_PORTS:0] pop_mask,

    // Room for an entry of this class
    input  wire [NUM_PORTS:0] ask_mask,
    output wire               ask_room,

    // Room of every class, from flops
    output wire [NUM_PORTS:0] class_room
);

  localparam CLASSES = NUM_PORTS + 1;
  localparam CHOICES = CLASSES + 1;
  localparam COUNT_W = `TRV_OB_PARK_COUNT_W;
  localparam [COUNT_W-1:0] OWN = `TRV_OB_PARK_OWN;
  localparam [COUNT_W-1:0] SHARED = `TRV_OB_PARK_SHARED;
  localparam [COUNT_W-1:0] ONE = 1;

  reg [COUNT_W-1:0] count_reg    [0:CLASSES-1];
  reg [CLASSES-1:0] own_full_reg;
  reg [CLASSES-1:0] over_own_reg;
  reg [COUNT_W-1:0] shared_reg;
  reg [CLASSES-1:0] room_reg;
  reg               pop_reg;
  reg [CLASSES-1:0] pop_mask_reg;

  // ==========================================================================
  // Freed entries
  // ==========================================================================
  // The pop is taken into a flop before it reaches the counts, so an entry
  // frees its room one cycle after it leaves. The pop follows the tag search
  // and the side queue turn, and is too late for the room flops directly.
  always @(posedge clk) begin
    if (!rst_n) begin
      pop_reg      <= 1'b0;
      pop_mask_reg <= {CLASSES{1'b0}};
    end else begin
      pop_reg      <= pop;
      pop_mask_reg <= pop_mask;
    end
  end

  // ==========================================================================
  // Next state for each pushed class
  // ==========================================================================
  // Choice CLASSES is no push. The push comes late, so it only selects one
  // of the precomputed states at the flops.
  reg     [CHOICES*CLASSES*COUNT_W-1:0] count_next;
  reg     [        CHOICES*CLASSES-1:0] own_full_next;
  reg     [        CHOICES*CLASSES-1:0] over_own_next;
  reg     [        CHOICES*COUNT_W-1:0] shared_next;
  reg     [        CHOICES*CLASSES-1:0] room_next;
  reg     [                COUNT_W-1:0] class_next;
  reg     [                COUNT_W-1:0] shared_choice;
  reg                                   push_hit;
  reg                                   pop_hit;
  reg                                   take;
  reg                                   give;
  integer                               choice;
  integer                               wait_class;

  always @* begin
    for (choice = 0; choice < CHOICES; choice = choice + 1) begin
      take = 1'b0;
      give = 1'b0;
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        push_hit = (choice == wait_class);
        pop_hit  = pop_reg && pop_mask_reg[wait_class];
        if (push_hit && !pop_hit && own_full_reg[wait_class]) begin
          take = 1'b1;
        end
        if (pop_hit && !push_hit && over_own_reg[wait_class]) begin
          give = 1'b1;
        end

        class_next = count_reg[wait_class];
        if (push_hit && !pop_hit) begin
          class_next = count_reg[wait_class] + ONE;
        end else if (pop_hit && !push_hit) begin
          class_next = count_reg[wait_class] - ONE;
        end
        count_next[(choice*CLASSES+wait_class)*COUNT_W+:COUNT_W] = class_next;
        own_full_next[choice*CLASSES+wait_class] = (class_next >= OWN);
        over_own_next[choice*CLASSES+wait_class] = (class_next > OWN);
      end

      shared_choice = shared_reg + {{(COUNT_W - 1) {1'b0}}, take} - {{(COUNT_W - 1) {1'b0}}, give};
      shared_next[choice*COUNT_W+:COUNT_W] = shared_choice;
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        room_next[choice*CLASSES+wait_class] =
            !own_full_next[choice*CLASSES+wait_class] || (shared_choice < SHARED);
      end
    end
  end

  // ==========================================================================
  // Room flops
  // ==========================================================================
  wire [CHOICES-1:0] select;
  reg  [CLASSES-1:0] own_full_pick;
  reg  [CLASSES-1:0] over_own_pick;
  reg  [CLASSES-1:0] room_pick;
  reg  [COUNT_W-1:0] shared_pick;
  reg  [COUNT_W-1:0] count_pick    [0:CLASSES-1];

  assign select = {!push, push_mask & {CLASSES{push}}};

  always @* begin
    own_full_pick = {CLASSES{1'b0}};
    over_own_pick = {CLASSES{1'b0}};
    room_pick     = {CLASSES{1'b0}};
    shared_pick   = {COUNT_W{1'b0}};
    for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
      count_pick[wait_class] = {COUNT_W{1'b0}};
    end
    for (choice = 0; choice < CHOICES; choice = choice + 1) begin
      own_full_pick = own_full_pick |
          (own_full_next[choice*CLASSES+:CLASSES] & {CLASSES{select[choice]}});
      over_own_pick = over_own_pick |
          (over_own_next[choice*CLASSES+:CLASSES] & {CLASSES{select[choice]}});
      room_pick = room_pick | (room_next[choice*CLASSES+:CLASSES] & {CLASSES{select[choice]}});
      shared_pick = shared_pick | (shared_next[choice*COUNT_W+:COUNT_W] & {COUNT_W{select[choice]}});
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_pick[wait_class] = count_pick[wait_class] |
            (count_next[(choice*CLASSES+wait_class)*COUNT_W+:COUNT_W] & {COUNT_W{select[choice]}});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      own_full_reg <= {CLASSES{1'b0}};
      over_own_reg <= {CLASSES{1'b0}};
      room_reg     <= {CLASSES{1'b1}};
      shared_reg   <= {COUNT_W{1'b0}};
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class] <= {COUNT_W{1'b0}};
      end
    end else begin
      own_full_reg <= own_full_pick;
      over_own_reg <= over_own_pick;
      room_reg     <= room_pick;
      shared_reg   <= shared_pick;
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class] <= count_pick[wait_class];
      end
    end
  end

  // ==========================================================================
  // Room
  // ==========================================================================
  assign class_room = room_reg;
  assign ask_room   = |(ask_mask & room_reg);

endmodule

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
    output reg                ask_room,

    // Room flops, for a caller that counts its own need
    output wire [  NUM_PORTS:0] own_full,
    output wire [NUM_PORTS+1:0] shared_fits
);

  localparam CLASSES = NUM_PORTS + 1;
  localparam COUNT_W = `TRV_OB_PARK_COUNT_W;
  localparam [COUNT_W-1:0] OWN = `TRV_OB_PARK_OWN;
  localparam [COUNT_W-1:0] SHARED = `TRV_OB_PARK_SHARED;
  localparam [COUNT_W-1:0] ONE = 1;

  localparam STROBES = 4;
  localparam FITS = CLASSES + 1;

  reg     [        COUNT_W-1:0] count_reg      [0:CLASSES-1];
  reg     [        CLASSES-1:0] own_full_reg;
  reg     [        CLASSES-1:0] over_own_reg;
  reg     [        COUNT_W-1:0] shared_reg;
  reg     [           FITS-1:0] shared_fits_reg;
  reg     [        COUNT_W-1:0] count_next     [0:STROBES*CLASSES-1];
  reg     [STROBES*CLASSES-1:0] own_full_next;
  reg     [STROBES*CLASSES-1:0] over_own_next;
  reg     [STROBES*COUNT_W-1:0] shared_next;
  reg     [   STROBES*FITS-1:0] shared_fits_next;
  reg     [        COUNT_W-1:0] class_next;
  reg                           push_hit;
  reg                           pop_hit;
  reg     [        COUNT_W-1:0] take_count;
  reg     [        COUNT_W-1:0] give_count;
  reg     [        COUNT_W-1:0] ask_count;
  wire    [                1:0] strobes;
  integer                       strobe;
  integer                       wait_class;
  integer                       need;

  // ==========================================================================
  // Entries per class
  // ==========================================================================
  // A push into a class whose own entries are used up takes a shared entry,
  // and a pop from a class above its own entries gives one back. The next
  // state is worked out for each value of push and pop, because both come
  // late (the pop follows a tag search), so they only select at the flops.
  always @* begin
    for (strobe = 0; strobe < STROBES; strobe = strobe + 1) begin
      take_count = {COUNT_W{1'b0}};
      give_count = {COUNT_W{1'b0}};
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        push_hit = strobe[0] && push_mask[wait_class];
        pop_hit  = strobe[1] && pop_mask[wait_class];
        if (push_hit && !pop_hit && own_full_reg[wait_class]) begin
          take_count = take_count + ONE;
        end
        if (pop_hit && !push_hit && over_own_reg[wait_class]) begin
          give_count = give_count + ONE;
        end

        class_next = count_reg[wait_class];
        if (push_hit && !pop_hit) begin
          class_next = count_reg[wait_class] + ONE;
        end else if (pop_hit && !push_hit) begin
          class_next = count_reg[wait_class] - ONE;
        end
        count_next[strobe*CLASSES+wait_class]    = class_next;
        own_full_next[strobe*CLASSES+wait_class] = (class_next >= OWN);
        over_own_next[strobe*CLASSES+wait_class] = (class_next > OWN);
      end
      shared_next[strobe*COUNT_W+:COUNT_W] = shared_reg + take_count - give_count;
      for (need = 0; need <= CLASSES; need = need + 1) begin
        shared_fits_next[strobe*FITS+need] =
            (shared_next[strobe*COUNT_W+:COUNT_W] + need[COUNT_W-1:0] <= SHARED);
      end
    end
  end

  assign strobes = {pop, push};

  always @(posedge clk) begin
    if (!rst_n) begin
      own_full_reg    <= {CLASSES{1'b0}};
      over_own_reg    <= {CLASSES{1'b0}};
      shared_reg      <= {COUNT_W{1'b0}};
      shared_fits_reg <= {FITS{1'b1}};
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class] <= {COUNT_W{1'b0}};
      end
    end else begin
      shared_reg      <= shared_next[strobes*COUNT_W+:COUNT_W];
      own_full_reg    <= own_full_next[strobes*CLASSES+:CLASSES];
      over_own_reg    <= over_own_next[strobes*CLASSES+:CLASSES];
      shared_fits_reg <= shared_fits_next[strobes*FITS+:FITS];
      for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
        count_reg[wait_class] <= count_next[strobes*CLASSES+wait_class];
      end
    end
  end

  // ==========================================================================
  // Room
  // ==========================================================================
  assign own_full    = own_full_reg;
  assign shared_fits = shared_fits_reg;

  // Each class of the entry whose own entries are used up needs a shared one
  always @* begin
    ask_count = {COUNT_W{1'b0}};
    for (wait_class = 0; wait_class < CLASSES; wait_class = wait_class + 1) begin
      ask_count = ask_count + {{(COUNT_W - 1) {1'b0}}, ask_mask[wait_class] && own_full_reg[wait_class]};
    end
    ask_room = 1'b0;
    for (need = 0; need <= CLASSES; need = need + 1) begin
      if (ask_count == need[COUNT_W-1:0]) begin
        ask_room = shared_fits_reg[need];
      end
    end
  end

endmodule

// ============================================================================
// trv_obreq_idord.v : per-ID destination tracking for response order
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_idord (
    input wire clk,
    input wire rst_n,

    // Bucket state of the request offered next, from flops
    input  wire                        check_load,
    input  wire [`TRV_OB_BUCKET_W-1:0] check_bucket,
    output reg                         check_busy,
    output reg  [  `TRV_OB_DEST_W-1:0] check_dest,

    // Request admitted
    input wire                        add_valid,
    input wire [`TRV_OB_BUCKET_W-1:0] add_bucket,
    input wire [  `TRV_OB_DEST_W-1:0] add_dest,

    // Last response beat accepted, and whether it was the last one owed
    input  wire                        remove_valid,
    input  wire [`TRV_OB_BUCKET_W-1:0] remove_bucket,
    output wire                        remove_last
);

  // One bucket per AXI ID, so an ID held behind a port that does not answer
  // never holds another ID with it
  localparam BUCKETS = `TRV_OB_BUCKETS;

  reg     [               7:0] count_reg[0:BUCKETS-1];
  reg     [`TRV_OB_DEST_W-1:0] dest_reg [0:BUCKETS-1];

  integer                      bucket;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
        count_reg[bucket] <= 8'd0;
        dest_reg[bucket]  <= {`TRV_OB_DEST_W{1'b0}};
      end
    end else begin
      if (remove_valid) begin
        count_reg[remove_bucket] <= count_reg[remove_bucket] - 8'd1;
      end
      if (add_valid) begin
        dest_reg[add_bucket] <= add_dest;
        if (remove_valid && (remove_bucket == add_bucket)) begin
          count_reg[add_bucket] <= count_reg[add_bucket];
        end else begin
          count_reg[add_bucket] <= count_reg[add_bucket] + 8'd1;
        end
      end
    end
  end

  reg     [BUCKETS-1:0] busy;
  integer               index;

  always @* begin
    for (index = 0; index < BUCKETS; index = index + 1) begin
      busy[index] = (count_reg[index] != 8'd0);
    end
  end

  assign remove_last = remove_valid && (count_reg[remove_bucket] == 8'd1);

  // ==========================================================================
  // State of the next request
  // ==========================================================================
  // The table is read one cycle ahead, for the request that the channel
  // offers next (check_load), or the state of the request still offered is
  // kept. Either follows the updates of the cycle, like the side queue's
  // copies, so the admission reads its bucket state from flops and never
  // waits for the lookup.
  reg  [`TRV_OB_BUCKET_W-1:0] held_bucket_reg;
  wire                        load_added;
  wire                        load_busy;
  wire [  `TRV_OB_DEST_W-1:0] load_dest;
  wire                        held_added;
  wire                        held_busy;
  wire [  `TRV_OB_DEST_W-1:0] held_dest;

  assign load_added = add_valid && (add_bucket == check_bucket);
  assign load_busy  = load_added ||
      (busy[check_bucket] && !(remove_last && (remove_bucket == check_bucket)));
  assign load_dest  = load_added ? add_dest : dest_reg[check_bucket];
  assign held_added = add_valid && (add_bucket == held_bucket_reg);
  assign held_busy  = held_added ||
      (check_busy && !(remove_last && (remove_bucket == held_bucket_reg)));
  assign held_dest  = held_added ? add_dest : check_dest;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_bucket_reg <= {`TRV_OB_BUCKET_W{1'b0}};
      check_busy      <= 1'b0;
      check_dest      <= {`TRV_OB_DEST_W{1'b0}};
    end else if (check_load) begin
      held_bucket_reg <= check_bucket;
      check_busy      <= load_busy;
      check_dest      <= load_dest;
    end else begin
      check_busy <= held_busy;
      check_dest <= held_dest;
    end
  end

endmodule

// ============================================================================
// trv_obreq_idord.v : per-ID destination tracking for response order
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_idord (
    input wire clk,
    input wire rst_n,

    // Bucket state of the decoded request
    input  wire [`TRV_OB_BUCKET_W-1:0] check_bucket,
    output wire                        check_busy,
    output wire [  `TRV_OB_DEST_W-1:0] check_dest,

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

  // The side queue keeps its own copy of the state of each held bucket, so
  // one lookup serves the channel
  reg     [BUCKETS-1:0] busy;
  integer               index;

  always @* begin
    for (index = 0; index < BUCKETS; index = index + 1) begin
      busy[index] = (count_reg[index] != 8'd0);
    end
  end

  assign check_busy  = busy[check_bucket];
  assign check_dest  = dest_reg[check_bucket];
  assign remove_last = remove_valid && (count_reg[remove_bucket] == 8'd1);

endmodule

// ============================================================================
// trv_ord_epoch.v : per-port epoch ring and destination counts
// ============================================================================

`include "trv_defs.vh"

module trv_ord_epoch (
    input wire clk,
    input wire rst_n,
    input wire relaxed,

    // Enqueue stage
    input  wire                     enq_take,
    input  wire                     enq_write,
    input  wire                     enq_msi,
    input  wire                     enq_barrier_kind,
    input  wire [              1:0] enq_dest,
    input  wire                     enq_ro,
    input  wire                     enq_ido,
    input  wire [`TRV_STREAM_W-1:0] enq_stream,
    output wire                     enq_hold,
    output wire                     enq_barrier,
    output wire [              7:0] enq_bseq,
    output wire [ `TRV_STREAMS-1:0] enq_smask,
    output wire [ `TRV_EPOCH_W-1:0] enq_ep,

    // Completed writes: master 0 B, master 1 B, peer acceptance
    input wire                     wc0_valid,
    input wire [ `TRV_EPOCH_W-1:0] wc0_epoch,
    input wire [`TRV_STREAM_W-1:0] wc0_stream,
    input wire                     wc1_valid,
    input wire [ `TRV_EPOCH_W-1:0] wc1_epoch,
    input wire [`TRV_STREAM_W-1:0] wc1_stream,
    input wire                     pc_valid,
    input wire [ `TRV_EPOCH_W-1:0] pc_epoch,
    input wire [`TRV_STREAM_W-1:0] pc_stream,

    // State read by the release checks
    output wire [                         7:0] old_seq,
    output wire [`TRV_EPOCHS*`TRV_STREAMS-1:0] nonzero
);

  localparam EPOCHS = `TRV_EPOCHS;
  localparam STREAMS = `TRV_STREAMS;
  localparam COUNTERS = EPOCHS * STREAMS;
  localparam CNT_W = 9;
  localparam SEQ_W = 8;
  localparam DESTS = 3;
  localparam DEST_PEER = 2;
  localparam [SEQ_W-1:0] RING_LAST = EPOCHS - 1;

  // ==========================================================================
  // State
  // ==========================================================================
  reg  [   SEQ_W-1:0] cur_reg;
  reg  [   SEQ_W-1:0] old_reg;
  reg  [   CNT_W-1:0] cnt_reg [0:COUNTERS-1];
  reg  [   CNT_W-1:0] dcnt_reg[   0:DESTS-1];
  reg  [   DESTS-1:0] uncovered_reg;
  wire [COUNTERS-1:0] nz;
  wire [  EPOCHS-1:0] nz_any;

  genvar c;
  generate
    for (c = 0; c < COUNTERS; c = c + 1) begin : g_nz
      assign nz[c] = (cnt_reg[c] != {CNT_W{1'b0}});
    end
    for (c = 0; c < EPOCHS; c = c + 1) begin : g_nz_any
      assign nz_any[c] = |nz[c*STREAMS+:STREAMS];
    end
  endgenerate

  assign old_seq = old_reg;
  assign nonzero = nz;

  // ==========================================================================
  // Enqueue decision
  // ==========================================================================
  wire             other_dest_busy;
  wire             write_barrier;
  wire             close;
  wire             full;
  wire [SEQ_W-1:0] cur_plus;

  assign other_dest_busy = ((enq_dest != 2'd0) && (dcnt_reg[0] != {CNT_W{1'b0}}))
                           || ((enq_dest != 2'd1) && (dcnt_reg[1] != {CNT_W{1'b0}}))
                           || ((enq_dest != 2'd2) && (dcnt_reg[DEST_PEER] != {CNT_W{1'b0}}));

  // A plain write is a barrier only while another destination still has
  // writes in flight, because same-destination writes share one AWID. It is
  // not one when a barrier write of all streams sits ahead of it in its own
  // queue and no write to another destination has been enqueued since, so a
  // run of writes to one master pays the B latency once.
  assign write_barrier = enq_write && !enq_msi && !enq_ro && !relaxed && other_dest_busy
                         && uncovered_reg[enq_dest];

  assign enq_barrier = enq_barrier_kind || write_barrier;
  assign close = enq_barrier && nz_any[cur_reg[`TRV_EPOCH_W-1:0]];
  assign cur_plus = cur_reg + 1'b1;
  assign full = ((cur_reg - old_reg) == RING_LAST);
  assign enq_hold = close && full;
  assign enq_bseq = close ? cur_plus : cur_reg;
  assign enq_ep = enq_bseq[`TRV_EPOCH_W-1:0];
  assign enq_smask = enq_ido ? ({{(STREAMS - 1) {1'b0}}, 1'b1} << enq_stream) : {STREAMS{1'b1}};

  // ==========================================================================
  // Uncovered writes per destination
  // ==========================================================================
  // Bit d is set by a write to another destination and cleared by a barrier
  // write to d that waits on every stream. It is never cleared by a B, which
  // can only cost a needless wait.
  wire             covering_write;
  wire [DESTS-1:0] dest_onehot;

  assign covering_write = enq_take && enq_write && enq_barrier && !enq_ido;
  assign dest_onehot = 3'b001 << enq_dest;

  always @(posedge clk) begin
    if (!rst_n) begin
      uncovered_reg <= {DESTS{1'b0}};
    end else if (enq_take && enq_write) begin
      uncovered_reg <= (uncovered_reg | ~dest_onehot) & ~(covering_write ? dest_onehot : {DESTS{1'b0}});
    end
  end

  // ==========================================================================
  // Sequence pointers
  // ==========================================================================
  wire retire;

  assign retire = (old_reg != cur_reg) && !nz_any[old_reg[`TRV_EPOCH_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_reg <= {SEQ_W{1'b0}};
      old_reg <= {SEQ_W{1'b0}};
    end else begin
      if (enq_take && close) begin
        cur_reg <= cur_plus;
      end
      if (retire) begin
        old_reg <= old_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Epoch counts
  // ==========================================================================
  // One adder per counter sums the enqueue and the three completions of the
  // cycle, so a counter never needs a bypass.
  wire                                  count_up;
  wire [`TRV_EPOCH_W+`TRV_STREAM_W-1:0] up_index;
  wire [`TRV_EPOCH_W+`TRV_STREAM_W-1:0] wc0_index;
  wire [`TRV_EPOCH_W+`TRV_STREAM_W-1:0] wc1_index;
  wire [`TRV_EPOCH_W+`TRV_STREAM_W-1:0] pc_index;

  assign count_up  = enq_take && enq_write;
  assign up_index  = {enq_ep, enq_stream};
  assign wc0_index = {wc0_epoch, wc0_stream};
  assign wc1_index = {wc1_epoch, wc1_stream};
  assign pc_index  = {pc_epoch, pc_stream};

  generate
    for (c = 0; c < COUNTERS; c = c + 1) begin : g_cnt
      wire inc = count_up && (up_index == c);
      wire dec0 = wc0_valid && (wc0_index == c);
      wire dec1 = wc1_valid && (wc1_index == c);
      wire decp = pc_valid && (pc_index == c);

      always @(posedge clk) begin
        if (!rst_n) begin
          cnt_reg[c] <= {CNT_W{1'b0}};
        end else if (inc || dec0 || dec1 || decp) begin
          cnt_reg[c] <= cnt_reg[c] + {{(CNT_W - 1) {1'b0}}, inc} - {{(CNT_W - 1) {1'b0}}, dec0}
                        - {{(CNT_W - 1) {1'b0}}, dec1} - {{(CNT_W - 1) {1'b0}}, decp};
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Destination counts
  // ==========================================================================
  wire [DESTS-1:0] dest_inc;
  wire [DESTS-1:0] dest_dec;

  assign dest_inc = count_up ? (3'b001 << enq_dest) : 3'b000;
  assign dest_dec = {pc_valid, wc1_valid, wc0_valid};

  generate
    for (c = 0; c < DESTS; c = c + 1) begin : g_dcnt
      always @(posedge clk) begin
        if (!rst_n) begin
          dcnt_reg[c] <= {CNT_W{1'b0}};
        end else if (dest_inc[c] != dest_dec[c]) begin
          dcnt_reg[c] <= dest_inc[c] ? dcnt_reg[c] + 1'b1 : dcnt_reg[c] - 1'b1;
        end
      end
    end
  endgenerate

endmodule

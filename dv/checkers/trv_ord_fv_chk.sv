// ============================================================================
// trv_ord_fv_chk.sv : inbound ordering and progress, simulation twin
// ============================================================================

`include "trv_defs.vh"

// The shadow below is updated in place inside one clocked process
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module trv_ord_fv_chk #(
    parameter int WAIT_LIMIT = 6
) (
    input wire clk,
    input wire rst_n,
    input wire relaxed,

    input wire                  ibd_valid,
    input wire                  ibd_ready,
    input wire [`TRV_IBD_W-1:0] ibd,

    input wire                  wr0_valid,
    input wire                  wr0_ready,
    input wire [`TRV_IBD_W-1:0] wr0_desc,
    input wire                  wr1_valid,
    input wire                  wr1_ready,
    input wire [`TRV_IBD_W-1:0] wr1_desc,
    input wire                  peer_valid,
    input wire                  peer_ready,
    input wire [`TRV_IBD_W-1:0] peer_desc,
    input wire                  np_valid,
    input wire                  np_ready,
    input wire                  np_leave,
    input wire                  cpl_valid,
    input wire                  cpl_ready,
    input wire                  intx_out,

    input wire                     wc0_valid,
    input wire [ `TRV_EPOCH_W-1:0] wc0_epoch,
    input wire [`TRV_STREAM_W-1:0] wc0_stream,
    input wire                     wc1_valid,
    input wire [ `TRV_EPOCH_W-1:0] wc1_epoch,
    input wire [`TRV_STREAM_W-1:0] wc1_stream,
    input wire                     pc_done_valid,

    input wire [                          `TRV_EPOCH_W-1:0] enq_ep,
    input wire [`TRV_EPOCHS*`TRV_STREAMS-1:0] nonzero,
    input wire [                                       2:0] epoch_uncovered
);

  // Writes in flight per port stay well below the ring size
  localparam int RING = 1024;
  localparam int DESTS = 3;

  typedef struct packed {
    logic        barrier;
    logic        plain;
    logic        hold;
    logic [1:0]  dest;
    logic        ido;
    logic [1:0]  stream;
    logic [31:0] prior;
    logic [63:0] addr;
  } entry_t;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Descriptor decode
  // ==========================================================================
  wire [ 1:0] in_class = ibd[`TRV_IBD_CLASS];
  wire [ 2:0] in_kind = ibd[`TRV_IBD_KIND];
  wire [ 2:0] in_dest = ibd[`TRV_IBD_DEST];
  wire [15:0] in_rid = ibd[`TRV_IBD_RID];
  wire        in_ro = ibd[`TRV_IBD_RO];
  wire        in_ido = ibd[`TRV_IBD_IDO];
  wire        in_posted = (in_class == `TRV_CLASS_P);
  wire        in_intx = in_posted && (in_kind == `TRV_PK_INTX);
  wire        in_msi = in_posted && (in_kind == `TRV_PK_MSI);
  wire        in_write = in_posted && !in_intx;
  wire        in_np = (in_class == `TRV_CLASS_NP);
  wire        in_cpl = (in_class == `TRV_CLASS_CPL);
  wire [ 1:0] in_dest_index = in_dest[`TRV_DEST_PEER_BIT] ? 2'd2 : {1'b0, in_dest[0]};
  wire        enq = ibd_valid && ibd_ready;

  // ==========================================================================
  // Shadow of writes in flight
  // ==========================================================================
  int unsigned written;
  int unsigned oldest;
  int unsigned oldest_stream[4];
  int unsigned oldest_dest[DESTS][4];
  bit [DESTS-1:0] uncovered;
  bit [1:0]    dest_of[RING];
  bit          complete_flag[RING];
  bit [1:0]    stream_of[RING];
  bit [`TRV_EPOCH_W-1:0] epoch_of[RING];
  bit [`TRV_EPOCH_W-1:0] counted_in[RING];
  int unsigned flight[`TRV_EPOCHS*`TRV_STREAMS];
  logic [`TRV_EPOCHS*`TRV_STREAMS-1:0] flight_nz;
  int unsigned dest_busy[DESTS];
  int unsigned dest_seq[DESTS][$];
  entry_t      dest_entry[DESTS][$];
  int unsigned issued_seq[2][$];
  int unsigned copy_seq[$];
  entry_t      np_queue[$];
  entry_t      cpl_queue[$];
  entry_t      intx_queue[$];
  bit          b0_match;
  bit          b1_match;

  // Heads of every queue, valid for the current cycle
  bit          np_head;
  bit          np_head_ok;
  bit          cpl_head;
  bit          cpl_head_ok;
  bit          intx_head;
  bit          intx_head_ok;
  bit   [ 2:0] dest_head;
  bit   [ 2:0] dest_head_ok;
  bit   [ 2:0] dest_head_go;
  logic [63:0] dest_head_addr[DESTS];

  // A plain write waits only for earlier writes to the other destinations
  function automatic bit waits_met(entry_t e);
    if (!e.barrier) return 1'b1;
    if (e.plain) begin
      for (int d = 0; d < DESTS; d++) begin
        if (d == int'(e.dest)) continue;
        for (int s = 0; s < 4; s++) begin
          if ((!e.ido || s == int'(e.stream)) && oldest_dest[d][s] < e.prior) return 1'b0;
        end
      end
      return 1'b1;
    end
    if (e.ido) return oldest_stream[e.stream] >= e.prior;
    return oldest >= e.prior;
  endfunction

  // The RTL holds a plain write for every earlier write while another
  // destination has writes in flight and no all-stream barrier write is ahead
  // of it in its own queue
  function automatic bit hold_met(entry_t e);
    if (!e.plain) return waits_met(e);
    if (!e.hold) return 1'b1;
    if (e.ido) return oldest_stream[e.stream] >= e.prior;
    return oldest >= e.prior;
  endfunction

  function automatic void complete(int unsigned seq, int dest);
    int unsigned slot;
    slot = int'(counted_in[seq%RING]) * `TRV_STREAMS + int'(stream_of[seq%RING]);
    complete_flag[seq%RING] = 1'b1;
    dest_busy[dest] = dest_busy[dest] - 1;
    flight[slot] = flight[slot] - 1;
  endfunction

  always @(posedge clk) begin
    entry_t e;
    int unsigned seq;
    bit other_busy;

    if (!rst_n) begin
      written = 0;
      oldest  = 0;
      for (int s = 0; s < 4; s++) oldest_stream[s] = 0;
      uncovered = '0;
      for (int d = 0; d < DESTS; d++) begin
        for (int s = 0; s < 4; s++) oldest_dest[d][s] = 0;
      end
      for (int c = 0; c < `TRV_EPOCHS * `TRV_STREAMS; c++) flight[c] = 0;
      for (int d = 0; d < DESTS; d++) begin
        dest_busy[d] = 0;
        dest_seq[d].delete();
        dest_entry[d].delete();
      end
      issued_seq[0].delete();
      issued_seq[1].delete();
      copy_seq.delete();
      np_queue.delete();
      cpl_queue.delete();
      intx_queue.delete();
      b0_match = 1'b1;
      b1_match = 1'b1;
    end else begin
      // Wait of a new TLP, judged on the state at the start of the cycle as
      // the RTL judges it
      other_busy = 1'b0;
      for (int d = 0; d < DESTS; d++) begin
        if (d != int'(in_dest_index) && dest_busy[d] != 0) other_busy = 1'b1;
      end
      e.barrier = in_np || in_intx || ((in_cpl || in_msi) && !in_ro)
                  || (in_write && !in_msi && !in_ro && !relaxed && other_busy);
      e.plain   = in_write && !in_msi;
      e.hold    = e.barrier && uncovered[in_dest_index];
      e.dest    = in_dest_index;
      e.ido     = in_ido;
      e.stream  = in_rid[1:0];
      e.prior  = written;
      e.addr    = ibd[`TRV_IBD_ADDR];

      // Issue
      if (wr0_valid && wr0_ready && dest_seq[0].size() != 0) begin
        epoch_of[dest_seq[0][0]%RING] = wr0_desc[`TRV_IBD_EPOCH];
        issued_seq[0].push_back(dest_seq[0].pop_front());
        void'(dest_entry[0].pop_front());
      end
      if (wr1_valid && wr1_ready && dest_seq[1].size() != 0) begin
        epoch_of[dest_seq[1][0]%RING] = wr1_desc[`TRV_IBD_EPOCH];
        issued_seq[1].push_back(dest_seq[1].pop_front());
        void'(dest_entry[1].pop_front());
      end
      if (peer_valid && peer_ready && dest_seq[2].size() != 0) begin
        copy_seq.push_back(dest_seq[2].pop_front());
        void'(dest_entry[2].pop_front());
      end

      // Completion, B in issue order per master and acceptance in queue order
      b0_match = 1'b1;
      b1_match = 1'b1;
      if (wc0_valid && issued_seq[0].size() != 0) begin
        seq = issued_seq[0].pop_front();
        b0_match = (stream_of[seq%RING] == wc0_stream) && (epoch_of[seq%RING] == wc0_epoch);
        complete(seq, 0);
      end
      if (wc1_valid && issued_seq[1].size() != 0) begin
        seq = issued_seq[1].pop_front();
        b1_match = (stream_of[seq%RING] == wc1_stream) && (epoch_of[seq%RING] == wc1_epoch);
        complete(seq, 1);
      end
      if (pc_done_valid && copy_seq.size() != 0) begin
        complete(copy_seq.pop_front(), 2);
      end

      // Queue pops
      // A dropped malformed request leaves without being offered
      if (np_leave && np_queue.size() != 0) void'(np_queue.pop_front());
      if (cpl_valid && cpl_ready && cpl_queue.size() != 0) void'(cpl_queue.pop_front());
      if (intx_out && intx_queue.size() != 0) void'(intx_queue.pop_front());

      // Enqueue
      if (enq) begin
        if (in_np) np_queue.push_back(e);
        if (in_cpl) cpl_queue.push_back(e);
        if (in_intx) intx_queue.push_back(e);
        if (in_write) begin
          complete_flag[written%RING] = 1'b0;
          stream_of[written%RING] = in_rid[1:0];
          dest_of[written%RING] = in_dest_index;
          if ((e.plain ? e.hold : e.barrier) && !in_ido) begin
            uncovered = (uncovered | ~(3'b001 << in_dest_index)) & ~(3'b001 << in_dest_index);
          end else begin
            uncovered = uncovered | ~(3'b001 << in_dest_index);
          end
          counted_in[written%RING] = enq_ep;
          seq = int'(enq_ep) * `TRV_STREAMS + int'(in_rid[1:0]);
          flight[seq] = flight[seq] + 1;
          dest_seq[in_dest_index].push_back(written);
          dest_entry[in_dest_index].push_back(e);
          dest_busy[in_dest_index] = dest_busy[in_dest_index] + 1;
          written = written + 1;
        end
      end

      // Oldest incomplete write, over all streams and per stream
      while (oldest < written && complete_flag[oldest%RING]) oldest = oldest + 1;
      for (int s = 0; s < 4; s++) begin
        while (oldest_stream[s] < written
               && (complete_flag[oldest_stream[s]%RING] || stream_of[oldest_stream[s]%RING] != s[1:0])) begin
          oldest_stream[s] = oldest_stream[s] + 1;
        end
        for (int d = 0; d < DESTS; d++) begin
          while (oldest_dest[d][s] < written
                 && (complete_flag[oldest_dest[d][s]%RING] || stream_of[oldest_dest[d][s]%RING] != s[1:0]
                     || dest_of[oldest_dest[d][s]%RING] != d[1:0])) begin
            oldest_dest[d][s] = oldest_dest[d][s] + 1;
          end
        end
      end
    end

    // Queue heads and epoch counts for the next cycle
    for (int c = 0; c < `TRV_EPOCHS * `TRV_STREAMS; c++) flight_nz[c] = (flight[c] != 0);
    np_head      = (np_queue.size() != 0);
    np_head_ok   = !np_head || waits_met(np_queue[0]);
    cpl_head     = (cpl_queue.size() != 0);
    cpl_head_ok  = !cpl_head || waits_met(cpl_queue[0]);
    intx_head    = (intx_queue.size() != 0);
    intx_head_ok = !intx_head || waits_met(intx_queue[0]);
    for (int d = 0; d < DESTS; d++) begin
      dest_head[d]      = (dest_entry[d].size() != 0);
      dest_head_ok[d]   = !dest_head[d] || waits_met(dest_entry[d][0]);
      dest_head_go[d]   = !dest_head[d] || hold_met(dest_entry[d][0]);
      dest_head_addr[d] = dest_head[d] ? dest_entry[d][0].addr : 64'd0;
    end
  end

  // ==========================================================================
  // Ordering
  // ==========================================================================
  a_np_order :
  assert property (disable iff (!rst_n) np_valid |-> np_head_ok);
  a_cpl_order :
  assert property (disable iff (!rst_n) cpl_valid |-> cpl_head_ok);
  a_intx_order :
  assert property (disable iff (!rst_n) intx_out |-> intx_head_ok);
  a_wr0_order :
  assert property (disable iff (!rst_n) wr0_valid |-> dest_head[0] && dest_head_ok[0]);
  a_wr1_order :
  assert property (disable iff (!rst_n) wr1_valid |-> dest_head[1] && dest_head_ok[1]);
  a_peer_order :
  assert property (disable iff (!rst_n) peer_valid |-> dest_head[2] && dest_head_ok[2]);

  // Every epoch count is nonzero exactly while a write of its epoch and
  // stream is in flight
  a_epoch_counts :
  assert property (disable iff (!rst_n) nonzero == flight_nz);

  // The uncovered bits of the epoch logic equal the shadow's
  a_uncovered :
  assert property (disable iff (!rst_n) epoch_uncovered == uncovered);

  // Each destination queue issues in enqueue order
  a_wr0_head :
  assert property (disable iff (!rst_n) wr0_valid |-> wr0_desc[`TRV_IBD_ADDR] == dest_head_addr[0]);
  a_wr1_head :
  assert property (disable iff (!rst_n) wr1_valid |-> wr1_desc[`TRV_IBD_ADDR] == dest_head_addr[1]);
  a_peer_head :
  assert property (disable iff (!rst_n) peer_valid |-> peer_desc[`TRV_IBD_ADDR] == dest_head_addr[2]);

  // Write completions name the epoch and stream of the oldest write issued
  a_wc0_match :
  assert property (disable iff (!rst_n) wc0_valid |=> b0_match);
  a_wc1_match :
  assert property (disable iff (!rst_n) wc1_valid |=> b1_match);

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A queue head whose waits are met is offered within WAIT_LIMIT cycles.
  // A dropped malformed request is never offered, so its leaving counts.
  wire [5:0] head_ready = {
    np_head && np_head_ok && !np_valid && !np_leave,
    cpl_head && cpl_head_ok && !cpl_valid,
    intx_head && intx_head_ok && !intx_out,
    dest_head[2] && dest_head_go[2] && !peer_valid,
    dest_head[1] && dest_head_go[1] && !wr1_valid,
    dest_head[0] && dest_head_go[0] && !wr0_valid
  };

  int unsigned age[6];

  always @(posedge clk) begin
    for (int q = 0; q < 6; q++) begin
      if (!rst_n || !head_ready[q]) age[q] <= 0;
      else age[q] <= age[q] + 1;
    end
  end

  genvar q;
  generate
    for (q = 0; q < 6; q++) begin : g_progress
      a_head_progress :
      assert property (disable iff (!rst_n) age[q] < WAIT_LIMIT);
    end
  endgenerate

endmodule

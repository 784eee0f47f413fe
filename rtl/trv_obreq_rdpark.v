// ============================================================================
// trv_obreq_rdpark.v : side queue of reads held for ID order
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_rdpark #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_running,

    // Room for a read at each port
    input  wire [  NUM_PORTS-1:0] port_free,
    input  wire [NUM_PORTS*7-1:0] port_blocks,
    input  wire [NUM_PORTS*7-1:0] port_beats,
    output reg  [  NUM_PORTS-1:0] port_waiting,

    // Updates of the order table
    input wire                        add_valid,
    input wire [`TRV_OB_BUCKET_W-1:0] add_bucket,
    input wire [  `TRV_OB_DEST_W-1:0] add_dest,
    input wire                        remove_last,
    input wire [`TRV_OB_BUCKET_W-1:0] remove_bucket,

    // Read that has to wait, with the state of its bucket
    input  wire                      push_valid,
    output wire                      push_ready,
    input  wire [ `TRV_OB_CMD_W-1:0] push_cmd,
    input  wire                      push_busy,
    input  wire [`TRV_OB_DEST_W-1:0] push_dest,
    input  wire                      push_starved,

    // Parked reads of one bucket
    input  wire [`TRV_OB_BUCKET_W-1:0] check_bucket,
    output reg                         check_parked,

    // Oldest read free to go, kept while shown to trv_regs and not taken
    input  wire                     keep,
    output wire                     out_turn,
    output wire                     out_valid,
    input  wire                     out_pop,
    output wire [`TRV_OB_CMD_W-1:0] out_cmd
);

  localparam DEPTH = `TRV_OB_PARK_DEPTH;
  localparam INDEX_W = `TRV_OB_PARK_INDEX_W;
  localparam COUNT_W = `TRV_OB_PARK_COUNT_W;
  localparam BUCKET_W = `TRV_OB_BUCKET_W;
  localparam DEST_W = `TRV_OB_DEST_W;
  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;
  localparam [DEST_W-1:0] DEST_LOCAL = NUM_PORTS[DEST_W-1:0];

  reg     [        DEPTH-1:0] valid_reg;
  reg     [`TRV_OB_CMD_W-1:0] cmd_reg        [0:DEPTH-1];
  reg     [      COUNT_W-1:0] count_reg;

  // Copy of the order table's state of each entry's bucket
  reg     [        DEPTH-1:0] busy_reg;
  reg     [       DEST_W-1:0] bucket_dest_reg [0:DEPTH-1];

  // Entry has found its port without room since it was parked
  reg     [        DEPTH-1:0] starved_reg;

  // ==========================================================================
  // Entries free to go
  // ==========================================================================
  reg     [     BUCKET_W-1:0] entry_bucket   [0:DEPTH-1];
  reg     [       DEST_W-1:0] entry_dest     [0:DEPTH-1];
  reg     [        DEPTH-1:0] entry_free;
  reg     [        DEPTH-1:0] older_same;
  reg     [        DEPTH-1:0] entry_room;
  reg     [        DEPTH-1:0] entry_go;
  reg     [              3:0] need_blocks;
  reg     [              8:0] need_beats;
  reg     [              6:0] have_blocks;
  reg     [              6:0] have_beats;
  reg     [    INDEX_W-1:0] free_pick;
  reg                         pick_found;
  reg     [    INDEX_W-1:0] pick_reg;
  reg                         turn_reg;
  wire    [    INDEX_W-1:0] pick;
  wire                        push;
  wire                        pop;
  reg     [`TRV_OB_KIND_W-1:0] kind;
  reg     [              1:0] port;
  integer                     entry;
  integer                     other;

  always @* begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      kind = cmd_reg[entry][`TRV_OB_CMD_KIND];
      port = cmd_reg[entry][`TRV_OB_CMD_PORT];
      entry_bucket[entry] = cmd_reg[entry][BUCKET_W-1:0];
      entry_dest[entry] = DEST_LOCAL;
      if (port_running[port[PORT_W-1:0]] &&
          ((kind == `TRV_OB_KIND_MEM) || (kind == `TRV_OB_KIND_CFG0) ||
           (kind == `TRV_OB_KIND_CFG1))) begin
        entry_dest[entry] = {1'b0, port};
      end

      need_blocks = (kind == `TRV_OB_KIND_MEM) ? cmd_reg[entry][`TRV_OB_CMD_NBLOCKS] : 4'd1;
      need_beats  = cmd_reg[entry][`TRV_OB_CMD_NBEATS];
      have_blocks = port_blocks[port[PORT_W-1:0]*7+:7];
      have_beats  = port_beats[port[PORT_W-1:0]*7+:7];
      entry_room[entry] = (entry_dest[entry] == DEST_LOCAL) ||
          (port_free[port[PORT_W-1:0]] && (have_blocks >= {3'd0, need_blocks}) &&
           ({2'b00, have_beats} >= need_beats));
    end

    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      older_same[entry] = 1'b0;
      for (other = 0; other < entry; other = other + 1) begin
        if (valid_reg[other] && (entry_bucket[other] == entry_bucket[entry])) begin
          older_same[entry] = 1'b1;
        end
      end
      entry_free[entry] = valid_reg[entry] && !older_same[entry] &&
          (!busy_reg[entry] || (bucket_dest_reg[entry] == entry_dest[entry]));
      entry_go[entry] = entry_free[entry] && entry_room[entry];
    end

    // A read that waits for room at its port and is free to go sends the
    // decoder's reads to that port into the side queue as well. Otherwise
    // each freed tag would go to the newest read, because the decoder sees
    // the room one cycle before the side queue's turn.
    port_waiting = {NUM_PORTS{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (entry_free[entry] && (entry_dest[entry] != DEST_LOCAL) &&
          (starved_reg[entry] || !entry_room[entry])) begin
        port_waiting[entry_dest[entry][PORT_W-1:0]] = 1'b1;
      end
    end

    pick_found = 1'b0;
    free_pick  = {INDEX_W{1'b0}};
    for (entry = DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (entry_go[entry]) begin
        pick_found = 1'b1;
        free_pick  = entry[INDEX_W-1:0];
      end
    end

    check_parked = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (valid_reg[entry] && (entry_bucket[entry] == check_bucket)) begin
        check_parked = 1'b1;
      end
    end
  end

  // The pick is registered, so the admission and the address ready see the
  // side queue's turn from flops, and it is checked again when it is used. A
  // pop moves entries, so no turn follows it directly.
  assign pick       = pick_reg;
  assign out_turn   = turn_reg;
  assign out_valid  = turn_reg && entry_free[pick_reg];
  assign out_cmd    = cmd_reg[pick_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
      pick_reg <= {INDEX_W{1'b0}};
    end else if (!keep) begin
      turn_reg <= pick_found && !pop;
      pick_reg <= free_pick;
    end
  end

  assign push_ready = (count_reg != DEPTH[COUNT_W-1:0]);

  // ==========================================================================
  // Bucket state updates
  // ==========================================================================
  // An entry's bucket takes no new request while the entry waits, except
  // from the side queue itself, so the copies follow the table exactly.
  reg  [   DEPTH-1:0] busy_next;
  reg  [   DEPTH-1:0] starved_next;
  reg  [  DEST_W-1:0] dest_next      [0:DEPTH-1];
  wire [BUCKET_W-1:0] push_bucket;
  wire                push_added;
  wire                push_busy_next;
  wire [  DEST_W-1:0] push_dest_next;

  always @* begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      busy_next[entry] = (add_valid && (add_bucket == entry_bucket[entry])) ||
          (busy_reg[entry] && !(remove_last && (remove_bucket == entry_bucket[entry])));
      dest_next[entry] = (add_valid && (add_bucket == entry_bucket[entry])) ?
          add_dest : bucket_dest_reg[entry];
      starved_next[entry] = starved_reg[entry] || (entry_free[entry] && !entry_room[entry]);
    end
  end

  assign push_bucket    = push_cmd[BUCKET_W-1:0];
  assign push_added     = add_valid && (add_bucket == push_bucket);
  assign push_busy_next = push_added ||
      (push_busy && !(remove_last && (remove_bucket == push_bucket)));
  assign push_dest_next = push_added ? add_dest : push_dest;

  // ==========================================================================
  // Storage, oldest first
  // ==========================================================================
  wire [COUNT_W-1:0] push_slot;

  assign push      = push_valid && push_ready;
  assign pop       = out_pop && out_valid;
  assign push_slot = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};

  // A pop closes the gap by moving every younger entry down one place
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      busy_reg  <= {DEPTH{1'b0}};
      starved_reg <= {DEPTH{1'b0}};
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        bucket_dest_reg[entry] <= {DEST_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        busy_reg[entry]        <= busy_next[entry];
        bucket_dest_reg[entry] <= dest_next[entry];
        starved_reg[entry]     <= starved_next[entry];
        if (pop && (entry >= pick)) begin
          valid_reg[entry]       <= (entry + 1 < DEPTH) ? valid_reg[(entry+1)%DEPTH] : 1'b0;
          busy_reg[entry]        <= busy_next[(entry+1)%DEPTH];
          bucket_dest_reg[entry] <= dest_next[(entry+1)%DEPTH];
          starved_reg[entry]     <= starved_next[(entry+1)%DEPTH];
        end
        if (push && (entry[COUNT_W-1:0] == push_slot)) begin
          valid_reg[entry]       <= 1'b1;
          busy_reg[entry]        <= push_busy_next;
          bucket_dest_reg[entry] <= push_dest_next;
          starved_reg[entry]     <= push_starved;
        end
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (pop && (entry >= pick) && (entry + 1 < DEPTH)) begin
        cmd_reg[entry] <= cmd_reg[(entry+1)%DEPTH];
      end
      if (push && (entry[COUNT_W-1:0] == push_slot)) begin
        cmd_reg[entry] <= push_cmd;
      end
    end
  end

endmodule

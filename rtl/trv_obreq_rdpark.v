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

    // Read that has to wait, with the state of its bucket and its class
    input  wire                      push_valid,
    output wire                      push_ready,
    input  wire [ `TRV_OB_CMD_W-1:0] push_cmd,
    input  wire                      push_busy,
    input  wire [`TRV_OB_DEST_W-1:0] push_dest,
    input  wire                      push_starved,
    input  wire [     NUM_PORTS:0] push_mask,

    // Parked reads of the bucket of the request offered next, and their wait
    // class, from flops
    input  wire                        check_load,
    input  wire [`TRV_OB_BUCKET_W-1:0] check_bucket,
    output reg                         check_parked,
    output reg  [       NUM_PORTS:0] check_mask,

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

  // One-hot wait class of each entry
  reg     [      NUM_PORTS:0] mask_reg        [0:DEPTH-1];

  // ==========================================================================
  // Entries free to go
  // ==========================================================================
  reg     [     BUCKET_W-1:0] entry_bucket   [0:DEPTH-1];
  reg     [       DEST_W-1:0] entry_dest     [0:DEPTH-1];
  reg     [              3:0] entry_blocks   [0:DEPTH-1];
  reg     [              8:0] entry_beats    [0:DEPTH-1];
  reg     [        DEPTH-1:0] entry_free;
  reg     [        DEPTH-1:0] older_same;
  reg     [        DEPTH-1:0] older_short;
  reg     [        DEPTH-1:0] entry_room;
  reg     [        DEPTH-1:0] entry_go;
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
  reg                         waiting_marked;
  reg                         waiting_free;
  reg                         waiting_short;
  integer                     entry;
  integer                     other;
  integer                     target;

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

      entry_blocks[entry] = (kind == `TRV_OB_KIND_MEM) ? cmd_reg[entry][`TRV_OB_CMD_NBLOCKS] : 4'd1;
      entry_beats[entry]  = cmd_reg[entry][`TRV_OB_CMD_NBEATS];
      have_blocks = port_blocks[port[PORT_W-1:0]*7+:7];
      have_beats  = port_beats[port[PORT_W-1:0]*7+:7];
      entry_room[entry] = (entry_dest[entry] == DEST_LOCAL) ||
          (port_free[port[PORT_W-1:0]] && (have_blocks >= {3'd0, entry_blocks[entry]}) &&
           ({2'b00, have_beats} >= entry_beats[entry]));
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
    end

    // A read to a port goes only after every older read to that port that is
    // free by its ID and still lacks room, so a large read is not passed
    // over by the smaller reads behind it
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      older_short[entry] = 1'b0;
      for (other = 0; other < entry; other = other + 1) begin
        if (entry_free[other] && !entry_room[other] && (entry_dest[other] == entry_dest[entry])) begin
          older_short[entry] = 1'b1;
        end
      end
      entry_go[entry] = entry_free[entry] && entry_room[entry] && !older_short[entry];
    end

    // A read that waits for room at its port and is free to go sends the
    // decoder's reads to that port into the side queue as well. Otherwise
    // each freed tag would go to the newest read, because the decoder sees
    // the room one cycle before the side queue's turn. The entries of each
    // port that would be free while it runs are found from flops, and each
    // port's room is compared with those entries alone, so that the room
    // inputs reach the decoder's admission without the port select of every
    // entry and port_running comes last.
    for (target = 0; target < NUM_PORTS; target = target + 1) begin
      waiting_marked = 1'b0;
      waiting_free   = 1'b0;
      waiting_short  = 1'b0;
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        kind = cmd_reg[entry][`TRV_OB_CMD_KIND];
        port = cmd_reg[entry][`TRV_OB_CMD_PORT];
        if (valid_reg[entry] && !older_same[entry] && ({1'b0, port} == target[DEST_W-1:0]) &&
            ((kind == `TRV_OB_KIND_MEM) || (kind == `TRV_OB_KIND_CFG0) ||
             (kind == `TRV_OB_KIND_CFG1)) &&
            (!busy_reg[entry] || (bucket_dest_reg[entry] == target[DEST_W-1:0]))) begin
          waiting_free = 1'b1;
          if (starved_reg[entry]) begin
            waiting_marked = 1'b1;
          end
          // Compares split in high and low parts, because the room comes late
          have_blocks = port_blocks[target*7+:7];
          have_beats  = port_beats[target*7+:7];
          if (((have_blocks[6:4] == 3'd0) && (have_blocks[3:0] < entry_blocks[entry])) ||
              (entry_beats[entry][8:7] != 2'd0) ||
              (have_beats[6:4] < entry_beats[entry][6:4]) ||
              ((have_beats[6:4] == entry_beats[entry][6:4]) &&
               (have_beats[3:0] < entry_beats[entry][3:0]))) begin
            waiting_short = 1'b1;
          end
        end
      end
      port_waiting[target] = port_running[target] &&
          (waiting_marked || waiting_short || (waiting_free && !port_free[target]));
    end

    pick_found = 1'b0;
    free_pick  = {INDEX_W{1'b0}};
    for (entry = DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (entry_go[entry]) begin
        pick_found = 1'b1;
        free_pick  = entry[INDEX_W-1:0];
      end
    end

  end

  // The turn is checked again on the picked entry alone, for the port
  // running and stopped, so that port_running passes one select and not the
  // check of every entry
  reg [`TRV_OB_KIND_W-1:0] pick_kind;
  reg [               1:0] pick_port;
  reg                      pick_to_port;
  reg                      pick_ready_running;
  reg                      pick_ready_stopped;
  reg                      pick_entry_free;

  always @* begin
    pick_kind    = cmd_reg[pick_reg][`TRV_OB_CMD_KIND];
    pick_port    = cmd_reg[pick_reg][`TRV_OB_CMD_PORT];
    pick_to_port = (pick_kind == `TRV_OB_KIND_MEM) || (pick_kind == `TRV_OB_KIND_CFG0) ||
        (pick_kind == `TRV_OB_KIND_CFG1);
    pick_ready_running = valid_reg[pick_reg] && !older_same[pick_reg] &&
        (!busy_reg[pick_reg] ||
         (bucket_dest_reg[pick_reg] == (pick_to_port ? {1'b0, pick_port} : DEST_LOCAL)));
    pick_ready_stopped = valid_reg[pick_reg] && !older_same[pick_reg] &&
        (!busy_reg[pick_reg] || (bucket_dest_reg[pick_reg] == DEST_LOCAL));
    pick_entry_free = port_running[pick_port[PORT_W-1:0]] ? pick_ready_running :
        pick_ready_stopped;
  end

  // The pick is registered, so the admission and the address ready see the
  // side queue's turn from flops, and it is checked again when it is used. A
  // pop moves entries, so no turn follows it directly.
  assign pick       = pick_reg;
  assign out_turn   = turn_reg;
  assign out_valid  = turn_reg && pick_entry_free;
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

  // ==========================================================================
  // Room per wait class
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // A read asks with its class alone
  wire [NUM_PORTS:0] room_by_class;
  // verilator lint_on UNUSEDSIGNAL

  trv_obreq_parkroom #(
      .NUM_PORTS(NUM_PORTS)
  ) u_room (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_mask (push_mask),
      .pop       (pop),
      .pop_mask  (mask_reg[pick_reg]),
      .ask_mask  (push_mask),
      .ask_room  (push_ready),
      .class_room(room_by_class)
  );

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

  // A pop closes the gap by moving every younger entry down one place. A
  // request offered without room is still written into the free slot, which
  // stays invalid, so that only the valid bits and the counts wait for the
  // room of its class.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      busy_reg  <= {DEPTH{1'b0}};
      starved_reg <= {DEPTH{1'b0}};
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        bucket_dest_reg[entry] <= {DEST_W{1'b0}};
        mask_reg[entry]        <= {(NUM_PORTS + 1) {1'b0}};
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
          mask_reg[entry]        <= mask_reg[(entry+1)%DEPTH];
        end
        if (push_valid && (entry[COUNT_W-1:0] == push_slot)) begin
          valid_reg[entry]       <= push_ready;
          busy_reg[entry]        <= push_busy_next;
          bucket_dest_reg[entry] <= push_dest_next;
          starved_reg[entry]     <= push_starved;
          mask_reg[entry]        <= push_mask;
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
      if (push_valid && (entry[COUNT_W-1:0] == push_slot)) begin
        cmd_reg[entry] <= push_cmd;
      end
    end
  end

  // ==========================================================================
  // Bucket of the next request
  // ==========================================================================
  // The entries are compared one cycle ahead with the bucket of the request
  // that the channel offers next (check_load), or with that of the request
  // still offered, and the result follows this cycle's push and pop.
  reg  [BUCKET_W-1:0] held_bucket_reg;
  reg  [   DEPTH-1:0] load_hit;
  reg  [   DEPTH-1:0] held_hit;
  reg  [ NUM_PORTS:0] load_mask;
  reg  [ NUM_PORTS:0] held_mask;
  wire [   DEPTH-1:0] pick_bit;
  wire                load_pushed;
  wire                held_pushed;
  wire                load_parked;
  wire                held_parked;

  always @* begin
    load_mask = {(NUM_PORTS + 1) {1'b0}};
    held_mask = {(NUM_PORTS + 1) {1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      load_hit[entry] = valid_reg[entry] && (entry_bucket[entry] == check_bucket);
      held_hit[entry] = valid_reg[entry] && (entry_bucket[entry] == held_bucket_reg);
      if (load_hit[entry]) begin
        load_mask = load_mask | mask_reg[entry];
      end
      if (held_hit[entry]) begin
        held_mask = held_mask | mask_reg[entry];
      end
    end
  end

  // A pop empties the bucket when the pick is its only entry
  assign pick_bit    = {{(DEPTH - 1) {1'b0}}, 1'b1} << pick_reg;
  assign load_pushed = push && (push_bucket == check_bucket);
  assign held_pushed = push && (push_bucket == held_bucket_reg);
  assign load_parked = load_pushed ||
      ((load_hit != {DEPTH{1'b0}}) && !(pop && (load_hit == pick_bit)));
  assign held_parked = held_pushed ||
      ((held_hit != {DEPTH{1'b0}}) && !(pop && (held_hit == pick_bit)));

  always @(posedge clk) begin
    if (!rst_n) begin
      held_bucket_reg <= {BUCKET_W{1'b0}};
      check_parked    <= 1'b0;
      check_mask      <= {(NUM_PORTS + 1) {1'b0}};
    end else if (check_load) begin
      held_bucket_reg <= check_bucket;
      check_parked    <= load_parked;
      check_mask      <= load_pushed ? push_mask : load_mask;
    end else begin
      check_parked <= held_parked;
      check_mask   <= held_pushed ? push_mask : held_mask;
    end
  end

endmodule

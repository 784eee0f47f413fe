// ============================================================================
// trv_obreq_wrpark.v : side queue of writes held for ID order
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_wrpark #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_running,
    input wire [NUM_PORTS-1:0] port_free,

    // Updates of the order table
    input wire                        add_valid,
    input wire [`TRV_OB_BUCKET_W-1:0] add_bucket,
    input wire [  `TRV_OB_DEST_W-1:0] add_dest,
    input wire                        remove_last,
    input wire [`TRV_OB_BUCKET_W-1:0] remove_bucket,

    // State of the pushed write's bucket
    input wire                      push_busy,
    input wire [`TRV_OB_DEST_W-1:0] push_dest,

    // Checks of the decoded write, made one cycle ahead for the ID of the
    // request offered next
    input  wire                   check_load,
    input  wire [`TRV_S_ID_W-1:0] check_id,
    output reg                    check_parked,
    output wire [    NUM_PORTS:0] check_mask,
    output wire                   check_room,
    output wire                   check_merge,

    // Room of every wait class, from flops
    output wire [NUM_PORTS:0] class_room,

    // One-hot wait class of an entry created by either push
    input wire [NUM_PORTS:0] push_mask,

    // Posted write whose B waits, one cycle after its admission, and its
    // TLPs queued
    input wire                   run_push,
    input wire [`TRV_S_ID_W-1:0] run_id,
    input wire                   credit_valid,
    input wire [`TRV_S_ID_W-1:0] credit_id,

    // Write other than a posted one that waits, with its data and answer
    input wire                           cfg_push,
    input wire [`TRV_OB_PARK_KIND_W-1:0] cfg_push_kind,
    input wire [                    1:0] cfg_push_resp,
    input wire [        `TRV_S_ID_W-1:0] cfg_push_id,
    input wire                           cfg_push_type1,
    input wire [                    1:0] cfg_push_port,
    input wire [                   25:0] cfg_push_reg,
    input wire [                   31:0] cfg_push_data,
    input wire [                    3:0] cfg_push_strb,

    // Oldest such write free to go, and its turn from flops
    output wire                           cfg_turn,
    output wire                           cfg_valid,
    input  wire                           cfg_pop,
    output wire [`TRV_OB_PARK_KIND_W-1:0] cfg_kind,
    output wire [                    1:0] cfg_resp,
    output wire [        `TRV_S_ID_W-1:0] cfg_id,
    output wire                           cfg_type1,
    output wire [                    1:0] cfg_port,
    output wire [                   25:0] cfg_reg,
    output wire [                   31:0] cfg_data,
    output wire [                    3:0] cfg_strb,

    // B of the oldest run free to answer
    output wire                   b_valid,
    input  wire                   b_pop,
    output wire [`TRV_S_ID_W-1:0] b_id
);

  localparam DEPTH = `TRV_OB_PARK_DEPTH;
  localparam INDEX_W = `TRV_OB_PARK_INDEX_W;
  localparam COUNT_W = `TRV_OB_PARK_COUNT_W;
  localparam BUCKET_W = `TRV_OB_BUCKET_W;
  localparam DEST_W = `TRV_OB_DEST_W;
  localparam RUN_W = `TRV_OB_RUN_W;
  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;
  localparam [DEST_W-1:0] DEST_LOCAL = NUM_PORTS[DEST_W-1:0];
  localparam [RUN_W-1:0] RUN_FULL = {RUN_W{1'b1}};

  // ==========================================================================
  // Entries, oldest first
  // ==========================================================================
  // Control state
  reg     [      DEPTH-1:0] valid_reg;
  reg     [      DEPTH-1:0] run_reg;
  reg     [      RUN_W-1:0] pending_reg  [0:DEPTH-1];
  reg     [      RUN_W-1:0] ready_reg    [0:DEPTH-1];
  reg     [    COUNT_W-1:0] count_reg;

  // Copy of the order table's state of each entry's bucket
  reg     [      DEPTH-1:0] busy_reg;
  reg     [     DEST_W-1:0] bucket_dest_reg [0:DEPTH-1];

  // One-hot wait class, shared by the entries of one bucket
  reg     [    NUM_PORTS:0] mask_reg     [0:DEPTH-1];

  // Request fields
  reg     [`TRV_OB_PARK_KIND_W-1:0] kind_reg     [0:DEPTH-1];
  reg     [                    1:0] resp_reg     [0:DEPTH-1];
  reg     [`TRV_S_ID_W-1:0] id_reg       [0:DEPTH-1];
  reg                       type1_reg    [0:DEPTH-1];
  reg     [            1:0] port_reg     [0:DEPTH-1];
  reg     [           25:0] reg_reg      [0:DEPTH-1];
  reg     [           31:0] data_reg     [0:DEPTH-1];
  reg     [            3:0] strb_reg     [0:DEPTH-1];

  // ==========================================================================
  // Entries free to go
  // ==========================================================================
  reg     [   BUCKET_W-1:0] entry_bucket [0:DEPTH-1];
  reg     [     DEST_W-1:0] entry_dest   [0:DEPTH-1];
  reg     [      DEPTH-1:0] entry_tag;
  reg     [      DEPTH-1:0] entry_free;
  reg     [      DEPTH-1:0] older_same;
  reg     [      DEPTH-1:0] younger_same;
  reg     [    INDEX_W-1:0] free_pick;
  reg                       pick_found;
  reg     [    INDEX_W-1:0] pick_reg;
  reg                       turn_reg;
  wire    [    INDEX_W-1:0] pick;
  wire                      pick_free;
  reg                       remove;
  reg     [    INDEX_W-1:0] credit_index;
  reg                       credit_found;
  reg     [    INDEX_W-1:0] merge_index;
  reg                       run_merge;
  reg     [   BUCKET_W-1:0] run_bucket;
  integer                   entry;
  integer                   other;

  always @* begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      entry_bucket[entry] = id_reg[entry][BUCKET_W-1:0];
      entry_dest[entry]   = ((kind_reg[entry] == `TRV_OB_PARK_KIND_PORT) &&
                             port_running[port_reg[entry][PORT_W-1:0]]) ?
          {1'b0, port_reg[entry]} : DEST_LOCAL;
    end

    // A configuration write to a running port goes only while the port has
    // a free tag, so its turn never waits for one
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      entry_tag[entry] = (entry_dest[entry] == DEST_LOCAL) ||
          port_free[port_reg[entry][PORT_W-1:0]];
    end

    // A run answers once every earlier response of its bucket has left
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      older_same[entry]   = 1'b0;
      younger_same[entry] = 1'b0;
      for (other = 0; other < DEPTH; other = other + 1) begin
        if (valid_reg[other] && (entry_bucket[other] == entry_bucket[entry])) begin
          if (other < entry) begin
            older_same[entry] = 1'b1;
          end
          if (other > entry) begin
            younger_same[entry] = 1'b1;
          end
        end
      end
      if (run_reg[entry]) begin
        entry_free[entry] = valid_reg[entry] && !older_same[entry] &&
            !busy_reg[entry] && (ready_reg[entry] != {RUN_W{1'b0}});
      end else begin
        entry_free[entry] = valid_reg[entry] && !older_same[entry] && entry_tag[entry] &&
            (!busy_reg[entry] || (bucket_dest_reg[entry] == entry_dest[entry]));
      end
    end

    pick_found = 1'b0;
    free_pick  = {INDEX_W{1'b0}};
    for (entry = DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (entry_free[entry]) begin
        pick_found = 1'b1;
        free_pick  = entry[INDEX_W-1:0];
      end
    end

    // TLPs are queued in write order, so a credit belongs to the oldest run
    // of its ID that still has writes pending
    credit_found = 1'b0;
    credit_index = {INDEX_W{1'b0}};
    for (entry = DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (valid_reg[entry] && run_reg[entry] && (id_reg[entry] == credit_id) &&
          (pending_reg[entry] != {RUN_W{1'b0}})) begin
        credit_found = 1'b1;
        credit_index = entry[INDEX_W-1:0];
      end
    end

    // The held write is looked up again from flops when it is pushed, so the
    // decoded write's check never reaches the entries
    run_bucket  = run_id[BUCKET_W-1:0];
    run_merge   = 1'b0;
    merge_index = {INDEX_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (valid_reg[entry] && (entry_bucket[entry] == run_bucket) && !younger_same[entry]) begin
        merge_index = entry[INDEX_W-1:0];
        run_merge   = run_reg[entry] && (id_reg[entry] == run_id) &&
            ((pending_reg[entry] + ready_reg[entry]) != RUN_FULL);
      end
    end
  end

  // The turn is checked again on the picked entry alone, so the port state,
  // which comes from the inputs, passes one port select and not the check
  // of every entry
  reg              pick_older;
  reg [DEST_W-1:0] pick_dest;
  reg              pick_entry_free;

  always @* begin
    pick_older = older_same[pick_reg];
    pick_dest  = ((kind_reg[pick_reg] == `TRV_OB_PARK_KIND_PORT) &&
                  port_running[port_reg[pick_reg][PORT_W-1:0]]) ?
        {1'b0, port_reg[pick_reg]} : DEST_LOCAL;
    if (run_reg[pick_reg]) begin
      pick_entry_free = valid_reg[pick_reg] && !pick_older && !busy_reg[pick_reg] &&
          (ready_reg[pick_reg] != {RUN_W{1'b0}});
    end else begin
      pick_entry_free = valid_reg[pick_reg] && !pick_older &&
          ((pick_dest == DEST_LOCAL) || port_free[port_reg[pick_reg][PORT_W-1:0]]) &&
          (!busy_reg[pick_reg] || (bucket_dest_reg[pick_reg] == pick_dest));
    end
  end

  // The pick is registered, so the admission and the address ready see the
  // side queue's turn from flops, and it is checked again when it is used. A
  // removal moves entries, so no turn follows it directly.
  assign pick      = pick_reg;
  assign pick_free = turn_reg && pick_entry_free;
  assign cfg_turn  = turn_reg && !run_reg[pick];
  assign cfg_valid = pick_free && !run_reg[pick];
  assign b_valid   = pick_free && run_reg[pick];
  assign cfg_kind  = kind_reg[pick];
  assign cfg_resp  = resp_reg[pick];
  assign cfg_id    = id_reg[pick];
  assign cfg_type1 = type1_reg[pick];
  assign cfg_port  = port_reg[pick];
  assign cfg_reg   = reg_reg[pick];
  assign cfg_data  = data_reg[pick];
  assign cfg_strb  = strb_reg[pick];
  assign b_id      = id_reg[pick];

  // ==========================================================================
  // Update
  // ==========================================================================
  reg     [   DEPTH-1:0] valid_next;
  reg     [   DEPTH-1:0] run_next;
  reg     [   DEPTH-1:0] busy_next;
  reg     [  DEST_W-1:0] dest_next    [0:DEPTH-1];
  reg                    added;
  reg     [   RUN_W-1:0] pending_next [0:DEPTH-1];
  reg     [   RUN_W-1:0] ready_next   [0:DEPTH-1];
  reg     [ NUM_PORTS:0] mask_next    [0:DEPTH-1];
  reg                    merge;
  reg                    run_last;
  reg                    append;
  reg     [ COUNT_W-1:0] slot_kept;
  reg     [ COUNT_W-1:0] slot_moved;
  reg     [   DEPTH-1:0] at_slot;
  wire    [BUCKET_W-1:0] push_bucket;

  assign push_bucket = run_push ? run_id[BUCKET_W-1:0] : cfg_push_id[BUCKET_W-1:0];

  always @* begin
    // An entry's bucket takes no new request while the entry waits, except
    // from the side queue itself, so the copies follow the table exactly
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      added               = add_valid && (add_bucket == entry_bucket[entry]);
      valid_next[entry]   = valid_reg[entry];
      run_next[entry]     = run_reg[entry];
      pending_next[entry] = pending_reg[entry];
      ready_next[entry]   = ready_reg[entry];
      busy_next[entry]    = added ||
          (busy_reg[entry] && !(remove_last && (remove_bucket == entry_bucket[entry])));
      dest_next[entry]    = added ? add_dest : bucket_dest_reg[entry];
      mask_next[entry]    = mask_reg[entry];
    end

    // Counts first, then the removal that closes the gap
    if (credit_valid && credit_found) begin
      pending_next[credit_index] = pending_next[credit_index] - 1'b1;
      ready_next[credit_index]   = ready_next[credit_index] + 1'b1;
    end
    merge = run_push && run_merge;
    if (merge) begin
      pending_next[merge_index] = pending_next[merge_index] + 1'b1;
    end

    // A run leaves with its last B, unless a credit or a merge reaches it in
    // the same cycle. The test reads the registered counts, so the pops,
    // which come late, only gate it.
    run_last = (ready_reg[pick] == {{(RUN_W - 1) {1'b0}}, 1'b1}) &&
        (pending_reg[pick] == {RUN_W{1'b0}}) &&
        !(credit_valid && credit_found && (credit_index == pick)) &&
        !(merge && (merge_index == pick));
    if (b_valid && b_pop) begin
      ready_next[pick] = ready_next[pick] - 1'b1;
    end
    remove = (cfg_valid && cfg_pop) || (b_valid && b_pop && run_last);
    if (remove) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if ((entry >= pick) && (entry + 1 < DEPTH)) begin
          valid_next[entry]   = valid_next[(entry+1)%DEPTH];
          run_next[entry]     = run_next[(entry+1)%DEPTH];
          pending_next[entry] = pending_next[(entry+1)%DEPTH];
          ready_next[entry]   = ready_next[(entry+1)%DEPTH];
          busy_next[entry]    = busy_next[(entry+1)%DEPTH];
          dest_next[entry]    = dest_next[(entry+1)%DEPTH];
          mask_next[entry]    = mask_next[(entry+1)%DEPTH];
        end else if (entry >= pick) begin
          valid_next[entry] = 1'b0;
        end
      end
    end

    // The new entry goes behind the last one, which a removal moves down
    append     = (run_push && !run_merge) || cfg_push;
    slot_kept  = count_reg;
    slot_moved = count_reg - 1'b1;
    added      = add_valid && (add_bucket == push_bucket);
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      at_slot[entry] = append && (remove ? (entry[COUNT_W-1:0] == slot_moved) :
                                           (entry[COUNT_W-1:0] == slot_kept));
    end
    if (append) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (at_slot[entry]) begin
          valid_next[entry]   = 1'b1;
          run_next[entry]     = run_push;
          pending_next[entry] = {{(RUN_W - 1) {1'b0}}, run_push};
          ready_next[entry]   = {RUN_W{1'b0}};
          busy_next[entry]    = added ||
              (push_busy && !(remove_last && (remove_bucket == push_bucket)));
          dest_next[entry]    = added ? add_dest : push_dest;
          mask_next[entry]    = push_mask;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      run_reg   <= {DEPTH{1'b0}};
      busy_reg  <= {DEPTH{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      turn_reg  <= 1'b0;
      pick_reg  <= {INDEX_W{1'b0}};
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        pending_reg[entry]     <= {RUN_W{1'b0}};
        ready_reg[entry]       <= {RUN_W{1'b0}};
        bucket_dest_reg[entry] <= {DEST_W{1'b0}};
        mask_reg[entry]        <= {(NUM_PORTS + 1) {1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      run_reg   <= run_next;
      busy_reg  <= busy_next;
      turn_reg  <= pick_found && !remove;
      pick_reg  <= free_pick;
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, append} -
          {{(COUNT_W - 1) {1'b0}}, remove};
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        pending_reg[entry]     <= pending_next[entry];
        ready_reg[entry]       <= ready_next[entry];
        bucket_dest_reg[entry] <= dest_next[entry];
        mask_reg[entry]        <= mask_next[entry];
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (remove && (entry >= pick) && (entry + 1 < DEPTH)) begin
        kind_reg[entry]  <= kind_reg[(entry+1)%DEPTH];
        resp_reg[entry]  <= resp_reg[(entry+1)%DEPTH];
        id_reg[entry]    <= id_reg[(entry+1)%DEPTH];
        type1_reg[entry] <= type1_reg[(entry+1)%DEPTH];
        port_reg[entry]  <= port_reg[(entry+1)%DEPTH];
        reg_reg[entry]   <= reg_reg[(entry+1)%DEPTH];
        data_reg[entry]  <= data_reg[(entry+1)%DEPTH];
        strb_reg[entry]  <= strb_reg[(entry+1)%DEPTH];
      end
      if (at_slot[entry]) begin
        kind_reg[entry]  <= cfg_push_kind;
        resp_reg[entry]  <= cfg_push_resp;
        id_reg[entry]    <= run_push ? run_id : cfg_push_id;
        type1_reg[entry] <= cfg_push_type1;
        port_reg[entry]  <= cfg_push_port;
        reg_reg[entry]   <= cfg_push_reg;
        data_reg[entry]  <= cfg_push_data;
        strb_reg[entry]  <= cfg_push_strb;
      end
    end
  end

  // ==========================================================================
  // Room per wait class
  // ==========================================================================
  trv_obreq_parkroom #(
      .NUM_PORTS(NUM_PORTS)
  ) u_room (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (append),
      .push_mask (push_mask),
      .pop       (remove),
      .pop_mask  (mask_reg[pick]),
      .ask_mask  (check_mask),
      .ask_room  (check_room),
      .class_room(class_room)
  );

  // ==========================================================================
  // ID of the next write
  // ==========================================================================
  // The entries are compared one cycle ahead with the ID of the write that
  // the channel offers next (check_load), or with that of the write still
  // offered. Only whether the ID is parked and the place of its youngest
  // entry are kept, and both follow this cycle's removal and append, so the
  // class, the room and the merge are read from flops.
  reg  [`TRV_S_ID_W-1:0] held_id_reg;
  reg  [    INDEX_W-1:0] youngest_reg;
  reg  [      DEPTH-1:0] load_hit;
  reg  [      DEPTH-1:0] held_hit;
  reg  [    INDEX_W-1:0] load_youngest;
  reg  [    INDEX_W-1:0] held_youngest;
  reg  [    INDEX_W-1:0] append_index;
  wire [      DEPTH-1:0] pick_bit;
  wire                   load_appended;
  wire                   held_appended;
  wire                   load_parked;
  wire                   held_parked;
  wire [    INDEX_W-1:0] load_place;
  wire [    INDEX_W-1:0] held_place;

  always @* begin
    load_youngest = {INDEX_W{1'b0}};
    held_youngest = {INDEX_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      load_hit[entry] = valid_reg[entry] && (entry_bucket[entry] == check_id[BUCKET_W-1:0]);
      held_hit[entry] = valid_reg[entry] && (entry_bucket[entry] == held_id_reg[BUCKET_W-1:0]);
      if (load_hit[entry]) begin
        load_youngest = entry[INDEX_W-1:0];
      end
      if (held_hit[entry]) begin
        held_youngest = entry[INDEX_W-1:0];
      end
    end
    append_index = remove ? slot_moved[INDEX_W-1:0] : slot_kept[INDEX_W-1:0];
  end

  // A removal empties the ID when the pick is its only entry, and moves the
  // youngest entry down when the pick is older
  assign pick_bit      = {{(DEPTH - 1) {1'b0}}, 1'b1} << pick;
  assign load_appended = append && (push_bucket == check_id[BUCKET_W-1:0]);
  assign held_appended = append && (push_bucket == held_id_reg[BUCKET_W-1:0]);
  assign load_parked   = load_appended ||
      ((load_hit != {DEPTH{1'b0}}) && !(remove && (load_hit == pick_bit)));
  assign held_parked   = held_appended ||
      ((held_hit != {DEPTH{1'b0}}) && !(remove && (held_hit == pick_bit)));
  assign load_place    = load_appended ? append_index :
      (remove && (pick < load_youngest)) ? (load_youngest - 1'b1) : load_youngest;
  assign held_place    = held_appended ? append_index :
      (remove && (pick < held_youngest)) ? (held_youngest - 1'b1) : held_youngest;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_id_reg  <= {`TRV_S_ID_W{1'b0}};
      check_parked <= 1'b0;
      youngest_reg <= {INDEX_W{1'b0}};
    end else if (check_load) begin
      held_id_reg  <= check_id;
      check_parked <= load_parked;
      youngest_reg <= load_place;
    end else begin
      check_parked <= held_parked;
      youngest_reg <= held_place;
    end
  end

  // Every entry of one ID has the same class. A new posted write joins the
  // youngest entry of its ID when that is a run of the same ID with room.
  assign check_mask  = check_parked ? mask_reg[youngest_reg] : {(NUM_PORTS + 1) {1'b0}};
  assign check_merge = check_parked && run_reg[youngest_reg] &&
      (id_reg[youngest_reg] == held_id_reg) &&
      ((pending_reg[youngest_reg] + ready_reg[youngest_reg]) != RUN_FULL);

endmodule

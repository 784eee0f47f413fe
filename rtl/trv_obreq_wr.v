// ============================================================================
// trv_obreq_wr.v : s_axi write path, posted and configuration writes
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_wr #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_running,
    input wire [NUM_PORTS-1:0] err_mode,
    input wire [NUM_PORTS-1:0] port_write_free,

    // Decoded write
    input  wire                     cmd_valid,
    output wire                     cmd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Read-only fields of the shared request layout
    input  wire [`TRV_OB_CMD_W-1:0] cmd,
    // verilator lint_on UNUSEDSIGNAL
    // ID of the request offered once cmd is taken or while none is offered
    input  wire [  `TRV_S_ID_W-1:0] next_id,

    // s_axi W
    input  wire [`TRV_DATA_W-1:0] s_axi_wdata,
    input  wire [`TRV_STRB_W-1:0] s_axi_wstrb,
    input  wire                   s_axi_wvalid,
    output wire                   s_axi_wready,

    // Tag allocation for configuration writes
    output wire                  alloc_valid,
    output wire [           1:0] alloc_port,
    output wire [`TRV_S_ID_W-1:0] alloc_id,
    input  wire                  alloc_ready,
    input  wire [`TRV_TAG_W-1:0] alloc_tag,
    output wire                  cfg_queued,
    output wire [           1:0] cfg_queued_port,

    // Posted bursts whose TLPs are all queued, in write order
    output wire [NUM_PORTS-1:0] direct_done,
    input  wire                 posted_done,

    // Posted write answers and held runs
    output wire                   posted_b_valid,
    output wire [`TRV_S_ID_W-1:0] posted_b_id,
    input  wire                   posted_b_pop,
    output wire                   run_b_valid,
    output wire [`TRV_S_ID_W-1:0] run_b_id,
    input  wire                   run_b_pop,

    // Root port header writes
    output wire        cfg_valid,
    input  wire        cfg_ready,
    output wire [ 1:0] cfg_dev,
    output wire [ 9:0] cfg_reg,
    output wire [ 3:0] cfg_be,
    output wire [31:0] cfg_data,

    // Local answers
    output wire                   local_valid,
    output wire [`TRV_S_ID_W-1:0] local_id,
    output wire [            1:0] local_resp,
    input  wire                   local_pop,

    // B handshakes of counted answers for the order check
    input wire                         b_done,
    input wire [`TRV_OB_BUCKET_W-1:0] b_done_bucket,

    // Read request headers, merged into the TLP stream
    input  wire         rd_hdr_valid,
    output wire         rd_hdr_ready,
    input  wire [  1:0] rd_hdr_port,
    input  wire [127:0] rd_hdr_data,
    input  wire [  3:0] rd_hdr_last_dw,

    // TLP stream
    output wire                      out_valid,
    input  wire                      out_ready,
    output wire [               1:0] out_port,
    output wire                      out_np,
    output wire                      out_sop,
    output wire                      out_eop,
    output wire [   `TRV_DATA_W-1:0] out_data,
    output wire [`TRV_LAST_DW_W-1:0] out_last_dw,
    output wire                      out_burst_end
);

  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SCAN = 3'd1;
  localparam [2:0] STATE_CONFIG = 3'd2;
  localparam [2:0] STATE_REGS = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_PARK = 3'd5;
  localparam [2:0] STATE_STORED = 3'd6;
  localparam [2:0] STATE_STORED_REGS = 3'd7;
  localparam [`TRV_OB_DEST_W-1:0] DEST_LOCAL = NUM_PORTS[`TRV_OB_DEST_W-1:0];
  localparam integer POSTED_INDEX = NUM_PORTS + 1;
  localparam [`TRV_OB_DEST_W-1:0] DEST_POSTED = POSTED_INDEX[`TRV_OB_DEST_W-1:0];
  localparam LOCAL_W = `TRV_S_ID_W + 2;

  reg  [               2:0] state_reg;
  reg  [   `TRV_S_ID_W-1:0] id_reg;
  reg  [               1:0] port_reg;
  reg  [               9:0] reg_index_reg;
  reg  [               3:0] lane_reg;
  reg  [               8:0] beats_reg;
  reg  [               1:0] resp_reg;
  reg  [              95:0] config_hdr_reg;
  reg  [              31:0] stored_data_reg;
  reg  [               3:0] stored_strb_reg;
  reg                       parked_reg;
  reg  [`TRV_OB_PARK_KIND_W-1:0] park_kind_reg;
  wire [              31:0] lane_data;
  wire [               3:0] lane_strb;
  wire                      local_in_ready;

  // ==========================================================================
  // Request fields
  // ==========================================================================
  wire [   `TRV_S_ID_W-1:0] id;
  wire [`TRV_OB_KIND_W-1:0] kind;
  wire [               1:0] port;
  wire [ `TRV_S_ADDR_W-1:0] addr;
  wire                      running;
  wire                      is_config;
  wire                      to_port;
  wire                      is_mem;
  wire                      is_regs;
  wire                      starved;

  assign id        = cmd[`TRV_OB_CMD_ID];
  assign kind      = cmd[`TRV_OB_CMD_KIND];
  assign port      = cmd[`TRV_OB_CMD_PORT];
  assign addr      = cmd[`TRV_OB_CMD_ADDR];
  assign running   = port_running[port[PORT_W-1:0]];
  assign is_config = (kind == `TRV_OB_KIND_CFG0) || (kind == `TRV_OB_KIND_CFG1);
  assign is_mem    = running && (kind == `TRV_OB_KIND_MEM);
  assign to_port   = running && ((kind == `TRV_OB_KIND_MEM) || is_config);
  assign is_regs   = (kind == `TRV_OB_KIND_REGS);
  assign starved   = to_port && is_config && !port_write_free[port[PORT_W-1:0]];

  // ==========================================================================
  // Order check
  // ==========================================================================
  wire                                        check_busy;
  wire [                `TRV_OB_DEST_W-1:0] check_dest;
  wire [              `TRV_OB_BUCKET_W-1:0] bucket;
  wire [                `TRV_OB_DEST_W-1:0] dest;
  wire                                        add_valid;
  wire [              `TRV_OB_BUCKET_W-1:0] add_bucket;
  wire [                `TRV_OB_DEST_W-1:0] add_dest;
  wire                                        remove_last;
  wire                                        bucket_parked;
  wire [                         NUM_PORTS:0] parked_mask;
  wire                                        parked_room;
  wire                                        run_merge;
  wire [                         NUM_PORTS:0] class_room;
  wire                                        order_ok;
  wire                                        idle;
  wire                                        check_load;

  assign bucket   = id[`TRV_OB_BUCKET_W-1:0];
  assign dest     = is_mem ? DEST_POSTED : to_port ? {1'b0, port} : DEST_LOCAL;
  assign order_ok = !bucket_parked && (!check_busy || (check_dest == dest));
  assign idle     = (state_reg == STATE_IDLE);

  // ==========================================================================
  // Wait class
  // ==========================================================================
  localparam CODES = 1 << `TRV_OB_DEST_W;
  localparam [NUM_PORTS:0] OTHER_MASK = {1'b1, {NUM_PORTS{1'b0}}};

  wire                own_class;
  wire                owed_port;
  wire [ NUM_PORTS:0] owed_mask;
  wire [ NUM_PORTS:0] own_mask;
  wire [ NUM_PORTS:0] wait_mask;
  wire                own_room;
  wire                rest_room;
  wire [   CODES-1:0] room_by_code;
  reg  [ NUM_PORTS:0] wait_mask_reg;

  assign own_class = to_port && is_config;
  assign owed_port = check_busy && (check_dest != dest) && (check_dest < DEST_LOCAL);
  assign owed_mask = {{NUM_PORTS{1'b0}}, 1'b1} << check_dest;
  assign own_mask  = {{NUM_PORTS{1'b0}}, 1'b1} << port[PORT_W-1:0];
  assign wait_mask = bucket_parked ? parked_mask : owed_port ? owed_mask :
      own_class ? own_mask : OTHER_MASK;

  // The room is found for each destination that the order table can return,
  // because its lookup comes last. An owed port is the class itself.
  assign own_room  = class_room[{1'b0, port[PORT_W-1:0]}];
  assign rest_room = own_class ? own_room : class_room[NUM_PORTS];

  genvar code;
  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_room_code
      if (code < NUM_PORTS) begin : g_port
        assign room_by_code[code] = class_room[code];
      end else begin : g_other
        assign room_by_code[code] = rest_room;
      end
    end
  endgenerate

  // ==========================================================================
  // Side queue
  // ==========================================================================
  wire                   side_claim;
  wire                   side_valid;
  wire [`TRV_OB_PARK_KIND_W-1:0] side_kind;
  wire [            1:0] side_resp;
  wire [`TRV_S_ID_W-1:0] side_id;
  wire                   side_type1;
  wire [            1:0] side_port;
  wire [           25:0] side_reg;
  wire [           31:0] side_data;
  wire [            3:0] side_strb;
  wire                   side_running;
  wire                   side_fire;
  wire                   side_regs;
  wire                   side_local;
  wire                   credit_valid;
  wire [`TRV_S_ID_W-1:0] credit_id;
  reg                    credit_valid_reg;
  reg  [`TRV_S_ID_W-1:0] credit_id_reg;
  reg                    run_push_reg;
  wire                   cfg_push;
  reg                       held_busy_reg;
  reg  [`TRV_OB_DEST_W-1:0] held_dest_reg;

  assign side_running = (side_kind == `TRV_OB_PARK_KIND_PORT) &&
      port_running[side_port[PORT_W-1:0]];

  trv_obreq_wrpark #(
      .NUM_PORTS(NUM_PORTS)
  ) u_park (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_running  (port_running),
      .port_free     (port_write_free),
      .add_valid     (add_valid),
      .add_bucket    (add_bucket),
      .add_dest      (add_dest),
      .remove_last   (remove_last),
      .remove_bucket (b_done_bucket),
      .push_busy     (held_busy_reg),
      .push_dest     (held_dest_reg),
      .check_load    (check_load),
      .check_id      (next_id),
      .check_parked  (bucket_parked),
      .check_mask    (parked_mask),
      .check_room    (parked_room),
      .check_merge   (run_merge),
      .class_room    (class_room),
      .push_mask     (wait_mask_reg),
      .run_push      (run_push_reg),
      .run_id        (id_reg),
      .credit_valid  (credit_valid_reg),
      .credit_id     (credit_id_reg),
      .cfg_push      (cfg_push),
      .cfg_push_kind (park_kind_reg),
      .cfg_push_resp (resp_reg),
      .cfg_push_id   (id_reg),
      .cfg_push_type1(config_hdr_reg[24]),
      .cfg_push_port (port_reg),
      .cfg_push_reg  ({config_hdr_reg[95:80], config_hdr_reg[75:66]}),
      .cfg_push_data (lane_data),
      .cfg_push_strb (lane_strb),
      .cfg_turn      (side_claim),
      .cfg_valid     (side_valid),
      .cfg_pop       (side_fire || side_local || side_regs),
      .cfg_kind      (side_kind),
      .cfg_resp      (side_resp),
      .cfg_id        (side_id),
      .cfg_type1     (side_type1),
      .cfg_port      (side_port),
      .cfg_reg       (side_reg),
      .cfg_data      (side_data),
      .cfg_strb      (side_strb),
      .b_valid       (run_b_valid),
      .b_pop         (run_b_pop),
      .b_id          (run_b_id)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================
  // A parked write goes first. A posted write is sent at once and only its
  // B waits when its ID has earlier answers elsewhere. Any other write that
  // has to wait takes its W beats now and parks with its data or answer. A
  // configuration write whose port has no free tag parks the same way, so
  // it never holds the address channel for a port that does not answer. A
  // write without room in its wait class waits at the head of the
  // decoded request queue.
  wire side_turn;
  wire scan_taking;
  wire scan_active;
  wire posted_space;
  wire defer;
  wire park;
  wire park_single;
  wire fire;
  wire direct_fire;
  reg  [1:0] answer_resp;

  assign side_turn = idle && side_valid;
  assign defer = is_mem && !order_ok;
  assign park = (!is_mem && !order_ok) || starved;
  assign park_single = (to_port && is_config) || (is_regs && (cmd[`TRV_OB_CMD_NBEATS] == 9'd1));

  // The order check is repeated with the write's port as its destination, so
  // the lookup reaches the tag request through one compare
  assign alloc_valid = side_claim ? (side_turn && side_running) :
      (idle && cmd_valid && to_port && is_config && !starved && !bucket_parked &&
       (!check_busy || (check_dest == {1'b0, port})));
  assign alloc_port = side_claim ? side_port : port;
  assign alloc_id = side_claim ? side_id : id;
  assign side_fire = side_turn && side_running && alloc_ready;
  assign side_regs = side_turn && (side_kind == `TRV_OB_PARK_KIND_REGS);
  assign side_local = side_turn && !side_running && !side_regs && local_in_ready;

  // The outcome is worked out for each destination that the order table can
  // return, so its lookup, which comes last, only selects one
  wire             posted_ready;
  wire             fire_in_order;
  wire             fire_parked;
  wire [CODES-1:0] fire_by_code;

  assign posted_ready  = posted_space && !scan_active;
  assign fire_in_order = is_mem ? posted_ready : starved ? own_room :
      (to_port && is_config) ? alloc_ready : 1'b1;
  assign fire_parked   = is_mem ? (posted_ready && (run_merge || parked_room)) : parked_room;

  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_fire_code
      localparam [`TRV_OB_DEST_W-1:0] CODE = code;
      assign fire_by_code[code] = (dest == CODE) ? fire_in_order :
          (!is_mem || posted_ready) && room_by_code[code];
    end
  endgenerate

  assign fire = idle && !side_claim && cmd_valid &&
      (bucket_parked ? fire_parked : check_busy ? fire_by_code[check_dest] : fire_in_order);
  assign cmd_ready = fire;

  // A write admitted at once reaches the order table's update through its
  // own compare, like the tag request
  wire direct_ready;

  assign direct_ready = !starved && (is_mem ? posted_ready :
      (to_port && is_config) ? alloc_ready : 1'b1);
  assign direct_fire  = idle && !side_claim && cmd_valid && direct_ready && !bucket_parked &&
      (!check_busy || (check_dest == dest));

  // The run of a held posted write is pushed in the next cycle, from flops,
  // because the admission is too deep to reach the side queue entries. The
  // write is then in STATE_SCAN, so nothing else is decided before the push.
  always @(posedge clk) begin
    if (!rst_n) begin
      run_push_reg <= 1'b0;
    end else begin
      run_push_reg <= fire && defer;
    end
  end

  always @* begin
    answer_resp = `TRV_AXI_RESP_OKAY;
    if (kind == `TRV_OB_KIND_ERR) begin
      answer_resp = cmd[`TRV_OB_CMD_RESP];
    end else if (!err_mode[port[PORT_W-1:0]] && (kind == `TRV_OB_KIND_MEM)) begin
      answer_resp = `TRV_AXI_RESP_SLVERR;
    end
  end

  assign add_valid  = direct_fire || side_fire || side_local || side_regs;
  assign add_bucket = side_turn ? side_id[`TRV_OB_BUCKET_W-1:0] : bucket;
  assign add_dest   = side_turn ? (side_running ? {1'b0, side_port} : DEST_LOCAL) : dest;

  // The order state of the decoded write comes from flops, looked up one
  // cycle ahead for the request that follows
  assign check_load = !cmd_valid || cmd_ready;

  trv_obreq_idord u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .check_load   (check_load),
      .check_bucket (next_id[`TRV_OB_BUCKET_W-1:0]),
      .check_busy   (check_busy),
      .check_dest   (check_dest),
      .add_valid    (add_valid),
      .add_bucket   (add_bucket),
      .add_dest     (add_dest),
      .remove_valid (b_done),
      .remove_bucket(b_done_bucket),
      .remove_last  (remove_last)
  );

  // State of the bucket of a write that takes its W beats before it parks,
  // kept like the side queue's own entries
  wire [`TRV_OB_BUCKET_W-1:0] held_bucket;
  wire                        held_source_busy;
  wire [  `TRV_OB_DEST_W-1:0] held_source_dest;
  wire                        held_added;

  assign held_bucket      = fire ? bucket : id_reg[`TRV_OB_BUCKET_W-1:0];
  assign held_source_busy = fire ? check_busy : held_busy_reg;
  assign held_source_dest = fire ? check_dest : held_dest_reg;
  assign held_added       = add_valid && (add_bucket == held_bucket);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_busy_reg <= 1'b0;
      held_dest_reg <= {`TRV_OB_DEST_W{1'b0}};
    end else begin
      held_busy_reg <= held_added ||
          (held_source_busy && !(remove_last && (b_done_bucket == held_bucket)));
      held_dest_reg <= held_added ? add_dest : held_source_dest;
    end
  end

  // ==========================================================================
  // Posted write answers
  // ==========================================================================
  // Entries are in write order, like the bursts that finish them. A held
  // entry answers nothing here and moves its count to its run instead.
  localparam POSTED_W = 1 + `TRV_S_ID_W;
  localparam POSTED_COUNT_W = `TRV_OB_POSTED_ADDR_W + 1;

  wire                      posted_has;
  wire [      POSTED_W-1:0] posted_entry;
  wire                      posted_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed, the ready covers it
  wire [POSTED_COUNT_W-1:0] posted_count;
  // verilator lint_on UNUSEDSIGNAL
  reg  [POSTED_COUNT_W-1:0] finished_reg;
  wire                      finished_any;

  assign finished_any   = (finished_reg != {POSTED_COUNT_W{1'b0}});
  assign posted_b_valid = posted_has && !posted_entry[POSTED_W-1] && finished_any;
  assign posted_b_id    = posted_entry[`TRV_S_ID_W-1:0];
  assign credit_valid   = posted_has && posted_entry[POSTED_W-1] && finished_any;
  assign credit_id      = posted_entry[`TRV_S_ID_W-1:0];
  assign posted_pop     = credit_valid || (posted_b_valid && posted_b_pop);

  // The count reaches the run one cycle later, so the side queue's search for
  // the run starts from flops. The run keeps the write pending until then and
  // cannot leave in between.
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg <= 1'b0;
    end else begin
      credit_valid_reg <= credit_valid;
    end
  end

  always @(posedge clk) begin
    if (credit_valid) begin
      credit_id_reg <= credit_id;
    end
  end

  trv_fifo #(
      .WIDTH  (POSTED_W),
      .DEPTH  (`TRV_OB_POSTED_DEPTH),
      .ADDR_W (`TRV_OB_POSTED_ADDR_W),
      .COUNT_W(POSTED_COUNT_W)
  ) u_posted (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && is_mem),
      .in_ready (posted_space),
      .in_data  ({defer, id}),
      .out_valid(posted_has),
      .out_ready(posted_pop),
      .out_data (posted_entry),
      .count    (posted_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      finished_reg <= {POSTED_COUNT_W{1'b0}};
    end else begin
      finished_reg <= finished_reg + {{(POSTED_COUNT_W - 1) {1'b0}}, posted_done} -
          {{(POSTED_COUNT_W - 1) {1'b0}}, posted_pop};
    end
  end

  // ==========================================================================
  // Configuration write header
  // ==========================================================================
  reg  [31:0] dw0;
  reg  [31:0] dw1;
  reg  [31:0] dw2;
  wire        hdr_type1;
  wire [ 1:0] hdr_port;
  wire [25:0] hdr_target;

  assign hdr_type1  = side_turn ? side_type1 : (kind == `TRV_OB_KIND_CFG1);
  assign hdr_port   = side_turn ? side_port : port;
  assign hdr_target = side_turn ? side_reg : addr[27:2];

  always @* begin
    dw0               = 32'h0000_0000;
    dw1               = 32'h0000_0000;
    dw2               = 32'h0000_0000;
    dw0[`TRV_H0_FMT]  = `TRV_FMT_3DW_DATA;
    dw0[`TRV_H0_TYPE] = hdr_type1 ? `TRV_TYPE_CFG1 : `TRV_TYPE_CFG0;
    dw0[`TRV_H0_LEN]  = 10'd1;
    dw1[`TRV_H1_RID]  = {8'h00, 3'b000, hdr_port, 3'b000};
    dw1[`TRV_H1_TAG]  = alloc_tag;
    dw2[`TRV_H2_BUS]  = hdr_target[25:18];
    dw2[`TRV_H2_DEV]  = hdr_target[17:13];
    dw2[`TRV_H2_FUNC] = hdr_target[12:10];
    dw2[`TRV_H2_REG]  = hdr_target[9:0];
  end

  // ==========================================================================
  // Beat routing
  // ==========================================================================
  wire        scan_w_ready;
  wire        inject_ready;
  wire        inject_valid;
  wire        w_take;
  wire        last_beat;
  wire [ 3:0] slot_ptr;
  wire [ 4:0] free_ptr;
  wire        local_push;
  wire [31:0] inject_word;
  wire [ 3:0] inject_strb;
  wire        stored;

  assign stored = (state_reg == STATE_STORED) || (state_reg == STATE_STORED_REGS);

  assign last_beat = (beats_reg == 9'd1);
  assign lane_data = s_axi_wdata[32*lane_reg+:32];
  assign lane_strb = s_axi_wstrb[4*lane_reg+:4];
  assign inject_word = stored ? stored_data_reg : lane_data;
  assign inject_strb = stored ? stored_strb_reg : lane_strb;

  // The configuration TLP follows every posted TLP already segmented
  assign inject_valid = ((state_reg == STATE_STORED) ||
                         ((state_reg == STATE_CONFIG) && s_axi_wvalid)) && !scan_active;
  assign cfg_valid = (((state_reg == STATE_REGS) && s_axi_wvalid) ||
                     (state_reg == STATE_STORED_REGS)) && local_in_ready;
  assign cfg_dev = port_reg;
  assign cfg_reg = reg_index_reg;
  assign cfg_be = inject_strb;
  assign cfg_data = inject_word;

  assign s_axi_wready = (state_reg == STATE_SCAN) ? scan_w_ready :
      (state_reg == STATE_CONFIG) ? (inject_ready && !scan_active) :
      (state_reg == STATE_REGS) ? (cfg_ready && local_in_ready) :
      (state_reg == STATE_DRAIN) ? (!last_beat || parked_reg || local_in_ready) :
      (state_reg == STATE_PARK) ? 1'b1 : 1'b0;
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign local_push   = side_local || (w_take && (((state_reg == STATE_DRAIN) && last_beat &&
      !parked_reg) || (state_reg == STATE_REGS))) ||
      ((state_reg == STATE_STORED_REGS) && cfg_valid && cfg_ready);
  // W ready is high in both states, so the push reads W valid alone and no
  // path runs from the strobe scan's ready into the side queue
  assign cfg_push = s_axi_wvalid && ((state_reg == STATE_PARK) ||
      ((state_reg == STATE_DRAIN) && last_beat && parked_reg));

  // CfgWr queued, which starts its completion timer
  assign cfg_queued = inject_valid && inject_ready;
  assign cfg_queued_port = port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= STATE_IDLE;
      beats_reg  <= 9'd0;
      parked_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (fire) begin
            beats_reg  <= cmd[`TRV_OB_CMD_NBEATS];
            parked_reg <= park;
            if (is_mem) begin
              state_reg <= STATE_SCAN;
            end else if (park && park_single) begin
              state_reg <= STATE_PARK;
            end else if (park) begin
              state_reg <= STATE_DRAIN;
            end else if (to_port) begin
              state_reg <= STATE_CONFIG;
            end else if (is_regs && (cmd[`TRV_OB_CMD_NBEATS] == 9'd1)) begin
              state_reg <= STATE_REGS;
            end else begin
              state_reg <= STATE_DRAIN;
            end
          end else if (side_fire) begin
            state_reg <= STATE_STORED;
          end else if (side_regs) begin
            state_reg <= STATE_STORED_REGS;
          end
        end
        STATE_STORED: begin
          if (inject_valid && inject_ready) begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_STORED_REGS: begin
          if (cfg_valid && cfg_ready) begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_SCAN: begin
          if (!scan_taking) begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_CONFIG, STATE_REGS, STATE_PARK: begin
          if (w_take) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          if (w_take) begin
            beats_reg <= beats_reg - 9'd1;
            if (last_beat) begin
              state_reg <= STATE_IDLE;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      id_reg         <= id;
      port_reg       <= port;
      reg_index_reg  <= addr[11:2];
      lane_reg       <= addr[5:2];
      resp_reg       <= answer_resp;
      config_hdr_reg <= {dw2, dw1, dw0};
      park_kind_reg  <= (to_port && is_config) ? `TRV_OB_PARK_KIND_PORT :
          park_single ? `TRV_OB_PARK_KIND_REGS : `TRV_OB_PARK_KIND_LOCAL;
      wait_mask_reg  <= wait_mask;
    end else if (side_fire || side_regs) begin
      id_reg          <= side_id;
      port_reg        <= side_port;
      reg_index_reg   <= side_reg[9:0];
      config_hdr_reg  <= {dw2, dw1, dw0};
      stored_data_reg <= side_data;
      stored_strb_reg <= side_strb;
    end
  end

  // ==========================================================================
  // Strobe scan and emitter
  // ==========================================================================
  wire                     seg_valid;
  wire                     seg_ready;
  wire [`TRV_OB_SEG_W-1:0] seg;
  wire                     fifo_seg_valid;
  wire                     fifo_seg_pop;
  wire [`TRV_OB_SEG_W-1:0] fifo_seg;
  // verilator lint_off UNUSEDSIGNAL
  wire [              2:0] seg_count;
  // verilator lint_on UNUSEDSIGNAL
  wire                     emit_direct;
  wire [              1:0] emit_direct_port;

  trv_obreq_wscan u_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (fire && is_mem),
      .start_addr (addr),
      .start_size (cmd[`TRV_OB_CMD_SIZE]),
      .start_beats(cmd[`TRV_OB_CMD_NBEATS]),
      .start_mps  (cmd[`TRV_OB_CMD_MPS]),
      .start_port (port),
      .taking     (scan_taking),
      .active     (scan_active),
      .w_valid    (s_axi_wvalid && (state_reg == STATE_SCAN)),
      .w_ready    (scan_w_ready),
      .w_strb     (s_axi_wstrb),
      .slot_ptr   (slot_ptr),
      .free_ptr   (free_ptr),
      .seg_valid  (seg_valid),
      .seg_ready  (seg_ready),
      .seg        (seg)
  );

  trv_fifo #(
      .WIDTH  (`TRV_OB_SEG_W),
      .DEPTH  (4),
      .ADDR_W (2),
      .COUNT_W(3)
  ) u_segments (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_valid),
      .in_ready (seg_ready),
      .in_data  (seg),
      .out_valid(fifo_seg_valid),
      .out_ready(fifo_seg_pop),
      .out_data (fifo_seg),
      .count    (seg_count)
  );

  trv_obreq_wemit u_emit (
      .clk          (clk),
      .rst_n        (rst_n),
      .buf_wr_en    (w_take && (state_reg == STATE_SCAN)),
      .buf_wr_slot  (slot_ptr),
      .buf_wr_data  (s_axi_wdata),
      .free_ptr     (free_ptr),
      .seg_valid    (fifo_seg_valid),
      .seg_pop      (fifo_seg_pop),
      .seg          (fifo_seg),
      .inject_valid (inject_valid),
      .inject_ready (inject_ready),
      .inject_port  (port_reg),
      .inject_data  ({inject_word, config_hdr_reg | {60'd0, inject_strb, 32'd0}}),
      .hdr_valid    (rd_hdr_valid),
      .hdr_ready    (rd_hdr_ready),
      .hdr_port     (rd_hdr_port),
      .hdr_data     (rd_hdr_data),
      .hdr_last_dw  (rd_hdr_last_dw),
      .direct_done  (emit_direct),
      .direct_port  (emit_direct_port),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_port     (out_port),
      .out_np       (out_np),
      .out_sop      (out_sop),
      .out_eop      (out_eop),
      .out_data     (out_data),
      .out_last_dw  (out_last_dw),
      .out_burst_end(out_burst_end)
  );

  genvar index;
  generate
    for (index = 0; index < NUM_PORTS; index = index + 1) begin : g_direct
      assign direct_done[index] = emit_direct && (emit_direct_port == index);
    end
  endgenerate

  // ==========================================================================
  // Local answers
  // ==========================================================================
  wire [LOCAL_W-1:0] local_out;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed, the ready covers it
  wire [        2:0] local_count;
  // verilator lint_on UNUSEDSIGNAL

  trv_fifo #(
      .WIDTH  (LOCAL_W),
      .DEPTH  (4),
      .ADDR_W (2),
      .COUNT_W(3)
  ) u_local (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (local_push),
      .in_ready (local_in_ready),
      .in_data  (side_local ? {side_id, side_resp} :
                 {id_reg, ((state_reg == STATE_REGS) || (state_reg == STATE_STORED_REGS)) ?
                          `TRV_AXI_RESP_OKAY : resp_reg}),
      .out_valid(local_valid),
      .out_ready(local_pop),
      .out_data (local_out),
      .count    (local_count)
  );

  assign local_id   = local_out[LOCAL_W-1:2];
  assign local_resp = local_out[1:0];

endmodule

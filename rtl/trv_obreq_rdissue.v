// ============================================================================
// trv_obreq_rdissue.v : read admission, request headers, local answers
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_rdissue #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_running,
    input wire [NUM_PORTS-1:0] err_mode,

    // Decoded read
    input  wire                     cmd_valid,
    output wire                     cmd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Write-only fields of the shared request layout
    input  wire [`TRV_OB_CMD_W-1:0] cmd,
    // verilator lint_on UNUSEDSIGNAL
    // ID of the request offered once cmd is taken or while none is offered
    input  wire [  `TRV_S_ID_W-1:0] next_id,

    // Tag allocation at the target port
    output wire                  alloc_valid,
    output wire [           1:0] alloc_port,
    input  wire                  alloc_ready,
    output wire                  alloc_config,
    output wire [           3:0] alloc_nblocks,
    output wire [           6:0] alloc_nbeats,
    input  wire [`TRV_TAG_W-1:0] alloc_tag,

    // Room for a read at each port
    input wire [  NUM_PORTS-1:0] port_free,
    input wire [NUM_PORTS*7-1:0] port_blocks,
    input wire [NUM_PORTS*7-1:0] port_beats,

    // Request headers toward the transmit queues
    output wire         hdr_valid,
    input  wire         hdr_ready,
    output wire [  1:0] hdr_port,
    output wire [127:0] hdr_data,
    output wire [  3:0] hdr_last_dw,

    // Root port header reads
    output wire        cfg_valid,
    input  wire        cfg_ready,
    output wire [ 1:0] cfg_dev,
    output wire [ 9:0] cfg_reg,
    output wire [ 3:0] cfg_be,
    input  wire [31:0] cfg_rsp_data,

    // Local answers
    output wire                   local_valid,
    output wire [`TRV_S_ID_W-1:0] local_id,
    output wire [            1:0] local_resp,
    output wire [           31:0] local_fill,
    output wire [            8:0] local_nbeats,
    input  wire                   local_pop,

    // R handshakes for the order check
    input wire                         r_done,
    input wire [`TRV_OB_BUCKET_W-1:0] r_done_bucket,

    // Selected request, for the fields the tag table keeps
    output wire [`TRV_OB_CMD_W-1:0] alloc_cmd
);

  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;
  localparam LOCAL_W = `TRV_S_ID_W + 2 + 32 + 9;
  localparam HDR_W = 2 + 128 + 4;

  // ==========================================================================
  // Side queue
  // ==========================================================================
  localparam [`TRV_OB_DEST_W-1:0] DEST_LOCAL = NUM_PORTS[`TRV_OB_DEST_W-1:0];
  localparam [NUM_PORTS:0] OTHER_MASK = {1'b1, {NUM_PORTS{1'b0}}};

  wire                                        check_busy;
  wire [                  `TRV_OB_DEST_W-1:0] check_dest;
  wire                                        remove_last;
  wire                                        park_valid;
  wire                                        park_turn;
  wire [                   `TRV_OB_CMD_W-1:0] park_cmd;
  wire                                        park_push;
  wire                                        park_ready;
  wire                                        bucket_parked;
  wire [                         NUM_PORTS:0] parked_mask;
  wire [                         NUM_PORTS:0] park_mask;
  wire                                        owed_port;
  wire [                         NUM_PORTS:0] owed_mask;
  wire [                         NUM_PORTS:0] own_mask;
  wire [                       NUM_PORTS-1:0] port_waiting;
  wire                                        use_park;
  wire                                        fire;
  reg                                         regs_shown_reg;
  reg                                         regs_shown_park_reg;

  // A root port header read shown to trv_regs stays until it is taken
  assign use_park = regs_shown_reg ? regs_shown_park_reg : park_turn;

  // ==========================================================================
  // Request fields
  // ==========================================================================
  wire [`TRV_OB_CMD_W-1:0] sel_cmd;
  wire [   `TRV_S_ID_W-1:0] id;
  wire [`TRV_OB_KIND_W-1:0] kind;
  wire [               1:0] port;
  // verilator lint_off UNUSEDSIGNAL
  // Bits 1:0 are carried by the byte enables
  wire [ `TRV_S_ADDR_W-1:0] addr;
  // verilator lint_on UNUSEDSIGNAL
  wire [               8:0] nbeats;
  wire                      to_tag;
  wire                      is_config;
  wire                      is_regs;
  wire                      running;
  wire                      is64;

  assign sel_cmd   = use_park ? park_cmd : cmd;
  assign id        = sel_cmd[`TRV_OB_CMD_ID];
  assign kind      = sel_cmd[`TRV_OB_CMD_KIND];
  assign port      = sel_cmd[`TRV_OB_CMD_PORT];
  assign addr      = sel_cmd[`TRV_OB_CMD_ADDR];
  assign nbeats    = sel_cmd[`TRV_OB_CMD_NBEATS];
  assign running   = port_running[port[PORT_W-1:0]];
  assign is_config = (kind == `TRV_OB_KIND_CFG0) || (kind == `TRV_OB_KIND_CFG1);
  assign to_tag    = running && ((kind == `TRV_OB_KIND_MEM) || is_config);
  assign is_regs   = (kind == `TRV_OB_KIND_REGS);
  assign is64      = (addr[47:32] != 16'h0000);

  // ==========================================================================
  // Order check of the decoded read
  // ==========================================================================
  wire [`TRV_OB_KIND_W-1:0] new_kind;
  wire [               1:0] new_port;
  wire                      new_to_tag;
  wire [`TRV_OB_DEST_W-1:0] new_dest;
  wire [`TRV_OB_DEST_W-1:0] dest;
  wire                      new_order_ok;
  wire [               3:0] new_blocks;
  wire [               8:0] new_beats;
  wire                      new_room;
  wire                      new_starved;
  wire                      new_no_room;
  wire                      new_valid;

  assign new_kind = cmd[`TRV_OB_CMD_KIND];
  assign new_port = cmd[`TRV_OB_CMD_PORT];
  assign new_to_tag = port_running[new_port[PORT_W-1:0]] &&
      ((new_kind == `TRV_OB_KIND_MEM) || (new_kind == `TRV_OB_KIND_CFG0) ||
       (new_kind == `TRV_OB_KIND_CFG1));
  assign new_dest = new_to_tag ? {1'b0, new_port} : DEST_LOCAL;
  assign new_order_ok = !bucket_parked && (!check_busy || (check_dest == new_dest));
  assign dest = to_tag ? {1'b0, port} : DEST_LOCAL;

  // Room at the port, as the tag table will judge it
  assign new_blocks = (new_kind == `TRV_OB_KIND_MEM) ? cmd[`TRV_OB_CMD_NBLOCKS] : 4'd1;
  assign new_beats = cmd[`TRV_OB_CMD_NBEATS];
  assign new_room = port_free[new_port[PORT_W-1:0]] &&
      (port_blocks[new_port[PORT_W-1:0]*7+:7] >= {3'd0, new_blocks}) &&
      ({2'b00, port_beats[new_port[PORT_W-1:0]*7+:7]} >= new_beats);
  assign new_no_room = new_to_tag && !new_room;
  assign new_starved = new_no_room || (new_to_tag && port_waiting[new_port[PORT_W-1:0]]);

  // A read that would overtake an earlier one of its ID is parked. So is a
  // read that finds no room at its port, or a parked read still waiting for
  // room there, because waiting at the head would hold the channel.
  assign park_push = cmd_valid && (!new_order_ok || new_starved);
  assign new_valid = cmd_valid && new_order_ok && !new_starved && !use_park;

  // Wait class of a read that parks
  assign owed_port = check_busy && (check_dest != new_dest) && (check_dest < DEST_LOCAL);
  assign owed_mask = {{NUM_PORTS{1'b0}}, 1'b1} << check_dest;
  assign own_mask  = {{NUM_PORTS{1'b0}}, 1'b1} << new_port;
  assign park_mask = bucket_parked ? parked_mask : owed_port ? owed_mask :
      new_to_tag ? own_mask : OTHER_MASK;

  // The bucket state of the decoded read comes from flops, looked up one
  // cycle ahead for the request that follows
  wire check_load;

  assign check_load = !cmd_valid || cmd_ready;

  trv_obreq_idord u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .check_load   (check_load),
      .check_bucket (next_id[`TRV_OB_BUCKET_W-1:0]),
      .check_busy   (check_busy),
      .check_dest   (check_dest),
      .add_valid    (fire),
      .add_bucket   (id[`TRV_OB_BUCKET_W-1:0]),
      .add_dest     (dest),
      .remove_valid (r_done),
      .remove_bucket(r_done_bucket),
      .remove_last  (remove_last)
  );

  trv_obreq_rdpark #(
      .NUM_PORTS(NUM_PORTS)
  ) u_park (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_running (port_running),
      .port_free    (port_free),
      .port_blocks  (port_blocks),
      .port_beats   (port_beats),
      .port_waiting (port_waiting),
      .add_valid    (fire),
      .add_bucket   (id[`TRV_OB_BUCKET_W-1:0]),
      .add_dest     (dest),
      .remove_last  (remove_last),
      .remove_bucket(r_done_bucket),
      .push_valid  (park_push),
      .push_cmd    (cmd),
      .push_busy   (check_busy),
      .push_dest   (check_dest),
      .push_starved(new_no_room),
      .push_ready  (park_ready),
      .push_mask   (park_mask),
      .check_load  (check_load),
      .check_bucket(next_id[`TRV_OB_BUCKET_W-1:0]),
      .check_parked(bucket_parked),
      .check_mask  (parked_mask),
      .keep        (use_park && cfg_valid && !cfg_ready),
      .out_turn    (park_turn),
      .out_valid   (park_valid),
      .out_pop     (use_park && fire),
      .out_cmd     (park_cmd)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================
  wire                      sel_valid;
  wire                      new_fire;
  wire                      hdr_in_ready;
  wire                      local_in_ready;
  reg                       regs_pending_reg;
  reg  [   `TRV_S_ID_W-1:0] regs_id_reg;
  wire                      local_push;

  assign sel_valid = use_park ? park_valid : new_valid;
  assign alloc_valid = sel_valid && to_tag && hdr_in_ready;
  assign alloc_port = port;
  assign alloc_config = is_config;
  assign alloc_nblocks = is_config ? 4'd1 : sel_cmd[`TRV_OB_CMD_NBLOCKS];
  assign alloc_nbeats = nbeats[6:0];
  assign cfg_valid = sel_valid && is_regs && local_in_ready && !regs_pending_reg;
  assign cfg_dev = addr[16:15];
  assign cfg_reg = addr[11:2];
  assign cfg_be = sel_cmd[`TRV_OB_CMD_FBE];

  assign fire = to_tag ? (alloc_valid && alloc_ready) :
      is_regs ? (cfg_valid && cfg_ready) :
      (sel_valid && local_in_ready && !regs_pending_reg);
  // The decoder's own take is written without the side queue's check, so
  // the address ready does not wait for it
  assign new_fire = to_tag ? (new_valid && hdr_in_ready && alloc_ready) :
      is_regs ? (new_valid && local_in_ready && !regs_pending_reg && cfg_ready) :
      (new_valid && local_in_ready && !regs_pending_reg);
  assign cmd_ready = new_fire || (park_push && park_ready);
  assign local_push = regs_pending_reg || (fire && !to_tag && !is_regs);

  // Header data arrives one cycle after the request is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      regs_pending_reg    <= 1'b0;
      regs_shown_reg      <= 1'b0;
      regs_shown_park_reg <= 1'b0;
    end else begin
      regs_pending_reg    <= fire && is_regs;
      regs_shown_reg      <= cfg_valid && !cfg_ready;
      regs_shown_park_reg <= use_park;
    end
  end

  always @(posedge clk) begin
    if (fire && is_regs) begin
      regs_id_reg <= id;
    end
  end

  // ==========================================================================
  // Local answers
  // ==========================================================================
  reg  [        1:0] answer_resp;
  reg  [       31:0] answer_fill;
  wire [LOCAL_W-1:0] local_entry;
  wire [LOCAL_W-1:0] local_out;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed, the ready covers it
  wire [        2:0] local_count;
  wire [        1:0] hdr_count;
  // verilator lint_on UNUSEDSIGNAL
  reg  [        8:0] regs_nbeats_reg;

  always @* begin
    answer_resp = `TRV_AXI_RESP_OKAY;
    answer_fill = 32'hffff_ffff;
    if (kind == `TRV_OB_KIND_ERR) begin
      answer_resp = sel_cmd[`TRV_OB_CMD_RESP];
      answer_fill = 32'h0000_0000;
    end else if ((kind == `TRV_OB_KIND_MEM) && !err_mode[port[PORT_W-1:0]]) begin
      answer_resp = `TRV_AXI_RESP_SLVERR;
      answer_fill = 32'h0000_0000;
    end
  end

  always @(posedge clk) begin
    if (fire && is_regs) begin
      regs_nbeats_reg <= nbeats;
    end
  end

  assign local_entry = regs_pending_reg ?
      {regs_id_reg, `TRV_AXI_RESP_OKAY, cfg_rsp_data, regs_nbeats_reg} :
      {id, answer_resp, answer_fill, nbeats};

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
      .in_data  (local_entry),
      .out_valid(local_valid),
      .out_ready(local_pop),
      .out_data (local_out),
      .count    (local_count)
  );

  assign local_id     = local_out[LOCAL_W-1-:`TRV_S_ID_W];
  assign local_resp   = local_out[41+:2];
  assign local_fill   = local_out[9+:32];
  assign local_nbeats = local_out[8:0];

  // ==========================================================================
  // Request header
  // ==========================================================================
  reg [31:0] dw0;
  reg [31:0] dw1;
  reg [31:0] dw2;
  reg [31:0] dw3;
  reg [3:0] last_dw;
  wire [15:0] requester_id;
  wire [HDR_W-1:0] hdr_out;

  assign requester_id = {8'h00, 3'b000, port, 3'b000};

  always @* begin
    dw0              = 32'h0000_0000;
    dw1              = 32'h0000_0000;
    dw2              = 32'h0000_0000;
    dw3              = 32'h0000_0000;
    dw1[`TRV_H1_RID] = requester_id;
    dw1[`TRV_H1_TAG] = alloc_tag;
    dw1[`TRV_H1_FBE] = sel_cmd[`TRV_OB_CMD_FBE];
    if (is_config) begin
      dw0[`TRV_H0_FMT]  = `TRV_FMT_3DW;
      dw0[`TRV_H0_TYPE] = (kind == `TRV_OB_KIND_CFG0) ? `TRV_TYPE_CFG0 : `TRV_TYPE_CFG1;
      dw0[`TRV_H0_LEN]  = 10'd1;
      dw2[`TRV_H2_BUS]  = addr[27:20];
      dw2[`TRV_H2_DEV]  = addr[19:15];
      dw2[`TRV_H2_FUNC] = addr[14:12];
      dw2[`TRV_H2_REG]  = addr[11:2];
      last_dw           = 4'd2;
    end else begin
      dw0[`TRV_H0_FMT]  = is64 ? `TRV_FMT_4DW : `TRV_FMT_3DW;
      dw0[`TRV_H0_TYPE] = `TRV_TYPE_MEM;
      dw0[`TRV_H0_LEN]  = {2'b00, sel_cmd[`TRV_OB_CMD_LENDW]};
      dw1[`TRV_H1_LBE]  = sel_cmd[`TRV_OB_CMD_LBE];
      if (is64) begin
        dw2     = {16'h0000, addr[47:32]};
        dw3     = {addr[31:2], 2'b00};
        last_dw = 4'd3;
      end else begin
        dw2     = {addr[31:2], 2'b00};
        last_dw = 4'd2;
      end
    end
  end

  trv_fifo #(
      .WIDTH  (HDR_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_headers (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_valid && alloc_ready),
      .in_ready (hdr_in_ready),
      .in_data  ({port, last_dw, dw3, dw2, dw1, dw0}),
      .out_valid(hdr_valid),
      .out_ready(hdr_ready),
      .out_data (hdr_out),
      .count    (hdr_count)
  );

  assign alloc_cmd   = sel_cmd;
  assign hdr_data    = hdr_out[127:0];
  assign hdr_last_dw = hdr_out[131:128];
  assign hdr_port    = hdr_out[133:132];

endmodule

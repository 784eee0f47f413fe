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

    // Decoded write
    input  wire                     cmd_valid,
    output wire                     cmd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Read-only fields of the shared request layout
    input  wire [`TRV_OB_CMD_W-1:0] cmd,
    // verilator lint_on UNUSEDSIGNAL

    // s_axi W
    input  wire [`TRV_DATA_W-1:0] s_axi_wdata,
    input  wire [`TRV_STRB_W-1:0] s_axi_wstrb,
    input  wire                   s_axi_wvalid,
    output wire                   s_axi_wready,

    // Tag allocation for configuration writes
    output wire                  alloc_valid,
    output wire [           1:0] alloc_port,
    input  wire                  alloc_ready,
    input  wire [`TRV_TAG_W-1:0] alloc_tag,

    // Posted writes waiting for their B
    output wire [  NUM_PORTS-1:0] posted_push,
    output wire [`TRV_S_ID_W-1:0] posted_id,
    input  wire [  NUM_PORTS-1:0] posted_space,
    output wire [  NUM_PORTS-1:0] direct_done,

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

    // B handshakes for the order check
    input wire       b_done,
    input wire [3:0] b_done_bucket,

    // TLP stream
    input  wire                      tx_idle,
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
  localparam LOCAL_W = `TRV_S_ID_W + 2;

  reg  [               2:0] state_reg;
  reg  [   `TRV_S_ID_W-1:0] id_reg;
  reg  [               1:0] port_reg;
  reg  [               9:0] reg_index_reg;
  reg  [               3:0] lane_reg;
  reg  [               8:0] beats_reg;
  reg  [               1:0] resp_reg;
  reg  [              95:0] config_hdr_reg;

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

  assign id        = cmd[`TRV_OB_CMD_ID];
  assign kind      = cmd[`TRV_OB_CMD_KIND];
  assign port      = cmd[`TRV_OB_CMD_PORT];
  assign addr      = cmd[`TRV_OB_CMD_ADDR];
  assign running   = port_running[port[PORT_W-1:0]];
  assign is_config = (kind == `TRV_OB_KIND_CFG0) || (kind == `TRV_OB_KIND_CFG1);
  assign is_mem    = running && (kind == `TRV_OB_KIND_MEM);
  assign to_port   = running && ((kind == `TRV_OB_KIND_MEM) || is_config);
  assign is_regs   = (kind == `TRV_OB_KIND_REGS);

  // ==========================================================================
  // Admission
  // ==========================================================================
  wire                      order_ok;
  wire [`TRV_OB_DEST_W-1:0] dest;
  wire                      idle;
  wire                      scan_taking;
  wire                      scan_active;
  wire                      fire;
  reg  [               1:0] answer_resp;

  assign dest = to_port ? {1'b0, port} : NUM_PORTS[`TRV_OB_DEST_W-1:0];
  assign idle = (state_reg == STATE_IDLE);

  trv_obreq_idord u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .check_bucket (id[3:0]),
      .check_dest   (dest),
      .check_ok     (order_ok),
      .add_valid    (fire),
      .add_bucket   (id[3:0]),
      .add_dest     (dest),
      .remove_valid (b_done),
      .remove_bucket(b_done_bucket)
  );

  assign alloc_valid = idle && cmd_valid && to_port && is_config && order_ok;
  assign alloc_port = port;
  assign fire = idle && cmd_valid && order_ok &&
      (is_mem ? (posted_space[port[PORT_W-1:0]] && !scan_active) :
       (to_port && is_config) ? alloc_ready : 1'b1);
  assign cmd_ready = fire;

  genvar index;
  generate
    for (index = 0; index < NUM_PORTS; index = index + 1) begin : g_posted
      assign posted_push[index] = fire && is_mem && (port == index);
    end
  endgenerate
  assign posted_id = id;

  always @* begin
    answer_resp = `TRV_AXI_RESP_OKAY;
    if (kind == `TRV_OB_KIND_ERR) begin
      answer_resp = cmd[`TRV_OB_CMD_RESP];
    end else if (!err_mode[port[PORT_W-1:0]] && (kind == `TRV_OB_KIND_MEM)) begin
      answer_resp = `TRV_AXI_RESP_SLVERR;
    end
  end

  // ==========================================================================
  // Configuration write header
  // ==========================================================================
  reg [31:0] dw0;
  reg [31:0] dw1;
  reg [31:0] dw2;

  always @* begin
    dw0               = 32'h0000_0000;
    dw1               = 32'h0000_0000;
    dw2               = 32'h0000_0000;
    dw0[`TRV_H0_FMT]  = `TRV_FMT_3DW_DATA;
    dw0[`TRV_H0_TYPE] = (kind == `TRV_OB_KIND_CFG0) ? `TRV_TYPE_CFG0 : `TRV_TYPE_CFG1;
    dw0[`TRV_H0_LEN]  = 10'd1;
    dw1[`TRV_H1_RID]  = {8'h00, 3'b000, port, 3'b000};
    dw1[`TRV_H1_TAG]  = alloc_tag;
    dw2[`TRV_H2_BUS]  = addr[27:20];
    dw2[`TRV_H2_DEV]  = addr[19:15];
    dw2[`TRV_H2_FUNC] = addr[14:12];
    dw2[`TRV_H2_REG]  = addr[11:2];
  end

  // ==========================================================================
  // Beat routing
  // ==========================================================================
  wire        scan_w_ready;
  wire        inject_ready;
  wire        inject_valid;
  wire        local_in_ready;
  wire        w_take;
  wire        last_beat;
  wire [31:0] lane_data;
  wire [ 3:0] lane_strb;
  wire [ 3:0] slot_ptr;
  wire [ 4:0] free_ptr;
  wire        local_push;

  assign last_beat = (beats_reg == 9'd1);
  assign lane_data = s_axi_wdata[32*lane_reg+:32];
  assign lane_strb = s_axi_wstrb[4*lane_reg+:4];

  // The configuration TLP follows every posted TLP already segmented
  assign inject_valid = (state_reg == STATE_CONFIG) && s_axi_wvalid && !scan_active;
  assign cfg_valid = (state_reg == STATE_REGS) && s_axi_wvalid && local_in_ready;
  assign cfg_dev = port_reg;
  assign cfg_reg = reg_index_reg;
  assign cfg_be = lane_strb;
  assign cfg_data = lane_data;

  assign s_axi_wready = (state_reg == STATE_SCAN) ? scan_w_ready :
      (state_reg == STATE_CONFIG) ? (inject_ready && !scan_active) :
      (state_reg == STATE_REGS) ? (cfg_ready && local_in_ready) :
      (state_reg == STATE_DRAIN) ? (rst_n && (!last_beat || local_in_ready)) : 1'b0;
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign local_push   = w_take && (((state_reg == STATE_DRAIN) && last_beat) ||
      (state_reg == STATE_REGS));

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      beats_reg <= 9'd0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (fire) begin
            beats_reg <= cmd[`TRV_OB_CMD_NBEATS];
            if (is_mem) begin
              state_reg <= STATE_SCAN;
            end else if (to_port) begin
              state_reg <= STATE_CONFIG;
            end else if (is_regs && (cmd[`TRV_OB_CMD_NBEATS] == 9'd1)) begin
              state_reg <= STATE_REGS;
            end else begin
              state_reg <= STATE_DRAIN;
            end
          end
        end
        STATE_SCAN: begin
          if (!scan_taking) begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_CONFIG, STATE_REGS: begin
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
      .inject_data  ({lane_data, config_hdr_reg | {60'd0, lane_strb, 32'd0}}),
      .tx_idle      (tx_idle),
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
      .in_data  ({id_reg, (state_reg == STATE_REGS) ? `TRV_AXI_RESP_OKAY : resp_reg}),
      .out_valid(local_valid),
      .out_ready(local_pop),
      .out_data (local_out),
      .count    (local_count)
  );

  assign local_id   = local_out[LOCAL_W-1:2];
  assign local_resp = local_out[1:0];

endmodule

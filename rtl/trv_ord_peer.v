// ============================================================================
// trv_ord_peer.v : peer write copy from one posted buffer
// ============================================================================

`include "trv_defs.vh"

module trv_ord_peer #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_running,

    // Released peer writes of the source port
    input  wire                  desc_valid,
    output wire                  desc_ready,
    input  wire [`TRV_IBD_W-1:0] desc,

    // Source posted buffer
    output wire                      pb_peer_rd_en,
    output wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_line,
    input  wire                      pb_peer_rd_grant,
    input  wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_next,
    input  wire [   `TRV_DATA_W-1:0] pb_rd_data,

    // Chain disposal
    output wire                        pc_free_valid,
    output wire [  `TRV_PB_LINE_W-1:0] pc_free_head,
    output wire [  `TRV_PB_LINE_W-1:0] pc_free_tail,
    output wire [`TRV_PB_NLINES_W-1:0] pc_free_nlines,
    output wire [                 5:0] pc_free_pd,

    // Stream toward the target transmit queue
    output wire                      out_valid,
    input  wire                      out_ready,
    output wire [               1:0] out_port,
    output wire                      out_sop,
    output wire                      out_eop,
    output wire [   `TRV_DATA_W-1:0] out_data,
    output wire [`TRV_LAST_DW_W-1:0] out_last_dw,

    // Acceptance by the target, for the epoch count
    output wire                     done_valid,
    output wire [ `TRV_EPOCH_W-1:0] done_epoch,
    output wire [`TRV_STREAM_W-1:0] done_stream,

    output wire busy
);

  localparam BEATS_W = 4;
  localparam SLOT_W = 4;
  localparam OUT_W = `TRV_DATA_W + 2 + `TRV_LAST_DW_W;
  localparam OUT_DEPTH = 2;

  function [NUM_PORTS-1:0] port_onehot;
    input [1:0] port;
    integer i;
    begin
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        port_onehot[i] = (port == i[1:0]);
      end
    end
  endfunction

  // ==========================================================================
  // Descriptor decode
  // ==========================================================================
  wire [              63:0] d_addr;
  wire [               9:0] d_len;
  wire                      d_four_dw;
  wire [               2:0] d_hdr_dw;
  wire [               3:0] d_lane;
  wire [               3:0] d_rotate;
  wire                      d_late;
  wire [              10:0] d_total_dw;
  wire [       BEATS_W-1:0] d_beats;
  wire [`TRV_LAST_DW_W-1:0] d_last_dw;
  wire [             127:0] d_header;
  wire [               2:0] d_dest;
  wire [              15:0] d_rid;
  wire [               1:0] d_port;
  wire                      d_target_running;

  assign d_addr     = desc[`TRV_IBD_ADDR];
  assign d_len      = desc[`TRV_IBD_LEN];
  assign d_four_dw  = (d_addr[63:32] != 32'd0);
  assign d_hdr_dw   = d_four_dw ? 3'd4 : 3'd3;
  assign d_lane     = d_addr[5:2];
  assign d_rotate   = d_lane - {1'b0, d_hdr_dw};
  assign d_late     = (d_lane >= {1'b0, d_hdr_dw});
  assign d_total_dw = {1'b0, d_len} + {8'd0, d_hdr_dw} - 11'd1;
  assign d_beats    = d_total_dw[7:4] + 1'b1;
  assign d_last_dw  = d_total_dw[3:0];
  assign d_dest     = desc[`TRV_IBD_DEST];
  assign d_rid      = desc[`TRV_IBD_RID];
  assign d_port     = d_dest[1:0];

  // MWr header rebuilt from the descriptor
  wire [31:0] d_dw0;
  wire [31:0] d_dw1;
  wire [31:0] d_addr_lo;

  assign d_dw0 = {
    d_four_dw ? `TRV_FMT_4DW_DATA : `TRV_FMT_3DW_DATA,
    `TRV_TYPE_MEM,
    1'b0,
    desc[`TRV_IBD_TC],
    1'b0,
    desc[`TRV_IBD_IDO],
    1'b0,
    1'b0,
    1'b0,
    desc[`TRV_IBD_EP],
    desc[`TRV_IBD_RO],
    desc[`TRV_IBD_NS],
    2'b00,
    d_len
  };

  assign d_dw1 = {desc[`TRV_IBD_RID], desc[`TRV_IBD_TAG], desc[`TRV_IBD_LBE], desc[`TRV_IBD_FBE]};
  assign d_addr_lo = {d_addr[31:2], 2'b00};
  assign d_header = d_four_dw ? {d_addr_lo, d_addr[63:32], d_dw1, d_dw0} : {32'd0, d_addr_lo, d_dw1, d_dw0};

  assign d_target_running = |(port_running & port_onehot(d_port));

  // ==========================================================================
  // Copy state
  // ==========================================================================
  reg                         active_reg;
  reg  [               127:0] header_reg;
  reg                         four_dw_reg;
  reg  [                 3:0] rotate_reg;
  reg                         late_reg;
  reg  [         BEATS_W-1:0] beats_reg;
  reg  [  `TRV_LAST_DW_W-1:0] last_dw_reg;
  reg  [                 1:0] port_reg;
  reg  [  `TRV_PB_LINE_W-1:0] line_reg;
  reg  [`TRV_PB_NLINES_W-1:0] nlines_reg;
  reg  [`TRV_PB_NLINES_W-1:0] lines_read_reg;
  reg  [          SLOT_W-1:0] slot_reg;
  reg  [          SLOT_W-1:0] slots_reg;
  reg  [    `TRV_EPOCH_W-1:0] epoch_reg;
  reg  [   `TRV_STREAM_W-1:0] stream_reg;
  reg  [  `TRV_PB_LINE_W-1:0] head_reg;
  reg  [  `TRV_PB_LINE_W-1:0] tail_reg;
  reg  [                 5:0] pd_reg;

  wire                        load;
  wire                        skip;
  wire                        slot_open;
  wire                        slot_read;
  wire                        slot_step;
  wire                        last_line_read;
  wire                        finish;
  wire                        fifo_in_ready;
  wire                        fifo_out_valid;
  wire [           OUT_W-1:0] fifo_out;
  wire [                 1:0] fifo_count;

  reg                         pend_reg;
  reg                         pend_read_reg;
  reg  [          SLOT_W-1:0] pend_slot_reg;
  reg  [     `TRV_DATA_W-1:0] prev_reg;

  assign load = desc_valid && !active_reg && d_target_running;
  assign skip = desc_valid && !active_reg && !d_target_running;
  assign desc_ready = load || skip;

  assign slot_open = active_reg && (slot_reg != slots_reg)
                     && ({1'b0, fifo_count} + {2'd0, pend_reg} < OUT_DEPTH);
  assign pb_peer_rd_en = slot_open && (lines_read_reg != nlines_reg);
  assign pb_peer_rd_line = line_reg;
  assign slot_read = pb_peer_rd_en && pb_peer_rd_grant;
  assign slot_step = slot_read || (slot_open && (lines_read_reg == nlines_reg));
  assign last_line_read = slot_read && (lines_read_reg + 1'b1 == nlines_reg);
  assign finish = out_valid && out_ready && out_eop;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      pend_reg   <= 1'b0;
    end else begin
      if (load) begin
        active_reg <= 1'b1;
      end else if (finish) begin
        active_reg <= 1'b0;
      end
      pend_reg <= slot_step;
    end
  end

  // Slot k reads line k. When the payload starts at or after the header end
  // in its first line (late), slot k completes beat k - 1, otherwise beat k.
  always @(posedge clk) begin
    if (load) begin
      header_reg     <= d_header;
      four_dw_reg    <= d_four_dw;
      rotate_reg     <= d_rotate;
      late_reg       <= d_late;
      beats_reg      <= d_beats;
      last_dw_reg    <= d_last_dw;
      port_reg       <= d_port;
      line_reg       <= desc[`TRV_IBD_HEAD];
      nlines_reg     <= desc[`TRV_IBD_NLINES];
      lines_read_reg <= {`TRV_PB_NLINES_W{1'b0}};
      slot_reg       <= {SLOT_W{1'b0}};
      slots_reg      <= d_beats + {3'd0, d_late};
      epoch_reg      <= desc[`TRV_IBD_EPOCH];
      stream_reg     <= d_rid[`TRV_STREAM_W-1:0];
      head_reg       <= desc[`TRV_IBD_HEAD];
      tail_reg       <= desc[`TRV_IBD_TAIL];
      pd_reg         <= desc[`TRV_IBD_PD];
    end else begin
      if (slot_step) begin
        slot_reg <= slot_reg + 1'b1;
      end
      if (slot_read) begin
        line_reg       <= pb_peer_rd_next;
        lines_read_reg <= lines_read_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_step) begin
      pend_read_reg <= slot_read;
      pend_slot_reg <= slot_reg;
    end
  end

  // ==========================================================================
  // Rotation back to stream position
  // ==========================================================================
  wire [  `TRV_DATA_W-1:0] cur_line;
  wire [2*`TRV_DATA_W-1:0] window;
  wire [  `TRV_DATA_W-1:0] shifted;
  wire [  `TRV_DATA_W-1:0] beat_data;
  wire                     beat_push;
  wire [      BEATS_W-1:0] beat_index;
  wire                     beat_sop;
  wire                     beat_eop;

  assign cur_line = pend_read_reg ? pb_rd_data : prev_reg;
  assign window = {cur_line, prev_reg};
  assign shifted = window[{1'b0, rotate_reg, 5'd0}+:`TRV_DATA_W];
  assign beat_push = pend_reg && (!late_reg || (pend_slot_reg != {SLOT_W{1'b0}}));
  assign beat_index = pend_slot_reg - {3'd0, late_reg};
  assign beat_sop = (beat_index == {BEATS_W{1'b0}});
  assign beat_eop = (beat_index == beats_reg - 1'b1);

  // Header DWs overlay the first beat
  assign beat_data = beat_sop ?
      {shifted[`TRV_DATA_W-1:128], four_dw_reg ? header_reg[127:96] : shifted[127:96], header_reg[95:0]}
      : shifted[`TRV_DATA_W-1:0];

  always @(posedge clk) begin
    if (pend_reg) begin
      prev_reg <= cur_line;
    end
  end

  trv_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (fifo_in_ready),
      .in_data  ({beat_sop, beat_eop, beat_eop ? last_dw_reg : {`TRV_LAST_DW_W{1'b1}}, beat_data}),
      .out_valid(fifo_out_valid),
      .out_ready(out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign out_valid   = fifo_out_valid;
  assign out_port    = port_reg;
  assign out_sop     = fifo_out[OUT_W-1];
  assign out_eop     = fifo_out[OUT_W-2];
  assign out_last_dw = fifo_out[`TRV_DATA_W+:`TRV_LAST_DW_W];
  assign out_data    = fifo_out[`TRV_DATA_W-1:0];

  // ==========================================================================
  // Disposal and acceptance
  // ==========================================================================
  // A copy toward a port that is not running is dropped and still counts as
  // accepted, so the chain is freed at once.
  wire free_now;

  assign free_now       = skip || last_line_read
                          || (load && (desc[`TRV_IBD_NLINES] == {`TRV_PB_NLINES_W{1'b0}}));
  assign pc_free_valid = free_now;
  assign pc_free_head = active_reg ? head_reg : desc[`TRV_IBD_HEAD];
  assign pc_free_tail = active_reg ? tail_reg : desc[`TRV_IBD_TAIL];
  assign pc_free_nlines = active_reg ? nlines_reg : desc[`TRV_IBD_NLINES];
  assign pc_free_pd = active_reg ? pd_reg : desc[`TRV_IBD_PD];

  assign done_valid = skip || finish;
  assign done_epoch = active_reg ? epoch_reg : desc[`TRV_IBD_EPOCH];
  assign done_stream = active_reg ? stream_reg : d_rid[`TRV_STREAM_W-1:0];

  assign busy = active_reg;

  // Fields the rebuilt header and the chain do not need
  /* verilator lint_off UNUSEDSIGNAL */
  // The whole descriptor is listed because a smaller epoch ring leaves
  // reserved bits above the EPOCH field.
  wire unused_ok = &{1'b0, desc, d_addr[1:0], d_total_dw[10:8], d_dest[2], d_rid[15:2], fifo_in_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

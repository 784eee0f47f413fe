// ============================================================================
// trv_obreq_wemit.v : write buffer and outbound request TLP emitter
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_wemit (
    input wire clk,
    input wire rst_n,

    // Buffer write
    input  wire                   buf_wr_en,
    input  wire [            3:0] buf_wr_slot,
    input  wire [`TRV_DATA_W-1:0] buf_wr_data,
    output wire [            4:0] free_ptr,

    // Segments
    input  wire                     seg_valid,
    output wire                     seg_pop,
    input  wire [`TRV_OB_SEG_W-1:0] seg,

    // One-beat non-posted TLP from the write path
    input  wire         inject_valid,
    output wire         inject_ready,
    input  wire [  1:0] inject_port,
    input  wire [127:0] inject_data,

    // Read request headers, sent between TLPs
    input  wire         hdr_valid,
    output wire         hdr_ready,
    input  wire [  1:0] hdr_port,
    input  wire [127:0] hdr_data,
    input  wire [  3:0] hdr_last_dw,

    // Posted burst answered without a TLP
    output wire       direct_done,
    output wire [1:0] direct_port,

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

  localparam [1:0] PHASE_PRIME = 2'd0;
  localparam [1:0] PHASE_FILL = 2'd1;
  localparam [1:0] PHASE_STREAM = 2'd2;

  // ==========================================================================
  // Buffer
  // ==========================================================================
  reg                    rd_en;
  reg  [            3:0] rd_slot;
  wire [`TRV_DATA_W-1:0] rd_data;

  trv_ram_1r1w #(
      .DEPTH (16),
      .WIDTH (`TRV_DATA_W),
      .ADDR_W(4)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_slot),
      .wr_data(buf_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_slot),
      .rd_data(rd_data)
  );

  // ==========================================================================
  // Segment in progress
  // ==========================================================================
  reg                       active_reg;
  reg  [               1:0] phase_reg;
  reg  [               3:0] read_slot_reg;
  reg  [               3:0] beat_reg;
  reg  [               3:0] last_beat_reg;
  reg  [               3:0] shift_reg;
  reg  [               2:0] hdr_len_reg;
  reg  [             127:0] hdr_reg;
  reg  [               3:0] last_dw_reg;
  reg  [               1:0] port_reg;
  reg                       end_reg;
  reg  [               4:0] free_to_reg;
  reg  [               4:0] free_ptr_reg;
  reg  [   `TRV_DATA_W-1:0] prev_reg;

  // Output beat
  reg                       out_valid_reg;
  reg  [               1:0] out_port_reg;
  reg                       out_np_reg;
  reg                       out_sop_reg;
  reg                       out_eop_reg;
  reg  [   `TRV_DATA_W-1:0] out_data_reg;
  reg  [`TRV_LAST_DW_W-1:0] out_last_dw_reg;
  reg                       out_end_reg;

  wire                      out_free;

  assign out_free = !out_valid_reg || out_ready;

  // ==========================================================================
  // Segment decode
  // ==========================================================================
  wire        seg_tlp;
  wire        seg_is64;
  wire [ 2:0] seg_hdr_len;
  wire [45:0] seg_dwaddr;
  wire [ 7:0] seg_len;
  wire [ 4:0] seg_offset;
  wire [ 3:0] seg_base;
  wire [ 7:0] seg_total;
  wire [ 3:0] seg_last_beat;
  wire [ 1:0] seg_port;
  wire [15:0] requester_id;
  reg  [31:0] dw0;
  reg  [31:0] dw1;
  reg  [31:0] dw2;
  reg  [31:0] dw3;
  wire        start;
  wire        skip;

  assign seg_tlp       = seg[`TRV_OB_SEG_TLP];
  assign seg_is64      = seg[`TRV_OB_SEG_IS64];
  assign seg_hdr_len   = seg_is64 ? 3'd4 : 3'd3;
  assign seg_dwaddr    = seg[`TRV_OB_SEG_DWADDR];
  assign seg_len       = seg[`TRV_OB_SEG_LENDW];
  assign seg_port      = seg[`TRV_OB_SEG_PORT];

  // Payload DW j sits at DW (start + j) of the buffer and at stream position
  // header + j, so beat b of the TLP is slots base + b and base + b + 1
  // shifted down by the offset
  assign seg_offset    = {1'b0, seg[`TRV_OB_SEG_DW]} - {2'b00, seg_hdr_len};
  assign seg_base      = seg_offset[4] ? seg[`TRV_OB_SEG_SLOT] - 4'd1 : seg[`TRV_OB_SEG_SLOT];
  assign seg_total     = seg_len + {5'd0, seg_hdr_len} - 8'd1;
  assign seg_last_beat = seg_total[7:4];
  assign requester_id  = {8'h00, 3'b000, seg_port, 3'b000};

  always @* begin
    dw0               = 32'h0000_0000;
    dw1               = 32'h0000_0000;
    dw3               = 32'h0000_0000;
    dw0[`TRV_H0_FMT]  = seg_is64 ? `TRV_FMT_4DW_DATA : `TRV_FMT_3DW_DATA;
    dw0[`TRV_H0_TYPE] = `TRV_TYPE_MEM;
    dw0[`TRV_H0_LEN]  = {2'b00, seg_len};
    dw1[`TRV_H1_RID]  = requester_id;
    dw1[`TRV_H1_LBE]  = seg[`TRV_OB_SEG_LBE];
    dw1[`TRV_H1_FBE]  = seg[`TRV_OB_SEG_FBE];
    if (seg_is64) begin
      dw2 = {16'h0000, seg_dwaddr[45:30]};
      dw3 = {seg_dwaddr[29:0], 2'b00};
    end else begin
      dw2 = {seg_dwaddr[29:0], 2'b00};
    end
  end

  // A segment without a TLP only frees slots, and ends its burst once every
  // earlier TLP has left so the B is not answered early
  assign start = !active_reg && seg_valid && seg_tlp;
  assign skip         = !active_reg && seg_valid && !seg_tlp &&
      (!seg[`TRV_OB_SEG_END] || !out_valid_reg);
  assign seg_pop = start || skip;
  assign direct_done = skip && seg[`TRV_OB_SEG_END];
  assign direct_port = seg_port;

  // ==========================================================================
  // Beat assembly
  // ==========================================================================
  wire    [2*`TRV_DATA_W-1:0] window;
  wire    [  `TRV_DATA_W-1:0] shifted;
  reg     [  `TRV_DATA_W-1:0] beat_data;
  wire                        streaming;
  wire                        hdr_take;
  wire                        send;
  wire                        last_send;
  integer                     dw;

  assign window    = {rd_data, prev_reg};
  assign shifted   = window[32*shift_reg+:`TRV_DATA_W];
  // Read headers go first between TLPs for MMIO latency
  assign streaming = active_reg && (phase_reg == PHASE_STREAM);
  assign hdr_take  = hdr_valid && out_free && !(active_reg && (beat_reg != 4'd0));
  assign send      = streaming && out_free && !hdr_take;
  assign last_send = send && (beat_reg == last_beat_reg);

  always @* begin
    beat_data = shifted;
    if (beat_reg == 4'd0) begin
      for (dw = 0; dw < 4; dw = dw + 1) begin
        if (dw < hdr_len_reg) begin
          beat_data[32*dw+:32] = hdr_reg[32*dw+:32];
        end
      end
    end
  end

  // ==========================================================================
  // Buffer reads
  // ==========================================================================
  always @* begin
    rd_en   = 1'b0;
    rd_slot = read_slot_reg;
    if (start) begin
      rd_en   = 1'b1;
      rd_slot = seg_base;
    end else if (active_reg && (phase_reg == PHASE_FILL)) begin
      rd_en = 1'b1;
    end else if (send && !last_send) begin
      rd_en = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      phase_reg    <= PHASE_PRIME;
      free_ptr_reg <= 5'd0;
    end else begin
      if (start) begin
        active_reg <= 1'b1;
        phase_reg  <= PHASE_FILL;
      end else if (active_reg && (phase_reg == PHASE_FILL)) begin
        phase_reg <= PHASE_STREAM;
      end else if (last_send) begin
        active_reg   <= 1'b0;
        free_ptr_reg <= free_to_reg;
      end
      if (skip) begin
        free_ptr_reg <= seg[`TRV_OB_SEG_FREE_TO];
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      read_slot_reg <= seg_base + 4'd1;
      beat_reg      <= 4'd0;
      last_beat_reg <= seg_last_beat;
      shift_reg     <= seg_offset[3:0];
      hdr_len_reg   <= seg_hdr_len;
      hdr_reg       <= {dw3, dw2, dw1, dw0};
      last_dw_reg   <= seg_total[3:0];
      port_reg      <= seg_port;
      end_reg       <= seg[`TRV_OB_SEG_END];
      free_to_reg   <= seg[`TRV_OB_SEG_FREE_TO];
    end else if ((active_reg && (phase_reg == PHASE_FILL)) || (send && !last_send)) begin
      read_slot_reg <= read_slot_reg + 4'd1;
      prev_reg      <= rd_data;
      if (send) begin
        beat_reg <= beat_reg + 4'd1;
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  assign inject_ready = !active_reg && !seg_valid && out_free && !hdr_valid;
  assign hdr_ready    = hdr_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (send || hdr_take || (inject_valid && inject_ready)) begin
      out_valid_reg <= 1'b1;
    end else if (out_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      out_port_reg    <= port_reg;
      out_np_reg      <= 1'b0;
      out_sop_reg     <= (beat_reg == 4'd0);
      out_eop_reg     <= (beat_reg == last_beat_reg);
      out_data_reg    <= beat_data;
      out_last_dw_reg <= last_dw_reg;
      out_end_reg     <= end_reg && (beat_reg == last_beat_reg);
    end else if (inject_valid && inject_ready) begin
      out_port_reg    <= inject_port;
      out_np_reg      <= 1'b1;
      out_sop_reg     <= 1'b1;
      out_eop_reg     <= 1'b1;
      out_data_reg    <= {{(`TRV_DATA_W - 128) {1'b0}}, inject_data};
      out_last_dw_reg <= 4'd3;
      out_end_reg     <= 1'b0;
    end else if (hdr_take) begin
      out_port_reg    <= hdr_port;
      out_np_reg      <= 1'b1;
      out_sop_reg     <= 1'b1;
      out_eop_reg     <= 1'b1;
      out_data_reg    <= {{(`TRV_DATA_W - 128) {1'b0}}, hdr_data};
      out_last_dw_reg <= hdr_last_dw;
      out_end_reg     <= 1'b0;
    end
  end

  assign out_valid     = out_valid_reg;
  assign out_port      = out_port_reg;
  assign out_np        = out_np_reg;
  assign out_sop       = out_sop_reg;
  assign out_eop       = out_eop_reg;
  assign out_data      = out_data_reg;
  assign out_last_dw   = out_last_dw_reg;
  assign out_burst_end = out_end_reg;
  assign free_ptr      = free_ptr_reg;

endmodule

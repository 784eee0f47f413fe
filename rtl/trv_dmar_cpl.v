// ============================================================================
// trv_dmar_cpl.v : completion former of one port
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_cpl #(
    parameter PORT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire port_running,

    // Request entries in issue order
    input  wire                  req_push,
    output wire                  req_ready,
    input  wire [           1:0] req_kind,
    input  wire                  req_master,
    input  wire [           9:0] req_start,
    input  wire [          10:0] req_end,
    input  wire [          10:0] req_chunk_end,
    input  wire [           1:0] req_lead,
    input  wire [           1:0] req_trail,
    input  wire [           1:0] req_mps,
    input  wire                  req_rcb,
    input  wire [          15:0] req_rid,
    input  wire [`TRV_TAG_W-1:0] req_tag,
    input  wire [           2:0] req_tc,
    input  wire [           2:0] req_attr,

    // Slot of every AR of the port, in issue order
    input wire                      slot_push,
    input wire [`TRV_AR_SLOT_W-1:0] slot_value,

    // Slot status of both masters
    input wire [2*`TRV_AR_SLOTS*4-1:0] slot_rcv,
    input wire [  2*`TRV_AR_SLOTS-1:0] slot_err,
    input wire [2*`TRV_AR_SLOTS*4-1:0] slot_err_beat,
    input wire [  2*`TRV_AR_SLOTS-1:0] slot_decerr,

    // Line reads, per master
    output wire [                 1:0] rd_req,
    output wire [                19:0] rd_addr,
    output wire [                 1:0] rd_discard,
    output wire [                 1:0] rd_free_slot,
    output wire [2*`TRV_AR_SLOT_W-1:0] rd_slot,
    input  wire [                 1:0] rd_grant,
    input  wire [                 1:0] line_valid,
    input  wire [   2*`TRV_DATA_W-1:0] line_data,

    // Completion stream
    output wire                      txc_valid,
    input  wire                      txc_ready,
    output wire                      txc_sop,
    output wire                      txc_eop,
    output wire [   `TRV_DATA_W-1:0] txc_data,
    output wire [`TRV_LAST_DW_W-1:0] txc_last_dw,
    output wire                      txc_ro,

    output wire rresp_err,
    output wire backed_up,
    output wire idle
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam SLOT_W = `TRV_AR_SLOT_W;
  localparam SLOTS = `TRV_AR_SLOTS;

  localparam KIND_MRD = 2'd0;
  localparam KIND_UR = 2'd2;

  localparam ST_IDLE = 2'd0;
  localparam ST_PLAN = 2'd1;
  localparam ST_LAUNCH = 2'd2;

  // Entry fields
  localparam KIND_W = 2;
  localparam DW_W = 10;
  localparam EDGE_W = DW_W + 1;
  localparam BYTE_W = 2;
  localparam MPS_W = 2;
  localparam RID_W = 16;
  localparam TC_W = 3;
  localparam ATTR_W = 3;
  localparam HDR_DW_W = 32;
  localparam LINE_DW_W = 4;
  localparam BEAT_W = 4;
  localparam TABLE_W = 10;

  localparam REQ_W = KIND_W + 1 + DW_W + 2 * EDGE_W + 2 * BYTE_W + MPS_W + 1 + RID_W +
      `TRV_TAG_W + TC_W + ATTR_W;
  localparam HDR_W = 3 * HDR_DW_W + LINE_DW_W + 2 * BEAT_W + `TRV_LAST_DW_W + 3;
  localparam RUN_W = SLOT_W + TABLE_W + BEAT_W + 2;

  localparam [4:0] DEVICE = PORT;
  localparam [15:0] COMPLETER_ID = {8'h00, DEVICE, 3'b000};

  // Request queue head
  wire                     req_valid;
  wire                     req_pop;
  wire [        REQ_W-1:0] req_entry;
  wire [        REQ_W-1:0] head;
  wire [       KIND_W-1:0] head_kind;
  wire                     head_master;
  wire [         DW_W-1:0] head_start;
  wire [       EDGE_W-1:0] head_end;
  wire [       EDGE_W-1:0] head_chunk_end;
  wire [       BYTE_W-1:0] head_lead;
  wire [       BYTE_W-1:0] head_trail;
  wire [        MPS_W-1:0] head_mps;
  wire                     head_rcb;
  wire [        RID_W-1:0] head_rid;
  wire [   `TRV_TAG_W-1:0] head_tag;
  wire [         TC_W-1:0] head_tc;
  wire [       ATTR_W-1:0] head_attr;

  // Queue levels are not needed beyond valid and ready
  wire [              5:0] req_count_unused;
  wire                     slot_ready_unused;
  wire [         SLOT_W:0] slot_count_unused;

  // Slot queue
  wire                     slot_valid;
  wire                     slot_pop;
  wire [       SLOT_W-1:0] slot_head;

  // Planner
  reg  [              1:0] state_reg;
  reg  [              3:0] chunk_line_reg;
  reg  [             10:0] chunk_end_reg;
  reg  [             10:0] cpl_start_reg;
  reg                      first_cpl_reg;
  reg                      discard_reg;
  reg                      slot_loaded_reg;
  reg  [       SLOT_W-1:0] slot_reg;
  reg  [              9:0] slot_base_reg;
  reg  [             10:0] cpl_end_reg;
  reg  [              3:0] first_beat_reg;
  reg  [              3:0] last_beat_reg;
  reg  [              3:0] chunk_last_beat_reg;
  reg  [              7:0] length_reg;
  reg  [             11:0] byte_count_reg;
  reg  [              6:0] lower_addr_reg;
  reg                      rresp_err_reg;
  reg                      backed_up_reg;

  wire [             10:0] mps_dw;
  wire [             10:0] mps_limit;
  wire [             10:0] rest;
  wire                     fits;
  wire [             10:0] cpl_end;
  wire [              3:0] chunk_last_beat;
  wire [              3:0] mps_last_beat;
  wire [             11:0] start_byte;
  wire [             11:0] end_byte;
  wire [             10:0] next_chunk_end;
  wire [              3:0] received;
  wire                     err;
  wire [              3:0] err_beat;
  wire                     decerr;
  wire                     all_arrived;
  wire                     chunk_arrived;
  wire                     err_hit;
  wire                     chunk_done;
  wire                     launch_data;
  wire                     launch_error;
  wire                     launch_discard;
  wire                     launch_direct;

  // Header and run queues
  wire                     hdr_push;
  wire                     hdr_in_ready;
  reg  [        HDR_W-1:0] hdr_entry;
  wire [              1:0] run_push;
  wire [              1:0] run_in_ready;
  reg  [        RUN_W-1:0] run_entry;
  wire                     run_ready;

  // Per master walkers and line buffers
  wire [2*`TRV_DATA_W-1:0] peek0;
  wire [2*`TRV_DATA_W-1:0] peek1;
  wire [              5:0] line_count;
  wire [              3:0] line_pop;
  wire [              1:0] walk_idle;
  wire                     fmt_idle;

  // ==========================================================================
  // Request and slot queues
  // ==========================================================================
  assign req_entry = {
    req_kind,
    req_master,
    req_start,
    req_end,
    req_chunk_end,
    req_lead,
    req_trail,
    req_mps,
    req_rcb,
    req_rid,
    req_tag,
    req_tc,
    req_attr
  };

  trv_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (32),
      .ADDR_W (5),
      .COUNT_W(6)
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (req_ready),
      .in_data  (req_entry),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data (head),
      .count    (req_count_unused)
  );

  assign {head_kind, head_master, head_start, head_end, head_chunk_end, head_lead, head_trail,
          head_mps, head_rcb, head_rid, head_tag, head_tc, head_attr} = head;

  trv_fifo #(
      .WIDTH  (SLOT_W),
      .DEPTH  (SLOTS),
      .ADDR_W (SLOT_W),
      .COUNT_W(SLOT_W + 1)
  ) u_slot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slot_push),
      .in_ready (slot_ready_unused),
      .in_data  (slot_value),
      .out_valid(slot_valid),
      .out_ready(slot_pop),
      .out_data (slot_head),
      .count    (slot_count_unused)
  );

  // ==========================================================================
  // Completion planning
  // ==========================================================================
  function [10:0] floor_rcb;
    input [10:0] dw;
    input rcb;
    begin
      floor_rcb = dw & (rcb ? 11'h7e0 : 11'h7f0);
    end
  endfunction

  function [10:0] chunk_end;
    input [10:0] start_dw;
    input [10:0] end_dw;
    input rcb;
    begin
      if ((end_dw - start_dw) <= 11'd128) begin
        chunk_end = end_dw;
      end else begin
        chunk_end = floor_rcb(start_dw + 11'd128, rcb);
      end
    end
  endfunction

  function [31:0] header_dw0;
    input with_data;
    input [2:0] tc;
    input [2:0] attr;
    input [9:0] len;
    begin
      header_dw0                 = 32'd0;
      header_dw0[`TRV_H0_FMT]    = with_data ? `TRV_FMT_3DW_DATA : `TRV_FMT_3DW;
      header_dw0[`TRV_H0_TYPE]   = `TRV_TYPE_CPL;
      header_dw0[`TRV_H0_TC]     = tc;
      header_dw0[`TRV_H0_ATTR2]  = attr[2];
      header_dw0[`TRV_H0_ATTR10] = attr[1:0];
      header_dw0[`TRV_H0_LEN]    = len;
    end
  endfunction

  assign mps_dw = (head_mps == 2'd0) ? 11'd32 : (head_mps == 2'd1) ? 11'd64 : 11'd128;
  assign mps_limit = floor_rcb(cpl_start_reg + mps_dw, head_rcb);
  assign rest = chunk_end_reg - cpl_start_reg;
  assign fits = (rest <= mps_dw);
  assign cpl_end = fits ? chunk_end_reg : mps_limit;
  assign chunk_last_beat = chunk_end_reg[7:4] - chunk_line_reg - {3'b000, (chunk_end_reg[3:0] == 4'd0)};
  assign mps_last_beat = mps_limit[7:4] - chunk_line_reg - 4'd1;
  // Byte offsets are kept modulo 4 KB, which is also the byte count encoding
  assign start_byte = {cpl_start_reg[9:0], 2'b00} + (first_cpl_reg ? {10'd0, head_lead} : 12'd0);
  assign end_byte = {head_end[9:0], 2'b00} - {10'd0, head_trail};
  assign next_chunk_end = chunk_end(chunk_end_reg, head_end, head_rcb);

  // Status of the current slot
  assign received = slot_rcv[{head_master, slot_reg, 2'b00}+:4];
  assign err = slot_err[{head_master, slot_reg}];
  assign err_beat = slot_err_beat[{head_master, slot_reg, 2'b00}+:4];
  assign decerr = slot_decerr[{head_master, slot_reg}];

  assign all_arrived = (received > last_beat_reg);
  assign chunk_arrived = (received > chunk_last_beat_reg);
  assign err_hit = err && (err_beat <= last_beat_reg);

  // Launch decisions
  assign launch_direct = (state_reg == ST_IDLE) && req_valid && (head_kind != KIND_MRD) &&
      (hdr_in_ready || !port_running);
  assign launch_discard = (state_reg == ST_LAUNCH) && discard_reg && chunk_arrived && run_ready;
  assign launch_error = (state_reg == ST_LAUNCH) && !discard_reg && err_hit &&
      (hdr_in_ready || !port_running);
  assign launch_data = (state_reg == ST_LAUNCH) && !discard_reg && !err_hit && all_arrived &&
      run_ready && (hdr_in_ready || !port_running);
  assign chunk_done = launch_discard || (launch_data && (cpl_end_reg == chunk_end_reg));

  assign req_pop = launch_direct || (chunk_done && (chunk_end_reg == head_end));
  assign slot_pop = (state_reg == ST_PLAN) && !slot_loaded_reg && slot_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      discard_reg     <= 1'b0;
      slot_loaded_reg <= 1'b0;
      rresp_err_reg   <= 1'b0;
    end else begin
      rresp_err_reg <= launch_error;
      case (state_reg)
        ST_IDLE: begin
          if (req_valid && (head_kind == KIND_MRD)) begin
            state_reg       <= ST_PLAN;
            discard_reg     <= 1'b0;
            slot_loaded_reg <= 1'b0;
          end
        end
        ST_PLAN: begin
          if (slot_loaded_reg || slot_valid) begin
            state_reg       <= ST_LAUNCH;
            slot_loaded_reg <= 1'b1;
          end
        end
        default: begin
          if (launch_error) begin
            discard_reg <= 1'b1;
          end
          if (chunk_done) begin
            state_reg       <= (chunk_end_reg == head_end) ? ST_IDLE : ST_PLAN;
            slot_loaded_reg <= 1'b0;
          end else if (launch_data) begin
            state_reg <= ST_PLAN;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      ST_IDLE: begin
        chunk_line_reg <= head_start[7:4];
        cpl_start_reg  <= {1'b0, head_start};
        chunk_end_reg  <= head_chunk_end;
        first_cpl_reg  <= 1'b1;
      end
      ST_PLAN: begin
        if (slot_pop) begin
          slot_reg      <= slot_head;
          slot_base_reg <= {1'b0, slot_head, 3'b000} + {4'b0000, slot_head};
        end
        cpl_end_reg         <= cpl_end;
        first_beat_reg      <= cpl_start_reg[7:4] - chunk_line_reg;
        last_beat_reg       <= fits ? chunk_last_beat : mps_last_beat;
        chunk_last_beat_reg <= chunk_last_beat;
        length_reg          <= fits ? rest[7:0] : mps_limit[7:0] - cpl_start_reg[7:0];
        byte_count_reg      <= end_byte - start_byte;
        lower_addr_reg      <= start_byte[6:0];
      end
      default: begin
        if (chunk_done) begin
          chunk_line_reg <= chunk_end_reg[7:4];
          cpl_start_reg  <= chunk_end_reg;
          chunk_end_reg  <= next_chunk_end;
          first_cpl_reg  <= 1'b0;
        end else if (launch_data) begin
          cpl_start_reg <= cpl_end_reg;
          first_cpl_reg <= 1'b0;
        end
      end
    endcase
  end

  assign rresp_err = rresp_err_reg;

  // ==========================================================================
  // Header and run entries
  // ==========================================================================
  // Header entry: DW0, DW1, DW2, first DW offset, lines, beats, last DW,
  // payload from lines, relaxed ordering, master
  wire [3:0] data_beats;
  wire [7:0] length_plus;

  assign length_plus = length_reg + 8'd2;
  assign data_beats  = length_plus[7:4] + 4'd1;

  always @(*) begin
    if (state_reg == ST_IDLE) begin
      if (head_kind == KIND_UR) begin
        hdr_entry = {
          header_dw0(1'b0, head_tc, head_attr, 10'd0),
          COMPLETER_ID,
          `TRV_CPL_UR,
          1'b0,
          12'd4,
          head_rid,
          head_tag,
          1'b0,
          7'd0,
          4'd0,
          4'd0,
          4'd1,
          4'd2,
          1'b0,
          head_attr[1],
          head_master
        };
      end else begin
        hdr_entry = {
          header_dw0(1'b1, head_tc, head_attr, 10'd1),
          COMPLETER_ID,
          `TRV_CPL_SC,
          1'b0,
          12'd1,
          head_rid,
          head_tag,
          1'b0,
          head_start[4:0],
          2'b00,
          4'd0,
          4'd0,
          4'd1,
          4'd3,
          1'b0,
          head_attr[1],
          head_master
        };
      end
    end else if (err_hit) begin
      hdr_entry = {
        header_dw0(1'b0, head_tc, head_attr, 10'd0),
        COMPLETER_ID,
        decerr ? `TRV_CPL_UR : `TRV_CPL_CA,
        1'b0,
        byte_count_reg,
        head_rid,
        head_tag,
        1'b0,
        lower_addr_reg,
        4'd0,
        4'd0,
        4'd1,
        4'd2,
        1'b0,
        head_attr[1],
        head_master
      };
    end else begin
      hdr_entry = {
        header_dw0(1'b1, head_tc, head_attr, {2'b00, length_reg}),
        COMPLETER_ID,
        `TRV_CPL_SC,
        1'b0,
        byte_count_reg,
        head_rid,
        head_tag,
        1'b0,
        lower_addr_reg,
        cpl_start_reg[3:0],
        last_beat_reg - first_beat_reg + 4'd1,
        data_beats,
        length_plus[3:0],
        1'b1,
        head_attr[1],
        head_master
      };
    end
  end

  always @(*) begin
    run_entry = {
      slot_reg,
      slot_base_reg + {6'd0, first_beat_reg},
      (discard_reg ? chunk_last_beat_reg : last_beat_reg) - first_beat_reg,
      discard_reg || !port_running,
      discard_reg || (last_beat_reg == chunk_last_beat_reg)
    };
  end

  assign hdr_push  = port_running && (launch_direct || launch_error || launch_data);
  assign run_ready = head_master ? run_in_ready[1] : run_in_ready[0];
  assign run_push  = (launch_discard || launch_data) ? {head_master, !head_master} : 2'b00;

  // ==========================================================================
  // Walkers
  // ==========================================================================
  genvar master;
  generate
    for (master = 0; master < 2; master = master + 1) begin : g_walk
      trv_dmar_walk #(
          .RUN_W(RUN_W)
      ) u_walk (
          .clk         (clk),
          .rst_n       (rst_n),
          .run_push    (run_push[master]),
          .run_ready   (run_in_ready[master]),
          .run_entry   (run_entry),
          .rd_req      (rd_req[master]),
          .rd_addr     (rd_addr[master*10+:10]),
          .rd_discard  (rd_discard[master]),
          .rd_free_slot(rd_free_slot[master]),
          .rd_slot     (rd_slot[master*SLOT_W+:SLOT_W]),
          .rd_grant    (rd_grant[master]),
          .line_valid  (line_valid[master]),
          .line_data   (line_data[master*`TRV_DATA_W+:`TRV_DATA_W]),
          .peek0       (peek0[master*`TRV_DATA_W+:`TRV_DATA_W]),
          .peek1       (peek1[master*`TRV_DATA_W+:`TRV_DATA_W]),
          .line_count  (line_count[master*3+:3]),
          .line_pop    (line_pop[master*2+:2]),
          .idle        (walk_idle[master])
      );
    end
  endgenerate

  // ==========================================================================
  // Formatter
  // ==========================================================================
  trv_dmar_fmt #(
      .HDR_W(HDR_W)
  ) u_fmt (
      .clk        (clk),
      .rst_n      (rst_n),
      .hdr_push   (hdr_push),
      .hdr_ready  (hdr_in_ready),
      .hdr_entry  (hdr_entry),
      .peek0      (peek0),
      .peek1      (peek1),
      .line_count (line_count),
      .line_pop   (line_pop),
      .txc_valid  (txc_valid),
      .txc_ready  (txc_ready),
      .txc_sop    (txc_sop),
      .txc_eop    (txc_eop),
      .txc_data   (txc_data),
      .txc_last_dw(txc_last_dw),
      .txc_ro     (txc_ro),
      .idle       (fmt_idle)
  );

  // ==========================================================================
  // Link backpressure
  // ==========================================================================
  // Set while the transmit queue holds the completion stream back, cleared
  // when the planner waits for data or the port runs dry, so data that only
  // waits behind an earlier read of the port never counts as held by the link.
  always @(posedge clk) begin
    if (!rst_n) begin
      backed_up_reg <= 1'b0;
    end else if (txc_valid && !txc_ready) begin
      backed_up_reg <= 1'b1;
    end else if (((state_reg == ST_LAUNCH) && !discard_reg && !err_hit && !all_arrived) ||
                 fmt_idle) begin
      backed_up_reg <= 1'b0;
    end
  end

  assign backed_up = backed_up_reg;

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign idle = !req_valid && !slot_valid && (state_reg == ST_IDLE) && fmt_idle &&
      (walk_idle == 2'b11);

endmodule

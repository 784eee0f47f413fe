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

    // Entries in issue order, one per AR or per request without data
    input  wire                        ent_push,
    output wire [`TRV_CPL_ENTRY_W-1:0] ent_tail,
    output wire                        ent_release,
    input  wire [                 1:0] ent_kind,
    input  wire                        ent_master,
    input  wire [  `TRV_AR_SLOT_W-1:0] ent_slot,
    input  wire [                10:0] ent_start,
    input  wire [                10:0] ent_chunk_end,
    input  wire [                10:0] ent_end,
    input  wire                        ent_first,
    input  wire [                 1:0] ent_lead,
    input  wire [                 1:0] ent_trail,
    input  wire [                 1:0] ent_mps,
    input  wire                        ent_rcb,
    input  wire [                15:0] ent_rid,
    input  wire [      `TRV_TAG_W-1:0] ent_tag,
    input  wire [                 2:0] ent_tc,
    input  wire [                 2:0] ent_attr,

    // Last beat of an AR stored, per master
    input wire [                   1:0] done_valid,
    input wire [2*`TRV_CPL_ENTRY_W-1:0] done_entry,

    // Slot status of both masters
    input wire [2*`TRV_AR_SLOTS*9-1:0] slot_bank,
    input wire [  2*`TRV_AR_SLOTS-1:0] slot_err,
    input wire [2*`TRV_AR_SLOTS*4-1:0] slot_err_beat,
    input wire [  2*`TRV_AR_SLOTS-1:0] slot_decerr,

    // Line reads, one request per master and bank
    output wire [                 3:0] rd_req,
    output wire [`TRV_ROB_TABLE_W-1:0] rd_addr,
    output wire                        rd_discard,
    output wire                        rd_free_slot,
    output wire [  `TRV_AR_SLOT_W-1:0] rd_slot,
    input  wire [                 3:0] rd_grant,
    input  wire [                 3:0] line_valid,
    input  wire [   4*`TRV_DATA_W-1:0] line_data,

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
  localparam ENTRIES = `TRV_CPL_ENTRIES;
  localparam ENTRY_W = `TRV_CPL_ENTRY_W;
  localparam [ENTRY_W:0] RING_SIZE = `TRV_CPL_ENTRIES;
  localparam TABLE_W = `TRV_ROB_TABLE_W;
  localparam BEATS = 9;

  localparam KIND_MRD = 2'd0;
  localparam KIND_UR = 2'd2;

  localparam ST_IDLE = 3'd0;
  localparam ST_LOAD = 3'd1;
  localparam ST_DIRECT = 3'd2;
  localparam ST_PLAN = 3'd3;
  localparam ST_LAUNCH = 3'd4;

  // Entry fields
  localparam KIND_W = 2;
  localparam EDGE_W = 11;
  localparam BYTE_W = 2;
  localparam MPS_W = 2;
  localparam RID_W = 16;
  localparam TC_W = 3;
  localparam ATTR_W = 3;
  localparam HDR_DW_W = 32;
  localparam LINE_DW_W = 4;
  localparam BEAT_W = 4;

  localparam ENT_W = KIND_W + 1 + SLOT_W + 3 * EDGE_W + 1 + 2 * BYTE_W + MPS_W + 1 + RID_W +
      `TRV_TAG_W + TC_W + ATTR_W;
  localparam HDR_W = 3 * HDR_DW_W + LINE_DW_W + 2 * BEAT_W + `TRV_LAST_DW_W + 2;
  localparam RUN_W = 1 + SLOT_W + TABLE_W + BEAT_W + 2 + BEATS;

  localparam [4:0] DEVICE = PORT;
  localparam [15:0] COMPLETER_ID = {8'h00, DEVICE, 3'b000};

  // Entry ring
  reg  [      ENTRY_W:0] head_reg;
  reg  [      ENTRY_W:0] tail_reg;
  reg  [    ENTRIES-1:0] valid_reg;
  reg  [    ENTRIES-1:0] done_reg;
  reg  [    ENTRIES-1:0] killed_reg;
  reg  [    ENTRIES-1:0] follow_reg;
  reg                    pick_valid_reg;
  reg  [    ENTRY_W-1:0] pick_reg;
  wire [    ENTRIES-1:0] ready;
  wire [    ENTRIES-1:0] candidate;
  wire [    ENTRIES-1:0] rotated;
  wire [    ENTRY_W-1:0] offset;
  wire [      ENT_W-1:0] ent_data;
  wire [      ENT_W-1:0] ent_read;
  wire [    ENTRY_W-1:0] head_index;
  wire [    ENTRY_W-1:0] tail_index;
  wire                   pick_valid;
  wire [    ENTRY_W-1:0] pick;
  wire                   head_move;
  wire                   entry_finish;

  // Current entry
  reg  [    ENTRY_W-1:0] cur_reg;
  reg  [     KIND_W-1:0] head_kind;
  reg                    head_master;
  reg  [     SLOT_W-1:0] head_slot;
  reg  [            4:0] head_start_dw;
  reg  [     EDGE_W-1:0] head_chunk_end;
  reg  [     EDGE_W-1:0] head_end;
  reg  [     BYTE_W-1:0] head_lead;
  reg  [     BYTE_W-1:0] head_trail;
  reg  [      MPS_W-1:0] head_mps;
  reg                    head_rcb;
  reg  [      RID_W-1:0] head_rid;
  reg  [ `TRV_TAG_W-1:0] head_tag;
  reg  [       TC_W-1:0] head_tc;
  reg  [     ATTR_W-1:0] head_attr;

  // Planner
  reg  [            2:0] state_reg;
  reg  [            3:0] chunk_line_reg;
  reg  [           10:0] cpl_start_reg;
  reg                    first_cpl_reg;
  reg                    discard_reg;
  reg  [            9:0] slot_base_reg;
  reg  [           10:0] cpl_end_reg;
  reg  [            3:0] first_beat_reg;
  reg  [            3:0] last_beat_reg;
  reg  [            3:0] chunk_last_beat_reg;
  reg  [            7:0] length_reg;
  reg  [           11:0] byte_count_reg;
  reg  [            6:0] lower_addr_reg;
  reg                    rresp_err_reg;
  reg                    backed_up_reg;

  wire [           10:0] mps_dw;
  wire [           10:0] mps_limit;
  wire [           10:0] rest;
  wire                   fits;
  wire [           10:0] cpl_end;
  wire [            3:0] chunk_last_beat;
  wire [            3:0] mps_last_beat;
  wire [           11:0] start_byte;
  wire [           11:0] end_byte;
  wire [      BEATS-1:0] banks;
  wire                   err;
  wire [            3:0] err_beat;
  wire                   decerr;
  wire                   err_hit;
  wire                   chunk_done;
  wire                   launch_data;
  wire                   launch_error;
  wire                   launch_discard;
  wire                   launch_direct;

  // Header and run queues
  wire                   hdr_push;
  wire                   hdr_in_ready;
  reg  [      HDR_W-1:0] hdr_entry;
  wire                   run_push;
  wire                   run_in_ready;
  reg  [      RUN_W-1:0] run_entry;

  // Walker and formatter
  wire [`TRV_DATA_W-1:0] peek0;
  wire [`TRV_DATA_W-1:0] peek1;
  wire [            2:0] line_count;
  wire [            1:0] line_pop;
  wire                   walk_idle;
  wire                   fmt_idle;

  // ==========================================================================
  // Entry ring
  // ==========================================================================
  // Entries are written in issue order and leave the ring from its head
  // once finished. The fields sit in a RAM and the flags in flops.
  assign ent_data = {
    ent_kind,
    ent_master,
    ent_slot,
    ent_start,
    ent_chunk_end,
    ent_end,
    ent_first,
    ent_lead,
    ent_trail,
    ent_mps,
    ent_rcb,
    ent_rid,
    ent_tag,
    ent_tc,
    ent_attr
  };

  trv_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (ENT_W),
      .ADDR_W(ENTRY_W)
  ) u_entries (
      .clk    (clk),
      .wr_en  (ent_push),
      .wr_addr(tail_index),
      .wr_data(ent_data),
      .rd_en  (state_reg == ST_IDLE),
      .rd_addr(pick),
      .rd_data(ent_read)
  );

  // Pointers carry a wrap bit, so a full ring is told from an empty one
  assign head_index = head_reg[ENTRY_W-1:0];
  assign tail_index = tail_reg[ENTRY_W-1:0];
  assign ent_tail = tail_index;
  assign head_move = (head_reg != tail_reg) && !valid_reg[head_index];
  assign ent_release = head_move;

  // An entry is ready when its data is complete and, for a later AR of a
  // request, the AR before it has been planned. That AR is the entry just
  // below, because the entries of a request are written back to back. At
  // the head the entry below may already hold a new request.
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_ready
      assign ready[entry] = valid_reg[entry] && done_reg[entry] &&
          (!follow_reg[entry] || !valid_reg[(entry+ENTRIES-1)%ENTRIES] || (head_index == entry));
    end
  endgenerate

  // Oldest ready entry, counted from the head. The entry being planned is
  // left out, because it is still valid in the cycle its last completion
  // launches.
  wire any_ready;

  trv_first_set #(
      .WIDTH  (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_oldest (
      .bits (rotated),
      .found(any_ready),
      .index(offset)
  );

  assign candidate = ready & ~((state_reg != ST_IDLE) ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << cur_reg) :
      {ENTRIES{1'b0}});
  assign rotated = (candidate >> head_index) | (candidate << (RING_SIZE - {1'b0, head_index}));

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= any_ready && !((state_reg == ST_IDLE) && pick_valid_reg);
    end
    pick_reg <= head_index + offset;
  end

  assign pick = pick_reg;
  assign pick_valid = pick_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg   <= {(ENTRY_W + 1) {1'b0}};
      tail_reg   <= {(ENTRY_W + 1) {1'b0}};
      valid_reg  <= {ENTRIES{1'b0}};
      done_reg   <= {ENTRIES{1'b0}};
      killed_reg <= {ENTRIES{1'b0}};
      follow_reg <= {ENTRIES{1'b0}};
    end else begin
      if (head_move) begin
        head_reg <= head_reg + 1'b1;
      end
      if (entry_finish) begin
        valid_reg[cur_reg] <= 1'b0;
        if (discard_reg && (head_chunk_end != head_end)) begin
          killed_reg[cur_reg+1'b1] <= 1'b1;
        end
      end
      if (done_valid[0]) begin
        done_reg[done_entry[0+:ENTRY_W]] <= 1'b1;
      end
      if (done_valid[1]) begin
        done_reg[done_entry[ENTRY_W+:ENTRY_W]] <= 1'b1;
      end
      if (ent_push) begin
        tail_reg               <= tail_reg + 1'b1;
        valid_reg[tail_index]  <= 1'b1;
        done_reg[tail_index]   <= (ent_kind != KIND_MRD);
        killed_reg[tail_index] <= 1'b0;
        follow_reg[tail_index] <= !ent_first;
      end
    end
  end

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
  assign rest = head_chunk_end - cpl_start_reg;
  assign fits = (rest <= mps_dw);
  assign cpl_end = fits ? head_chunk_end : mps_limit;
  assign chunk_last_beat = head_chunk_end[7:4] - chunk_line_reg -
      {3'b000, (head_chunk_end[3:0] == 4'd0)};
  assign mps_last_beat = mps_limit[7:4] - chunk_line_reg - 4'd1;
  // Byte offsets are kept modulo 4 KB, which is also the byte count encoding
  assign start_byte = {cpl_start_reg[9:0], 2'b00} + (first_cpl_reg ? {10'd0, head_lead} : 12'd0);
  assign end_byte = {head_end[9:0], 2'b00} - {10'd0, head_trail};

  // Status of the current slot, complete once its entry is taken
  assign banks = slot_bank[{head_master, head_slot}*BEATS+:BEATS];
  assign err = slot_err[{head_master, head_slot}];
  assign err_beat = slot_err_beat[{head_master, head_slot, 2'b00}+:4];
  assign decerr = slot_decerr[{head_master, head_slot}];
  assign err_hit = err && (err_beat <= last_beat_reg);

  // Launch decisions
  assign launch_direct = (state_reg == ST_DIRECT) && (hdr_in_ready || !port_running);
  assign launch_discard = (state_reg == ST_LAUNCH) && discard_reg && run_in_ready;
  assign launch_error = (state_reg == ST_LAUNCH) && !discard_reg && err_hit &&
      (hdr_in_ready || !port_running);
  assign launch_data = (state_reg == ST_LAUNCH) && !discard_reg && !err_hit && run_in_ready &&
      (hdr_in_ready || !port_running);
  assign chunk_done = launch_discard || (launch_data && (cpl_end_reg == head_chunk_end));
  assign entry_finish = launch_direct || chunk_done;

  // Fields of the entry as it is read
  wire [    KIND_W-1:0] load_kind;
  wire                  load_master;
  wire [    SLOT_W-1:0] load_slot;
  wire [    EDGE_W-1:0] load_start;
  wire [    EDGE_W-1:0] load_chunk_end;
  wire [    EDGE_W-1:0] load_end;
  wire                  load_first;
  wire [    BYTE_W-1:0] load_lead;
  wire [    BYTE_W-1:0] load_trail;
  wire [     MPS_W-1:0] load_mps;
  wire                  load_rcb;
  wire [     RID_W-1:0] load_rid;
  wire [`TRV_TAG_W-1:0] load_tag;
  wire [      TC_W-1:0] load_tc;
  wire [    ATTR_W-1:0] load_attr;

  assign {load_kind, load_master, load_slot, load_start, load_chunk_end, load_end, load_first,
          load_lead, load_trail, load_mps, load_rcb, load_rid, load_tag, load_tc, load_attr} =
      ent_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      discard_reg   <= 1'b0;
      rresp_err_reg <= 1'b0;
    end else begin
      rresp_err_reg <= launch_error;
      case (state_reg)
        ST_IDLE: begin
          if (pick_valid) begin
            state_reg <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_reg   <= (load_kind == KIND_MRD) ? ST_PLAN : ST_DIRECT;
          discard_reg <= killed_reg[cur_reg];
        end
        ST_DIRECT: begin
          if (launch_direct) begin
            state_reg <= ST_IDLE;
          end
        end
        ST_PLAN: begin
          state_reg <= ST_LAUNCH;
        end
        default: begin
          if (launch_error) begin
            discard_reg <= 1'b1;
          end
          if (chunk_done) begin
            state_reg <= ST_IDLE;
          end else if (launch_data) begin
            state_reg <= ST_PLAN;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_IDLE) && pick_valid) begin
      cur_reg <= pick;
    end
    if (state_reg == ST_LOAD) begin
      head_kind      <= load_kind;
      head_master    <= load_master;
      head_slot      <= load_slot;
      head_start_dw  <= load_start[4:0];
      head_chunk_end <= load_chunk_end;
      head_end       <= load_end;
      head_lead      <= load_lead;
      head_trail     <= load_trail;
      head_mps       <= load_mps;
      head_rcb       <= load_rcb;
      head_rid       <= load_rid;
      head_tag       <= load_tag;
      head_tc        <= load_tc;
      head_attr      <= load_attr;
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      ST_LOAD: begin
        chunk_line_reg <= load_start[7:4];
        cpl_start_reg  <= load_start;
        first_cpl_reg  <= load_first;
        slot_base_reg  <= {1'b0, load_slot, 3'b000} + {4'b0000, load_slot};
      end
      ST_PLAN: begin
        cpl_end_reg         <= cpl_end;
        first_beat_reg      <= cpl_start_reg[7:4] - chunk_line_reg;
        last_beat_reg       <= fits ? chunk_last_beat : mps_last_beat;
        chunk_last_beat_reg <= chunk_last_beat;
        length_reg          <= fits ? rest[7:0] : mps_limit[7:0] - cpl_start_reg[7:0];
        byte_count_reg      <= end_byte - start_byte;
        lower_addr_reg      <= start_byte[6:0];
      end
      ST_LAUNCH: begin
        if (launch_data) begin
          cpl_start_reg <= cpl_end_reg;
          first_cpl_reg <= 1'b0;
        end
      end
      default: begin
      end
    endcase
  end

  assign rresp_err = rresp_err_reg;

  // ==========================================================================
  // Header and run entries
  // ==========================================================================
  // Header entry: DW0, DW1, DW2, first DW offset, lines, beats, last DW,
  // payload from lines, relaxed ordering
  wire [3:0] data_beats;
  wire [7:0] length_plus;
  wire [3:0] run_first;

  assign length_plus = length_reg + 8'd2;
  assign data_beats  = length_plus[7:4] + 4'd1;

  always @(*) begin
    if (state_reg == ST_DIRECT) begin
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
          head_attr[1]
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
          head_start_dw,
          2'b00,
          4'd0,
          4'd0,
          4'd1,
          4'd3,
          1'b0,
          head_attr[1]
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
        head_attr[1]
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
        head_attr[1]
      };
    end
  end

  assign run_first = discard_reg ? chunk_last_beat_reg : last_beat_reg;

  always @(*) begin
    run_entry = {
      head_master,
      head_slot,
      slot_base_reg + {6'd0, first_beat_reg},
      run_first - first_beat_reg,
      discard_reg || !port_running,
      discard_reg || (last_beat_reg == chunk_last_beat_reg),
      banks >> first_beat_reg
    };
  end

  assign hdr_push = port_running && (launch_direct || launch_error || launch_data);
  assign run_push = launch_discard || launch_data;

  // ==========================================================================
  // Walker
  // ==========================================================================
  trv_dmar_walk #(
      .RUN_W(RUN_W)
  ) u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_push    (run_push),
      .run_ready   (run_in_ready),
      .run_entry   (run_entry),
      .rd_req      (rd_req),
      .rd_addr     (rd_addr),
      .rd_discard  (rd_discard),
      .rd_free_slot(rd_free_slot),
      .rd_slot     (rd_slot),
      .rd_grant    (rd_grant),
      .line_valid  (line_valid),
      .line_data   (line_data),
      .peek0       (peek0),
      .peek1       (peek1),
      .line_count  (line_count),
      .line_pop    (line_pop),
      .idle        (walk_idle)
  );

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
  // when the planner has nothing ready or the port runs dry, so data that
  // only waits for memory never counts as held by the link.
  always @(posedge clk) begin
    if (!rst_n) begin
      backed_up_reg <= 1'b0;
    end else if (txc_valid && !txc_ready) begin
      backed_up_reg <= 1'b1;
    end else if (((state_reg == ST_IDLE) && !pick_valid) || fmt_idle) begin
      backed_up_reg <= 1'b0;
    end
  end

  assign backed_up = backed_up_reg;

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign idle = (head_reg == tail_reg) && (state_reg == ST_IDLE) && fmt_idle && walk_idle;

endmodule

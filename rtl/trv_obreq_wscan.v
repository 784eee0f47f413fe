// ============================================================================
// trv_obreq_wscan.v : write strobe scan into MWr segments
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_wscan (
    input wire clk,
    input wire rst_n,

    // Burst start
    input  wire                     start,
    input  wire [`TRV_S_ADDR_W-1:0] start_addr,
    input  wire [              2:0] start_size,
    input  wire [              8:0] start_beats,
    input  wire [              1:0] start_mps,
    input  wire [              1:0] start_port,
    output wire                     taking,
    output wire                     active,

    // W beats, data goes to the buffer at slot_ptr
    input  wire                   w_valid,
    output wire                   w_ready,
    input  wire [`TRV_STRB_W-1:0] w_strb,
    output wire [            3:0] slot_ptr,
    input  wire [            4:0] free_ptr,

    // Segments
    output wire                     seg_valid,
    input  wire                     seg_ready,
    output reg  [`TRV_OB_SEG_W-1:0] seg
);

  localparam DWS = `TRV_DW_PER_BEAT;
  localparam [4:0] SLOTS = 5'd16;

  // ==========================================================================
  // Burst and beat state
  // ==========================================================================
  reg  [              8:0] beats_left_reg;
  reg  [`TRV_S_ADDR_W-1:0] beat_addr_reg;
  reg  [              2:0] size_reg;
  reg  [              1:0] mps_reg;
  reg  [              1:0] port_reg;
  reg  [              4:0] wr_ptr_reg;

  reg                      beat_valid_reg;
  reg  [  `TRV_STRB_W-1:0] strb_reg;
  reg  [              4:0] beat_slot_reg;
  reg  [             41:0] block_reg;
  reg                      last_reg;
  reg  [              4:0] pos_reg;

  // Open run
  reg                      run_open_reg;
  reg  [             45:0] run_dwaddr_reg;
  reg  [              3:0] run_slot_reg;
  reg  [              3:0] run_dw_reg;
  reg  [              7:0] run_len_reg;
  reg  [              3:0] run_fbe_reg;
  reg  [              3:0] run_lbe_reg;

  wire                     narrow;
  wire                     space;
  wire                     beat_done;
  wire                     stall;
  wire                     w_take;

  assign narrow   = (size_reg != 3'd6);
  assign space    = ((wr_ptr_reg - free_ptr) != SLOTS);
  assign taking   = (beats_left_reg != 9'd0);
  assign active   = taking || beat_valid_reg;
  assign w_ready  = taking && space && (!beat_valid_reg || (beat_done && !stall));
  assign w_take   = w_valid && w_ready;
  assign slot_ptr = wr_ptr_reg[3:0];

  // ==========================================================================
  // DW classes
  // ==========================================================================
  reg     [DWS-1:0] dw_enabled;
  reg     [DWS-1:0] dw_full;
  reg     [DWS-1:0] dw_upper;
  reg     [DWS-1:0] dw_lower;
  reg     [    3:0] dw_be      [0:DWS-1];
  integer           dw;

  // A multi-DW TLP starts on a DW whose bytes reach byte 3 and ends on one
  // whose bytes start at byte 0, with full DWs between
  always @* begin
    for (dw = 0; dw < DWS; dw = dw + 1) begin
      dw_be[dw] = strb_reg[4*dw+:4];
      dw_enabled[dw] = (dw_be[dw] != 4'b0000);
      dw_full[dw] = (dw_be[dw] == 4'b1111);
      dw_upper[dw]   = (dw_be[dw] == 4'b1000) || (dw_be[dw] == 4'b1100) ||
          (dw_be[dw] == 4'b1110) || (dw_be[dw] == 4'b1111);
      dw_lower[dw]   = (dw_be[dw] == 4'b0001) || (dw_be[dw] == 4'b0011) ||
          (dw_be[dw] == 4'b0111) || (dw_be[dw] == 4'b1111);
    end
  end

  // ==========================================================================
  // Run boundaries
  // ==========================================================================
  reg [4:0] first_gap;
  reg [4:0] run_start;
  reg [4:0] run_gap;

  always @* begin
    first_gap = 5'd16;
    run_start = 5'd16;
    for (dw = DWS - 1; dw >= 0; dw = dw - 1) begin
      if (!dw_full[dw]) begin
        first_gap = dw[4:0];
      end
      if (dw_enabled[dw] && (dw[4:0] >= pos_reg)) begin
        run_start = dw[4:0];
      end
    end
  end

  always @* begin
    run_gap = 5'd16;
    for (dw = DWS - 1; dw >= 0; dw = dw - 1) begin
      if (!dw_full[dw] && (dw[4:0] > run_start)) begin
        run_gap = dw[4:0];
      end
    end
  end

  // ==========================================================================
  // Scan step
  // ==========================================================================
  reg         emit;
  reg         emit_tlp;
  reg         done_here;
  reg         open_next;
  reg  [ 4:0] pos_next;
  reg  [45:0] seg_dwaddr;
  reg  [ 3:0] seg_slot;
  reg  [ 3:0] seg_dw;
  reg  [ 7:0] seg_len;
  reg  [ 3:0] seg_fbe;
  reg  [ 3:0] seg_lbe;
  wire        mps_break;
  wire [45:0] beat_dwaddr;
  wire [ 3:0] start_dw;
  wire [ 3:0] gap_dw;
  wire [ 3:0] first_gap_dw;

  assign mps_break = narrow ||
      (({1'b0, mps_reg} == `TRV_MPS_128) && (block_reg[0] == 1'b0)) ||
      (({1'b0, mps_reg} == `TRV_MPS_256) && (block_reg[1:0] == 2'b00)) ||
      (({1'b0, mps_reg} == `TRV_MPS_512) && (block_reg[2:0] == 3'b000));
  assign beat_dwaddr = {block_reg, 4'd0};
  assign start_dw = run_start[3:0];
  assign gap_dw = run_gap[3:0];
  assign first_gap_dw = first_gap[3:0];

  always @* begin
    emit       = 1'b0;
    emit_tlp   = 1'b0;
    done_here  = 1'b0;
    open_next  = 1'b0;
    pos_next   = pos_reg;
    seg_dwaddr = run_dwaddr_reg;
    seg_slot   = run_slot_reg;
    seg_dw     = run_dw_reg;
    seg_len    = run_len_reg;
    seg_fbe    = run_fbe_reg;
    seg_lbe    = run_lbe_reg;
    if (run_open_reg) begin
      emit     = 1'b1;
      emit_tlp = 1'b1;
      if (mps_break) begin
        // Close the run before this beat
      end else if (first_gap == 5'd16) begin
        seg_len = run_len_reg + 8'd16;
        seg_lbe = 4'b1111;
        if (last_reg) begin
          done_here = 1'b1;
        end else begin
          emit      = 1'b0;
          emit_tlp  = 1'b0;
          done_here = 1'b1;
          open_next = 1'b1;
        end
      end else if (dw_enabled[first_gap_dw] && dw_lower[first_gap_dw]) begin
        seg_len   = run_len_reg + {3'd0, first_gap} + 8'd1;
        seg_lbe   = dw_be[first_gap_dw];
        pos_next  = first_gap + 5'd1;
        done_here = (first_gap == 5'd15);
      end else begin
        seg_len  = run_len_reg + {3'd0, first_gap};
        seg_lbe  = (first_gap != 5'd0) ? 4'b1111 : run_lbe_reg;
        pos_next = first_gap;
      end
    end else begin
      seg_dwaddr = beat_dwaddr | {42'd0, start_dw};
      seg_slot   = beat_slot_reg[3:0];
      seg_dw     = start_dw;
      seg_fbe    = dw_be[start_dw];
      emit       = 1'b1;
      emit_tlp   = 1'b1;
      if (run_start == 5'd16) begin
        emit_tlp  = 1'b0;
        done_here = 1'b1;
      end else if (!dw_upper[start_dw]) begin
        seg_len   = 8'd1;
        pos_next  = run_start + 5'd1;
        done_here = (run_start == 5'd15);
      end else if (run_gap == 5'd16) begin
        seg_len   = {3'd0, 5'd16 - run_start};
        seg_lbe   = dw_be[15];
        done_here = 1'b1;
        if (!last_reg && !narrow) begin
          emit      = 1'b0;
          emit_tlp  = 1'b0;
          open_next = 1'b1;
        end
      end else if (dw_enabled[gap_dw] && dw_lower[gap_dw]) begin
        seg_len   = {3'd0, run_gap - run_start} + 8'd1;
        seg_lbe   = dw_be[gap_dw];
        pos_next  = run_gap + 5'd1;
        done_here = (run_gap == 5'd15);
      end else begin
        seg_len  = {3'd0, run_gap - run_start};
        seg_lbe  = 4'b1111;
        pos_next = run_gap;
      end
    end
    if (seg_len == 8'd1) begin
      seg_lbe = 4'b0000;
    end
  end

  assign stall     = beat_valid_reg && emit && !seg_ready;
  assign beat_done = beat_valid_reg && done_here;
  assign seg_valid = beat_valid_reg && emit;

  always @* begin
    seg                      = {`TRV_OB_SEG_W{1'b0}};
    seg[`TRV_OB_SEG_TLP]     = emit_tlp;
    seg[`TRV_OB_SEG_END]     = done_here && last_reg;
    seg[`TRV_OB_SEG_FREE_TO] = done_here ? beat_slot_reg + 5'd1 : beat_slot_reg;
    seg[`TRV_OB_SEG_PORT]    = port_reg;
    seg[`TRV_OB_SEG_IS64]    = (seg_dwaddr[45:30] != 16'h0000);
    seg[`TRV_OB_SEG_DWADDR]  = seg_dwaddr;
    seg[`TRV_OB_SEG_SLOT]    = seg_slot;
    seg[`TRV_OB_SEG_DW]      = seg_dw;
    seg[`TRV_OB_SEG_LENDW]   = seg_len;
    seg[`TRV_OB_SEG_FBE]     = seg_fbe;
    seg[`TRV_OB_SEG_LBE]     = seg_lbe;
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  wire [6:0] size_bytes;
  wire [`TRV_S_ADDR_W-1:0] aligned_addr;

  assign size_bytes   = 7'd1 << size_reg;
  assign aligned_addr = beat_addr_reg & ~{41'd0, size_bytes - 7'd1};

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_left_reg <= 9'd0;
      wr_ptr_reg     <= 5'd0;
      beat_valid_reg <= 1'b0;
      run_open_reg   <= 1'b0;
      pos_reg        <= 5'd0;
    end else begin
      if (start) begin
        beats_left_reg <= start_beats;
      end else if (w_take) begin
        beats_left_reg <= beats_left_reg - 9'd1;
      end
      if (w_take) begin
        wr_ptr_reg <= wr_ptr_reg + 5'd1;
      end

      if (w_take) begin
        beat_valid_reg <= 1'b1;
        pos_reg        <= 5'd0;
      end else if (beat_done && !stall) begin
        beat_valid_reg <= 1'b0;
      end else if (beat_valid_reg && !stall) begin
        pos_reg <= pos_next;
      end

      if (beat_valid_reg && !stall) begin
        run_open_reg <= open_next;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      beat_addr_reg <= start_addr;
      size_reg      <= start_size;
      mps_reg       <= start_mps;
      port_reg      <= start_port;
    end else if (w_take) begin
      beat_addr_reg <= aligned_addr + {41'd0, size_bytes};
    end
    if (w_take) begin
      strb_reg      <= w_strb;
      beat_slot_reg <= wr_ptr_reg;
      block_reg     <= beat_addr_reg[`TRV_S_ADDR_W-1:6];
      last_reg      <= (beats_left_reg == 9'd1);
    end
    if (beat_valid_reg && !stall && open_next) begin
      run_dwaddr_reg <= seg_dwaddr;
      run_slot_reg   <= seg_slot;
      run_dw_reg     <= seg_dw;
      run_len_reg    <= seg_len;
      run_fbe_reg    <= seg_fbe;
      run_lbe_reg    <= seg_lbe;
    end
  end

endmodule

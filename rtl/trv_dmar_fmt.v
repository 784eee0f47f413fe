// ============================================================================
// trv_dmar_fmt.v : completion header queue and beat formatter
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_fmt #(
    parameter HDR_W = 115
) (
    input wire clk,
    input wire rst_n,

    // Headers from the planner
    input  wire             hdr_push,
    output wire             hdr_ready,
    input  wire [HDR_W-1:0] hdr_entry,

    // Line buffer of the walker
    input  wire [`TRV_DATA_W-1:0] peek0,
    input  wire [`TRV_DATA_W-1:0] peek1,
    input  wire [            2:0] line_count,
    output wire [            1:0] line_pop,

    // Completion stream
    output wire                      txc_valid,
    input  wire                      txc_ready,
    output wire                      txc_sop,
    output wire                      txc_eop,
    output wire [   `TRV_DATA_W-1:0] txc_data,
    output wire [`TRV_LAST_DW_W-1:0] txc_last_dw,
    output wire                      txc_ro,

    output wire idle
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  wire                      hdr_valid;
  wire                      hdr_pop;
  wire [         HDR_W-1:0] hdr_head;
  wire [               2:0] hdr_count_unused;

  wire [              31:0] hdr_dw0;
  wire [              31:0] hdr_dw1;
  wire [              31:0] hdr_dw2;
  wire [               3:0] hdr_offset;
  wire [               3:0] hdr_lines;
  wire [               3:0] hdr_beats;
  wire [               3:0] hdr_last_dw;
  wire                      hdr_has_lines;
  wire                      hdr_ro;

  wire                      lead_in;
  wire                      low_real;
  wire                      high_exists;
  wire [               1:0] need;
  wire                      last_beat;
  wire                      lines_ready;
  wire                      out_free;
  wire                      emit;
  wire [               3:0] shift;
  wire [ 2*`TRV_DATA_W-1:0] window;
  // Only the low line of the shifted window forms the beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2*`TRV_DATA_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   `TRV_DATA_W-1:0] rotated;
  wire [   `TRV_DATA_W-1:0] beat_data;

  reg  [               3:0] beat_reg;
  reg                       out_valid_reg;
  reg                       out_sop_reg;
  reg                       out_eop_reg;
  reg  [   `TRV_DATA_W-1:0] out_data_reg;
  reg  [`TRV_LAST_DW_W-1:0] out_last_dw_reg;
  reg                       out_ro_reg;

  // ==========================================================================
  // Header queue
  // ==========================================================================
  trv_fifo #(
      .WIDTH  (HDR_W),
      .DEPTH  (4),
      .ADDR_W (2),
      .COUNT_W(3)
  ) u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_push),
      .in_ready (hdr_ready),
      .in_data  (hdr_entry),
      .out_valid(hdr_valid),
      .out_ready(hdr_pop),
      .out_data (hdr_head),
      .count    (hdr_count_unused)
  );

  assign {hdr_dw0, hdr_dw1, hdr_dw2, hdr_offset, hdr_lines, hdr_beats, hdr_last_dw,
          hdr_has_lines, hdr_ro} = hdr_head;

  // ==========================================================================
  // Beat assembly
  // ==========================================================================
  // A payload that starts in DW 0 to 2 of its first line fits the first beat
  // beside the header, so that beat reads only one line.
  assign lead_in = (hdr_offset < 4'd3);
  assign low_real = !(lead_in && (beat_reg == 4'd0));
  assign high_exists = ({1'b0, beat_reg} + 5'd1) < ({1'b0, hdr_lines} + {4'd0, lead_in});
  assign need = {1'b0, low_real} + {1'b0, high_exists};
  assign last_beat = (beat_reg == (hdr_beats - 4'd1));
  assign lines_ready = !hdr_has_lines || (line_count >= {1'b0, need});
  assign out_free = !out_valid_reg || txc_ready;
  assign emit = hdr_valid && lines_ready && out_free;
  assign hdr_pop = emit && last_beat;
  assign line_pop = (emit && hdr_has_lines) ? (last_beat ? need : {1'b0, low_real}) : 2'd0;

  assign shift = hdr_offset + 4'd13;
  assign window = low_real ? {peek1, peek0} : {peek0, peek0};

  // Whole-DW shift of the two-line window
  assign shifted = window >> {shift, 5'b00000};
  assign rotated = shifted[`TRV_DATA_W-1:0];

  assign beat_data = !hdr_has_lines ? {416'd0, hdr_dw2, hdr_dw1, hdr_dw0} :
      (beat_reg == 4'd0) ? {rotated[511:96], hdr_dw2, hdr_dw1, hdr_dw0} : rotated;

  // ==========================================================================
  // Output register
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg      <= 4'd0;
      out_valid_reg <= 1'b0;
    end else begin
      if (emit) begin
        beat_reg <= last_beat ? 4'd0 : beat_reg + 4'd1;
      end
      if (emit) begin
        out_valid_reg <= 1'b1;
      end else if (txc_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      out_sop_reg     <= (beat_reg == 4'd0);
      out_eop_reg     <= last_beat;
      out_data_reg    <= beat_data;
      out_last_dw_reg <= last_beat ? hdr_last_dw : 4'd15;
      out_ro_reg      <= hdr_ro;
    end
  end

  assign txc_valid = out_valid_reg;
  assign txc_sop = out_sop_reg;
  assign txc_eop = out_eop_reg;
  assign txc_data = out_data_reg;
  assign txc_last_dw = out_last_dw_reg;
  assign txc_ro = out_ro_reg;

  assign idle = !hdr_valid && !out_valid_reg;

endmodule

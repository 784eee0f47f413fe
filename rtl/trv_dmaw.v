// ============================================================================
// trv_dmaw.v : inbound posted write engine for both masters
// ============================================================================

`include "trv_defs.vh"

module trv_dmaw #(
    parameter NUM_PORTS   = 4,
    parameter OUTSTANDING = `TRV_WR_OUTSTANDING
) (
    input wire clk,
    input wire rst_n,

    // Posted issue, master 0
    input  wire [           NUM_PORTS-1:0] wr0_valid,
    output wire [           NUM_PORTS-1:0] wr0_ready,
    input  wire [NUM_PORTS*`TRV_IBD_W-1:0] wr0_desc,

    // Posted issue, master 1
    input  wire [           NUM_PORTS-1:0] wr1_valid,
    output wire [           NUM_PORTS-1:0] wr1_ready,
    input  wire [NUM_PORTS*`TRV_IBD_W-1:0] wr1_desc,

    // Posted buffer reads
    output wire [               NUM_PORTS-1:0] pb_rd_en,
    output wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_rd_line,
    input  wire [   NUM_PORTS*`TRV_DATA_W-1:0] pb_rd_data,
    input  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_rd_next,

    // Disposal
    output wire [                 NUM_PORTS-1:0] dw_free_valid,
    output wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] dw_free_head,
    output wire [  NUM_PORTS*`TRV_PB_LINE_W-1:0] dw_free_tail,
    output wire [NUM_PORTS*`TRV_PB_NLINES_W-1:0] dw_free_nlines,
    output wire [               NUM_PORTS*6-1:0] dw_free_pd,

    // Write completions
    output wire                     wc0_valid,
    output wire [              1:0] wc0_port,
    output wire [ `TRV_EPOCH_W-1:0] wc0_epoch,
    output wire [`TRV_STREAM_W-1:0] wc0_stream,
    output wire                     wc1_valid,
    output wire [              1:0] wc1_port,
    output wire [ `TRV_EPOCH_W-1:0] wc1_epoch,
    output wire [`TRV_STREAM_W-1:0] wc1_stream,
    output wire [    NUM_PORTS-1:0] bresp_err,

    // Master 0 write channels
    output wire [  `TRV_M_ID_W-1:0] m_axi0_awid,
    output wire [`TRV_M_ADDR_W-1:0] m_axi0_awaddr,
    output wire [              7:0] m_axi0_awlen,
    output wire [              2:0] m_axi0_awsize,
    output wire [              1:0] m_axi0_awburst,
    output wire [              3:0] m_axi0_awcache,
    output wire [              2:0] m_axi0_awprot,
    output wire [`TRV_M_USER_W-1:0] m_axi0_awuser,
    output wire                     m_axi0_awvalid,
    input  wire                     m_axi0_awready,
    output wire [  `TRV_DATA_W-1:0] m_axi0_wdata,
    output wire [  `TRV_STRB_W-1:0] m_axi0_wstrb,
    output wire                     m_axi0_wlast,
    output wire                     m_axi0_wvalid,
    input  wire                     m_axi0_wready,
    input  wire [  `TRV_M_ID_W-1:0] m_axi0_bid,
    input  wire [              1:0] m_axi0_bresp,
    input  wire                     m_axi0_bvalid,
    output wire                     m_axi0_bready,

    // Master 1 write channels
    output wire [  `TRV_M_ID_W-1:0] m_axi1_awid,
    output wire [`TRV_M_ADDR_W-1:0] m_axi1_awaddr,
    output wire [              7:0] m_axi1_awlen,
    output wire [              2:0] m_axi1_awsize,
    output wire [              1:0] m_axi1_awburst,
    output wire [              3:0] m_axi1_awcache,
    output wire [              2:0] m_axi1_awprot,
    output wire [`TRV_M_USER_W-1:0] m_axi1_awuser,
    output wire                     m_axi1_awvalid,
    input  wire                     m_axi1_awready,
    output wire [  `TRV_DATA_W-1:0] m_axi1_wdata,
    output wire [  `TRV_STRB_W-1:0] m_axi1_wstrb,
    output wire                     m_axi1_wlast,
    output wire                     m_axi1_wvalid,
    input  wire                     m_axi1_wready,
    input  wire [  `TRV_M_ID_W-1:0] m_axi1_bid,
    input  wire [              1:0] m_axi1_bresp,
    input  wire                     m_axi1_bvalid,
    output wire                     m_axi1_bready
);


  // --------------------------------------------------------------------------
  // Master interconnect
  // --------------------------------------------------------------------------
  localparam LINE_W = `TRV_PB_LINE_W;
  localparam NLINES_W = `TRV_PB_NLINES_W;

  wire [NUM_PORTS-1:0] held0;
  wire [NUM_PORTS-1:0] held1;
  wire [NUM_PORTS-1:0] want0;
  wire [NUM_PORTS-1:0] want1;
  wire [NUM_PORTS-1:0] pick0;
  wire [NUM_PORTS-1:0] pick1;
  wire                 conflict;
  wire                 cancel0;
  wire                 cancel1;
  reg                  tie_reg;

  wire              read_en0;
  wire [       1:0] read_port0;
  wire [LINE_W-1:0] read_line0;
  wire              read_en1;
  wire [       1:0] read_port1;
  wire [LINE_W-1:0] read_line1;

  wire                free_valid0;
  wire [  LINE_W-1:0] free_head0;
  wire [  LINE_W-1:0] free_tail0;
  wire [NLINES_W-1:0] free_nlines0;
  wire [         5:0] free_pd0;
  wire                free_valid1;
  wire [  LINE_W-1:0] free_head1;
  wire [  LINE_W-1:0] free_tail1;
  wire [NLINES_W-1:0] free_nlines1;
  wire [         5:0] free_pd1;

  wire       berr_valid0;
  wire [1:0] berr_port0;
  wire       berr_valid1;
  wire [1:0] berr_port1;

  // A port picked by both masters in one cycle goes to each in turn
  assign conflict = ((pick0 & pick1) != {NUM_PORTS{1'b0}});
  assign cancel0  = conflict && tie_reg;
  assign cancel1  = conflict && !tie_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tie_reg <= 1'b0;
    end else if (conflict) begin
      tie_reg <= !tie_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Masters
  // --------------------------------------------------------------------------
  trv_dmaw_master #(
      .NUM_PORTS  (NUM_PORTS),
      .OUTSTANDING(OUTSTANDING)
  ) u_master0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr0_valid),
      .wr_ready     (wr0_ready),
      .wr_desc      (wr0_desc),
      .other_held   (held1),
      .other_want   (want1),
      .held         (held0),
      .want         (want0),
      .pick         (pick0),
      .pick_cancel  (cancel0),
      .read_en      (read_en0),
      .read_port    (read_port0),
      .read_line    (read_line0),
      .pb_rd_data   (pb_rd_data),
      .pb_rd_next   (pb_rd_next),
      .free_valid   (free_valid0),
      .free_head    (free_head0),
      .free_tail    (free_tail0),
      .free_nlines  (free_nlines0),
      .free_pd      (free_pd0),
      .wc_valid     (wc0_valid),
      .wc_port      (wc0_port),
      .wc_epoch     (wc0_epoch),
      .wc_stream    (wc0_stream),
      .berr_valid   (berr_valid0),
      .berr_port    (berr_port0),
      .m_axi_awid   (m_axi0_awid),
      .m_axi_awaddr (m_axi0_awaddr),
      .m_axi_awlen  (m_axi0_awlen),
      .m_axi_awsize (m_axi0_awsize),
      .m_axi_awburst(m_axi0_awburst),
      .m_axi_awcache(m_axi0_awcache),
      .m_axi_awprot (m_axi0_awprot),
      .m_axi_awuser (m_axi0_awuser),
      .m_axi_awvalid(m_axi0_awvalid),
      .m_axi_awready(m_axi0_awready),
      .m_axi_wdata  (m_axi0_wdata),
      .m_axi_wstrb  (m_axi0_wstrb),
      .m_axi_wlast  (m_axi0_wlast),
      .m_axi_wvalid (m_axi0_wvalid),
      .m_axi_wready (m_axi0_wready),
      .m_axi_bid    (m_axi0_bid),
      .m_axi_bresp  (m_axi0_bresp),
      .m_axi_bvalid (m_axi0_bvalid),
      .m_axi_bready (m_axi0_bready)
  );

  trv_dmaw_master #(
      .NUM_PORTS  (NUM_PORTS),
      .OUTSTANDING(OUTSTANDING)
  ) u_master1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr1_valid),
      .wr_ready     (wr1_ready),
      .wr_desc      (wr1_desc),
      .other_held   (held0),
      .other_want   (want0),
      .held         (held1),
      .want         (want1),
      .pick         (pick1),
      .pick_cancel  (cancel1),
      .read_en      (read_en1),
      .read_port    (read_port1),
      .read_line    (read_line1),
      .pb_rd_data   (pb_rd_data),
      .pb_rd_next   (pb_rd_next),
      .free_valid   (free_valid1),
      .free_head    (free_head1),
      .free_tail    (free_tail1),
      .free_nlines  (free_nlines1),
      .free_pd      (free_pd1),
      .wc_valid     (wc1_valid),
      .wc_port      (wc1_port),
      .wc_epoch     (wc1_epoch),
      .wc_stream    (wc1_stream),
      .berr_valid   (berr_valid1),
      .berr_port    (berr_port1),
      .m_axi_awid   (m_axi1_awid),
      .m_axi_awaddr (m_axi1_awaddr),
      .m_axi_awlen  (m_axi1_awlen),
      .m_axi_awsize (m_axi1_awsize),
      .m_axi_awburst(m_axi1_awburst),
      .m_axi_awcache(m_axi1_awcache),
      .m_axi_awprot (m_axi1_awprot),
      .m_axi_awuser (m_axi1_awuser),
      .m_axi_awvalid(m_axi1_awvalid),
      .m_axi_awready(m_axi1_awready),
      .m_axi_wdata  (m_axi1_wdata),
      .m_axi_wstrb  (m_axi1_wstrb),
      .m_axi_wlast  (m_axi1_wlast),
      .m_axi_wvalid (m_axi1_wvalid),
      .m_axi_wready (m_axi1_wready),
      .m_axi_bid    (m_axi1_bid),
      .m_axi_bresp  (m_axi1_bresp),
      .m_axi_bvalid (m_axi1_bvalid),
      .m_axi_bready (m_axi1_bready)
  );

  // --------------------------------------------------------------------------
  // Per-port buffer reads, disposal and errors
  // --------------------------------------------------------------------------
  genvar p;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      localparam [1:0] PORT_ID = p;

      wire read_hit0;
      wire read_hit1;
      wire free_hit1;

      assign read_hit0 = read_en0 && (read_port0 == PORT_ID);
      assign read_hit1 = read_en1 && (read_port1 == PORT_ID);
      assign free_hit1 = free_valid1 && (read_port1 == PORT_ID);

      assign pb_rd_en[p]                  = read_hit0 || read_hit1;
      assign pb_rd_line[p*LINE_W+:LINE_W] = read_hit1 ? read_line1 : read_line0;

      assign dw_free_valid[p] = (free_valid0 && (read_port0 == PORT_ID)) || free_hit1;
      assign dw_free_head[p*LINE_W+:LINE_W] = free_hit1 ? free_head1 : free_head0;
      assign dw_free_tail[p*LINE_W+:LINE_W] = free_hit1 ? free_tail1 : free_tail0;
      assign dw_free_nlines[p*NLINES_W+:NLINES_W] = free_hit1 ? free_nlines1 : free_nlines0;
      assign dw_free_pd[p*6+:6] = free_hit1 ? free_pd1 : free_pd0;

      assign bresp_err[p] = (berr_valid0 && (berr_port0 == PORT_ID)) ||
                            (berr_valid1 && (berr_port1 == PORT_ID));
    end
  endgenerate

endmodule

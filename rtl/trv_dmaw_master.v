// ============================================================================
// trv_dmaw_master.v : posted write engine for one AXI master
// ============================================================================

`include "trv_defs.vh"

module trv_dmaw_master #(
    parameter NUM_PORTS   = 4,
    parameter OUTSTANDING = `TRV_WR_OUTSTANDING
) (
    input wire clk,
    input wire rst_n,

    // Posted issue
    input  wire [           NUM_PORTS-1:0] wr_valid,
    output wire [           NUM_PORTS-1:0] wr_ready,
    input  wire [NUM_PORTS*`TRV_IBD_W-1:0] wr_desc,

    // Buffer ownership
    input  wire [NUM_PORTS-1:0] other_held,
    input  wire [NUM_PORTS-1:0] other_want,
    output wire [NUM_PORTS-1:0] held,
    output wire [NUM_PORTS-1:0] want,
    output wire [NUM_PORTS-1:0] pick,
    input  wire                 pick_cancel,

    // Posted buffer reads
    output wire                                read_en,
    output wire [                         1:0] read_port,
    output wire [          `TRV_PB_LINE_W-1:0] read_line,
    input  wire [   NUM_PORTS*`TRV_DATA_W-1:0] pb_rd_data,
    input  wire [NUM_PORTS*`TRV_PB_LINE_W-1:0] pb_rd_next,

    // Disposal, for read_port
    output wire                        free_valid,
    output wire [  `TRV_PB_LINE_W-1:0] free_head,
    output wire [  `TRV_PB_LINE_W-1:0] free_tail,
    output wire [`TRV_PB_NLINES_W-1:0] free_nlines,
    output wire [                 5:0] free_pd,

    // Write completions
    output wire                     wc_valid,
    output wire [              1:0] wc_port,
    output wire [ `TRV_EPOCH_W-1:0] wc_epoch,
    output wire [`TRV_STREAM_W-1:0] wc_stream,
    output wire                     berr_valid,
    output wire [              1:0] berr_port,

    // AXI write channels
    output wire [  `TRV_M_ID_W-1:0] m_axi_awid,
    output wire [`TRV_M_ADDR_W-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire [`TRV_M_USER_W-1:0] m_axi_awuser,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [  `TRV_DATA_W-1:0] m_axi_wdata,
    output wire [  `TRV_STRB_W-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [  `TRV_M_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam BLOCK_W = `TRV_M_ADDR_W - 6;
  localparam LINE_W = `TRV_PB_LINE_W;
  localparam NLINES_W = `TRV_PB_NLINES_W;
  localparam LANE_W = 4;
  localparam LANES = `TRV_DW_PER_BEAT;
  localparam EPOCH_W = `TRV_EPOCH_W;
  localparam STREAM_W = `TRV_STREAM_W;
  localparam TRACK_CNT_W = $clog2(OUTSTANDING + 1);
  localparam [`TRV_M_ID_W-1:0] ID_COUNT = NUM_PORTS[`TRV_M_ID_W-1:0];
  localparam HELD_W = 2;

  // Slot record: ADDR[63:2], LEN, FBE, LBE, RID, EPOCH, HEAD, TAIL, NLINES, PD
  localparam SLOT_W = (`TRV_M_ADDR_W - 2) + 10 + 4 + 4 + 16 + EPOCH_W + 2 * LINE_W + NLINES_W + 6;

  // AW queue record: block address, length, RID, port, epoch
  localparam AWQ_W = BLOCK_W + NLINES_W + 16 + 2 + EPOCH_W;

  // W queue record: port, chain, lanes and byte enables
  localparam WQ_W = 2 + 2 * LINE_W + NLINES_W + 6 + 2 * LANE_W + 8;

  // Beat queue record: last, strobe, data
  localparam BEAT_W = 1 + `TRV_STRB_W + `TRV_DATA_W;
  localparam integer BEAT_SLOTS = 3;
  localparam [2:0] BEAT_DEPTH = BEAT_SLOTS[2:0];

  genvar p;

  // --------------------------------------------------------------------------
  // Port slots
  // --------------------------------------------------------------------------
  reg  [       NUM_PORTS-1:0] slot_full_reg;
  wire [NUM_PORTS*SLOT_W-1:0] slots;
  wire [       NUM_PORTS-1:0] slot_load;
  wire [       NUM_PORTS-1:0] take;
  wire [       NUM_PORTS-1:0] request;
  wire [       NUM_PORTS-1:0] open_ports;
  wire                        take_any;
  wire                        queue_room;

  wire awq_in_ready;
  wire wq_in_ready;

  // A slot refills one cycle after it is taken, which keeps wr_ready a
  // register and still covers one descriptor every two cycles per port.
  assign slot_load = wr_valid & wr_ready;
  assign wr_ready  = ~slot_full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_full_reg <= {NUM_PORTS{1'b0}};
    end else begin
      slot_full_reg <= slot_load | (slot_full_reg & ~take);
    end
  end

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_slot
      // Only the write fields of the descriptor are kept
      // verilator lint_off UNUSEDSIGNAL
      wire [   `TRV_IBD_W-1:0] desc;
      wire [`TRV_M_ADDR_W-1:0] desc_addr;
      // verilator lint_on UNUSEDSIGNAL

      reg [SLOT_W-1:0] slot_reg;

      assign desc      = wr_desc[p*`TRV_IBD_W+:`TRV_IBD_W];
      assign desc_addr = desc[`TRV_IBD_ADDR];

      assign slots[p*SLOT_W+:SLOT_W] = slot_reg;

      always @(posedge clk) begin
        if (slot_load[p]) begin
          slot_reg <= {
            desc_addr[`TRV_M_ADDR_W-1:2],
            desc[`TRV_IBD_LEN],
            desc[`TRV_IBD_FBE],
            desc[`TRV_IBD_LBE],
            desc[`TRV_IBD_RID],
            desc[`TRV_IBD_EPOCH],
            desc[`TRV_IBD_HEAD],
            desc[`TRV_IBD_TAIL],
            desc[`TRV_IBD_NLINES],
            desc[`TRV_IBD_PD]
          };
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Port arbitration
  // --------------------------------------------------------------------------
  // Skip ports held by the other master, because a buffer read port serves
  // one burst at a time. A held port that the other master also wants takes
  // no further bursts until it drains, which keeps either master from owning
  // a port forever. When both masters pick one port in the same cycle, one
  // pick is cancelled outside.
  assign queue_room = awq_in_ready && wq_in_ready;
  assign want       = slot_full_reg & {NUM_PORTS{queue_room}};
  assign open_ports = ~other_held & ~(held & other_want);
  assign request    = slot_full_reg & open_ports & {NUM_PORTS{queue_room}};
  assign take       = pick & {NUM_PORTS{!pick_cancel}};
  assign take_any   = |take;

  trv_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(take_any),
      .grant  (pick)
  );

  // Selected slot
  reg [SLOT_W-1:0] sel_slot;
  reg [       1:0] sel_port;

  always @* begin : slot_select
    integer port;

    sel_slot = {SLOT_W{1'b0}};
    sel_port = 2'd0;
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      if (pick[port]) begin
        sel_slot = sel_slot | slots[port*SLOT_W+:SLOT_W];
        sel_port = sel_port | port[1:0];
      end
    end
  end

  wire [ BLOCK_W-1:0] sel_block;
  wire [  LANE_W-1:0] sel_first_lane;
  wire [         9:0] sel_len;
  wire [         3:0] sel_fbe;
  wire [         3:0] sel_lbe;
  wire [        15:0] sel_rid;
  wire [ EPOCH_W-1:0] sel_epoch;
  wire [  LINE_W-1:0] sel_head;
  wire [  LINE_W-1:0] sel_tail;
  wire [NLINES_W-1:0] sel_nlines;
  wire [         5:0] sel_pd;
  wire [  LANE_W-1:0] sel_last_lane;
  wire [         3:0] sel_last_be;

  assign {sel_block, sel_first_lane, sel_len, sel_fbe, sel_lbe, sel_rid, sel_epoch,
          sel_head, sel_tail, sel_nlines, sel_pd} = sel_slot;

  // LBE is ignored for a one-DW payload, whose only DW takes FBE
  assign sel_last_lane = sel_first_lane + sel_len[LANE_W-1:0] - 1'b1;
  assign sel_last_be   = (sel_len == 10'd1) ? sel_fbe : sel_lbe;

  // --------------------------------------------------------------------------
  // AW and W queues
  // --------------------------------------------------------------------------
  wire             awq_out_valid;
  wire             awq_pop;
  wire [AWQ_W-1:0] awq_out;
  wire             wq_out_valid;
  wire             wq_pop;
  wire [ WQ_W-1:0] wq_out;

  // Queue occupancy is not needed beyond in_ready
  // verilator lint_off PINCONNECTEMPTY
  trv_fifo #(
      .WIDTH  (AWQ_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_awq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_any),
      .in_ready (awq_in_ready),
      .in_data  ({sel_block, sel_nlines - 1'b1, sel_rid, sel_port, sel_epoch}),
      .out_valid(awq_out_valid),
      .out_ready(awq_pop),
      .out_data (awq_out),
      .count    ()
  );

  trv_fifo #(
      .WIDTH  (WQ_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take_any),
      .in_ready(wq_in_ready),
      .in_data({
        sel_port,
        sel_head,
        sel_tail,
        sel_nlines,
        sel_pd,
        sel_first_lane,
        sel_last_lane,
        sel_fbe,
        sel_last_be
      }),
      .out_valid(wq_out_valid),
      .out_ready(wq_pop),
      .out_data(wq_out),
      .count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // --------------------------------------------------------------------------
  // AW channel
  // --------------------------------------------------------------------------
  reg  [TRACK_CNT_W-1:0] outstanding_reg;
  wire                   aw_allowed;
  wire                   aw_fire;
  wire [    BLOCK_W-1:0] aw_block;
  wire [   NLINES_W-1:0] aw_len;
  wire [           15:0] aw_rid;
  wire [            1:0] aw_port;
  wire [    EPOCH_W-1:0] aw_epoch;

  assign {aw_block, aw_len, aw_rid, aw_port, aw_epoch} = awq_out;

  // A raised AWVALID stays up because the count only rises on an AW handshake
  assign aw_allowed    = (outstanding_reg != OUTSTANDING[TRACK_CNT_W-1:0]);
  assign m_axi_awvalid = awq_out_valid && aw_allowed;
  assign aw_fire       = m_axi_awvalid && m_axi_awready;
  assign awq_pop       = aw_fire;

  assign m_axi_awid    = {{(`TRV_M_ID_W - 2) {1'b0}}, aw_port};
  assign m_axi_awaddr  = {aw_block, 6'd0};
  assign m_axi_awlen   = {{(8 - NLINES_W) {1'b0}}, aw_len};
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = `TRV_AXI_BURST_INCR;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awuser  = aw_rid;

  // --------------------------------------------------------------------------
  // W burst reader
  // --------------------------------------------------------------------------
  reg                active_reg;
  reg [         1:0] port_reg;
  reg [  LINE_W-1:0] line_reg;
  reg [NLINES_W-1:0] left_reg;
  reg                first_reg;
  reg [  LINE_W-1:0] head_reg;
  reg [  LINE_W-1:0] tail_reg;
  reg [NLINES_W-1:0] nlines_reg;
  reg [         5:0] pd_reg;
  reg [  LANE_W-1:0] first_lane_reg;
  reg [  LANE_W-1:0] last_lane_reg;
  reg [         3:0] first_be_reg;
  reg [         3:0] last_be_reg;

  reg                   rd_valid_reg;
  reg [            1:0] rd_port_reg;
  reg [`TRV_STRB_W-1:0] rd_strb_reg;
  reg                   rd_last_reg;

  wire [1:0] beat_count;
  wire       beat_room;
  wire       read_go;
  wire       last_line;
  wire       burst_end;
  wire       load;
  // in_ready is unused because beat_room reserves space before each read
  // verilator lint_off UNUSEDSIGNAL
  wire       beat_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  wire [         1:0] wq_port;
  wire [  LINE_W-1:0] wq_head;
  wire [  LINE_W-1:0] wq_tail;
  wire [NLINES_W-1:0] wq_nlines;
  wire [         5:0] wq_pd;
  wire [  LANE_W-1:0] wq_first_lane;
  wire [  LANE_W-1:0] wq_last_lane;
  wire [         3:0] wq_first_be;
  wire [         3:0] wq_last_be;

  assign {wq_port, wq_head, wq_tail, wq_nlines, wq_pd, wq_first_lane, wq_last_lane,
          wq_first_be, wq_last_be} = wq_out;

  // Beat queue space counts the read in flight, so wready never reaches
  // the buffer read enable.
  assign beat_room = ({1'b0, beat_count} + {2'b00, rd_valid_reg}) < BEAT_DEPTH;
  assign read_go   = active_reg && beat_room;
  assign last_line = (left_reg == {{(NLINES_W - 1) {1'b0}}, 1'b1});
  assign burst_end = read_go && last_line;

  // Load the next descriptor during the last read to keep bursts back to back
  assign load   = (!active_reg || burst_end) && wq_out_valid;
  assign wq_pop = load;

  // Next line of the chain
  reg [LINE_W-1:0] next_line;

  always @* begin : next_select
    integer port;

    next_line = {LINE_W{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      if (port_reg == port[1:0]) begin
        next_line = pb_rd_next[port*LINE_W+:LINE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      left_reg   <= {NLINES_W{1'b0}};
      first_reg  <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
      left_reg   <= wq_nlines;
      first_reg  <= 1'b1;
    end else if (read_go) begin
      active_reg <= !last_line;
      left_reg   <= left_reg - 1'b1;
      first_reg  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      port_reg       <= wq_port;
      line_reg       <= wq_head;
      head_reg       <= wq_head;
      tail_reg       <= wq_tail;
      nlines_reg     <= wq_nlines;
      pd_reg         <= wq_pd;
      first_lane_reg <= wq_first_lane;
      last_lane_reg  <= wq_last_lane;
      first_be_reg   <= wq_first_be;
      last_be_reg    <= wq_last_be;
    end else if (read_go) begin
      line_reg <= next_line;
    end
  end

  // Beat strobe
  reg [`TRV_STRB_W-1:0] read_strb;

  always @* begin : strobe
    integer       lane;
    reg           lane_on;
    reg     [3:0] lane_be;

    read_strb = {`TRV_STRB_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_on = (!first_reg || (lane[LANE_W-1:0] >= first_lane_reg)) &&
                (!last_line || (lane[LANE_W-1:0] <= last_lane_reg));
      lane_be = 4'hf;
      if (first_reg && (lane[LANE_W-1:0] == first_lane_reg)) begin
        lane_be = lane_be & first_be_reg;
      end
      if (last_line && (lane[LANE_W-1:0] == last_lane_reg)) begin
        lane_be = lane_be & last_be_reg;
      end
      read_strb[lane*4+:4] = lane_on ? lane_be : 4'h0;
    end
  end

  // Read stage
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= read_go;
    end
  end

  always @(posedge clk) begin
    if (read_go) begin
      rd_port_reg <= port_reg;
      rd_strb_reg <= read_strb;
      rd_last_reg <= last_line;
    end
  end

  assign read_en   = read_go;
  assign read_port = port_reg;
  assign read_line = line_reg;

  assign free_valid  = burst_end;
  assign free_head   = head_reg;
  assign free_tail   = tail_reg;
  assign free_nlines = nlines_reg;
  assign free_pd     = pd_reg;

  // --------------------------------------------------------------------------
  // Buffer ownership
  // --------------------------------------------------------------------------
  // A port is held from its pick until the read of its last line
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_held
      localparam [1:0] PORT_ID = p;

      reg  [HELD_W-1:0] held_reg;
      wire              release_port;

      assign release_port = burst_end && (port_reg == PORT_ID);
      assign held[p]      = (held_reg != {HELD_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg <= {HELD_W{1'b0}};
        end else if (take[p] && !release_port) begin
          held_reg <= held_reg + 1'b1;
        end else if (!take[p] && release_port) begin
          held_reg <= held_reg - 1'b1;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // W channel
  // --------------------------------------------------------------------------
  reg  [`TRV_DATA_W-1:0] rd_data;
  wire                   beat_valid;
  wire [     BEAT_W-1:0] beat_out;

  always @* begin : data_select
    integer port;

    rd_data = {`TRV_DATA_W{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      if (rd_port_reg == port[1:0]) begin
        rd_data = pb_rd_data[port*`TRV_DATA_W+:`TRV_DATA_W];
      end
    end
  end

  trv_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (BEAT_SLOTS),
      .ADDR_W (2),
      .COUNT_W(2)
  ) u_beatq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid_reg),
      .in_ready (beat_in_ready),
      .in_data  ({rd_last_reg, rd_strb_reg, rd_data}),
      .out_valid(beat_valid),
      .out_ready(m_axi_wready),
      .out_data (beat_out),
      .count    (beat_count)
  );

  assign m_axi_wvalid = beat_valid;

  assign {m_axi_wlast, m_axi_wstrb, m_axi_wdata} = beat_out;

  // --------------------------------------------------------------------------
  // Write tracking
  // --------------------------------------------------------------------------
  wire b_fire;
  wire b_match;
  wire b_port_known;

  assign m_axi_bready = 1'b1;
  assign b_fire       = m_axi_bvalid;
  assign b_port_known = (m_axi_bid < ID_COUNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {TRACK_CNT_W{1'b0}};
    end else if (aw_fire && !b_match) begin
      outstanding_reg <= outstanding_reg + 1'b1;
    end else if (b_match && !aw_fire) begin
      outstanding_reg <= outstanding_reg - 1'b1;
    end
  end

  trv_dmaw_track #(
      .NUM_PORTS  (NUM_PORTS),
      .OUTSTANDING(OUTSTANDING)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .aw_fire  (aw_fire),
      .aw_id    (m_axi_awid),
      .aw_epoch (aw_epoch),
      .aw_stream(aw_rid[STREAM_W-1:0]),
      .b_fire   (b_fire),
      .b_id     (m_axi_bid),
      .b_match  (b_match),
      .b_epoch  (wc_epoch),
      .b_stream (wc_stream)
  );

  // --------------------------------------------------------------------------
  // Completion report
  // --------------------------------------------------------------------------
  reg       wc_valid_reg;
  reg [1:0] wc_port_reg;
  reg       berr_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wc_valid_reg   <= 1'b0;
      berr_valid_reg <= 1'b0;
    end else begin
      wc_valid_reg <= b_match;
      berr_valid_reg <= b_fire && b_port_known && (m_axi_bresp != `TRV_AXI_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      wc_port_reg <= m_axi_bid[1:0];
    end
  end

  assign wc_valid   = wc_valid_reg;
  assign wc_port    = wc_port_reg;
  assign berr_valid = berr_valid_reg;
  assign berr_port  = wc_port_reg;

endmodule

// ============================================================================
// trv_ord_tx.v : per-port transmit scheduler and output stream
// ============================================================================

`include "trv_defs.vh"

module trv_ord_tx #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // Containment
    input wire port_running,
    input wire tx_stop,
    input wire flush,

    // Outbound requests for this port
    input  wire                      txr_valid,
    output wire                      txr_ready,
    input  wire                      txr_np,
    input  wire                      txr_sop,
    input  wire                      txr_eop,
    input  wire [   `TRV_DATA_W-1:0] txr_data,
    input  wire [`TRV_LAST_DW_W-1:0] txr_last_dw,

    // Peer copies toward this port, one stream per source port
    input  wire [               NUM_PORTS-1:0] peer_valid,
    output wire [               NUM_PORTS-1:0] peer_ready,
    input  wire [               NUM_PORTS-1:0] peer_sop,
    input  wire [               NUM_PORTS-1:0] peer_eop,
    input  wire [   NUM_PORTS*`TRV_DATA_W-1:0] peer_data,
    input  wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] peer_last_dw,

    // Outbound completions
    input  wire                      txc_valid,
    output wire                      txc_ready,
    input  wire                      txc_sop,
    input  wire                      txc_eop,
    input  wire [   `TRV_DATA_W-1:0] txc_data,
    input  wire [`TRV_LAST_DW_W-1:0] txc_last_dw,
    input  wire                      txc_ro,

    // Transmit credits
    output wire [2:0] tx_head_valid,
    output wire [5:0] tx_need_pd,
    output wire [5:0] tx_need_npd,
    output wire [5:0] tx_need_cpld,
    input  wire       tx_ok_p,
    input  wire       tx_ok_np,
    input  wire       tx_ok_cpl,
    output wire       tx_consume_valid,
    output wire [1:0] tx_consume_class,
    output wire [5:0] tx_consume_data,

    // Transmit stream
    output wire                      m_tx_valid,
    input  wire                      m_tx_ready,
    output wire                      m_tx_sop,
    output wire                      m_tx_eop,
    output wire [   `TRV_DATA_W-1:0] m_tx_data,
    output wire [`TRV_LAST_DW_W-1:0] m_tx_last_dw,
    output wire                      m_tx_nullify,

    output wire idle
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam P_LINE_W = 6;
  localparam C_LINE_W = 5;
  localparam NP_DATA_W = 128;
  localparam BEATS_W = 4;
  localparam OUT_W = `TRV_DATA_W + 2 + `TRV_LAST_DW_W;
  localparam OUT_DEPTH = 3;

  localparam SRC_P = 2'd0;
  localparam SRC_NP = 2'd1;
  localparam SRC_CPL = 2'd2;

  wire halt;
  wire drop_queued;

  // A stopped or contained port starts nothing. A port that is not running
  // also drops everything it still holds.
  assign halt        = tx_stop || flush || !port_running;
  assign drop_queued = flush || !port_running;

  // ==========================================================================
  // Request skid
  // ==========================================================================
  // txr_ready is a flop so that the shared request stream never waits on the
  // posted writer arbitration. A beat the queue refuses is held here and
  // offered again before the next one is taken.
  reg                       skid_valid_reg;
  reg                       skid_np_reg;
  reg                       skid_sop_reg;
  reg                       skid_eop_reg;
  reg  [   `TRV_DATA_W-1:0] skid_data_reg;
  reg  [`TRV_LAST_DW_W-1:0] skid_last_dw_reg;
  wire                      req_valid;
  wire                      req_ready;
  wire                      req_np;
  wire                      req_sop;
  wire                      req_eop;
  wire [   `TRV_DATA_W-1:0] req_data;
  wire [`TRV_LAST_DW_W-1:0] req_last_dw;

  assign txr_ready   = !skid_valid_reg;
  assign req_valid   = skid_valid_reg || txr_valid;
  assign req_np      = skid_valid_reg ? skid_np_reg : txr_np;
  assign req_sop     = skid_valid_reg ? skid_sop_reg : txr_sop;
  assign req_eop     = skid_valid_reg ? skid_eop_reg : txr_eop;
  assign req_data    = skid_valid_reg ? skid_data_reg : txr_data;
  assign req_last_dw = skid_valid_reg ? skid_last_dw_reg : txr_last_dw;

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_reg <= 1'b0;
    end else begin
      skid_valid_reg <= req_valid && !req_ready;
    end
  end

  // Loaded in every cycle the skid is empty, to keep the arbitration off
  // the enable of 512 flops
  always @(posedge clk) begin
    if (!skid_valid_reg) begin
      skid_np_reg      <= txr_np;
      skid_sop_reg     <= txr_sop;
      skid_eop_reg     <= txr_eop;
      skid_data_reg    <= txr_data;
      skid_last_dw_reg <= txr_last_dw;
    end
  end

  // ==========================================================================
  // Class queues
  // ==========================================================================
  wire                      p_head_valid;
  wire [       BEATS_W-1:0] p_head_beats;
  wire [`TRV_LAST_DW_W-1:0] p_head_last_dw;
  wire [               5:0] p_head_pd;
  wire [      P_LINE_W-1:0] p_head_line;
  wire                      p_pop;
  wire                      np_head_valid;
  wire [`TRV_LAST_DW_W-1:0] np_head_last_dw;
  wire [               5:0] np_head_pd;
  wire                      np_posted_clear;
  wire                      np_pop;
  wire                      c_head_valid;
  wire [       BEATS_W-1:0] c_head_beats;
  wire [`TRV_LAST_DW_W-1:0] c_head_last_dw;
  wire [               5:0] c_head_pd;
  wire [      C_LINE_W-1:0] c_head_line;
  wire                      c_posted_clear;
  wire                      c_pop;
  wire                      p_rd_en;
  wire [      P_LINE_W-1:0] p_rd_line;
  wire                      np_rd_en;
  wire                      c_rd_en;
  wire [      C_LINE_W-1:0] c_rd_line;
  wire [   `TRV_DATA_W-1:0] ring_rd_data;
  wire [        P_LINE_W:0] p_release_lines;
  wire [        C_LINE_W:0] c_release_lines;
  wire                      queue_idle;

  trv_ord_tx_queue #(
      .NUM_PORTS(NUM_PORTS),
      .P_LINE_W (P_LINE_W),
      .C_LINE_W (C_LINE_W),
      .BEATS_W  (BEATS_W)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .drop_queued    (drop_queued),
      .txr_valid      (req_valid),
      .txr_ready      (req_ready),
      .txr_np         (req_np),
      .txr_sop        (req_sop),
      .txr_eop        (req_eop),
      .txr_data       (req_data),
      .txr_last_dw    (req_last_dw),
      .peer_valid     (peer_valid),
      .peer_ready     (peer_ready),
      .peer_sop       (peer_sop),
      .peer_eop       (peer_eop),
      .peer_data      (peer_data),
      .peer_last_dw   (peer_last_dw),
      .txc_valid      (txc_valid),
      .txc_ready      (txc_ready),
      .txc_sop        (txc_sop),
      .txc_eop        (txc_eop),
      .txc_data       (txc_data),
      .txc_last_dw    (txc_last_dw),
      .txc_ro         (txc_ro),
      .p_head_valid   (p_head_valid),
      .p_head_beats   (p_head_beats),
      .p_head_last_dw (p_head_last_dw),
      .p_head_pd      (p_head_pd),
      .p_head_line    (p_head_line),
      .p_pop          (p_pop),
      .np_head_valid  (np_head_valid),
      .np_head_last_dw(np_head_last_dw),
      .np_head_pd     (np_head_pd),
      .np_posted_clear(np_posted_clear),
      .np_pop         (np_pop),
      .c_head_valid   (c_head_valid),
      .c_head_beats   (c_head_beats),
      .c_head_last_dw (c_head_last_dw),
      .c_head_pd      (c_head_pd),
      .c_head_line    (c_head_line),
      .c_posted_clear (c_posted_clear),
      .c_pop          (c_pop),
      .p_rd_en        (p_rd_en),
      .p_rd_line      (p_rd_line),
      .np_rd_en       (np_rd_en),
      .c_rd_en        (c_rd_en),
      .c_rd_line      (c_rd_line),
      .ring_rd_data   (ring_rd_data),
      .p_release_lines(p_release_lines),
      .c_release_lines(c_release_lines),
      .idle           (queue_idle)
  );

  // ==========================================================================
  // Class scheduler
  // ==========================================================================
  reg        eng_active_reg;
  reg        stage_valid_reg;
  wire [2:0] eligible;
  wire [2:0] class_grant;
  wire       out_room;
  wire       start;
  wire [1:0] out_count;

  assign tx_head_valid = {c_head_valid, np_head_valid, p_head_valid};
  assign tx_need_pd    = p_head_pd;
  assign tx_need_npd   = np_head_pd;
  assign tx_need_cpld  = c_head_pd;

  assign eligible[0] = p_head_valid && tx_ok_p;
  assign eligible[1] = np_head_valid && tx_ok_np && np_posted_clear;
  assign eligible[2] = c_head_valid && tx_ok_cpl && c_posted_clear;

  trv_rr_arb #(
      .N(3)
  ) u_class_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible),
      .advance(start),
      .grant  (class_grant)
  );

  // The room check leaves out the beat that m_tx takes in this cycle, to keep
  // m_tx_ready off the read path. Three entries still stream a beat per cycle.
  assign out_room = ({1'b0, out_count} + {2'd0, stage_valid_reg} < OUT_DEPTH);
  assign start = !eng_active_reg && !halt && out_room && (eligible != 3'b000);

  assign tx_consume_valid = start;
  assign tx_consume_class = class_grant[2] ? `TRV_CLASS_CPL :
                            class_grant[1] ? `TRV_CLASS_NP : `TRV_CLASS_P;
  assign tx_consume_data = class_grant[2] ? c_head_pd : class_grant[1] ? np_head_pd : p_head_pd;

  assign p_pop = (start && class_grant[0]) || (drop_queued && p_head_valid);
  assign np_pop = (start && class_grant[1]) || (drop_queued && np_head_valid);
  assign c_pop = (start && class_grant[2]) || (drop_queued && c_head_valid);

  // ==========================================================================
  // Beat reader
  // ==========================================================================
  // The first beat is read in the cycle the TLP starts, which saves a cycle
  // of MMIO latency. The engine then reads one beat per cycle while the
  // output FIFO has room. A non-posted request is its one ring beat, of
  // which only the first four DW are sent.
  reg  [               1:0] eng_src_reg;
  reg  [      P_LINE_W-1:0] eng_line_reg;
  reg  [       BEATS_W-1:0] eng_left_reg;
  reg  [       BEATS_W-1:0] eng_beats_reg;
  reg  [`TRV_LAST_DW_W-1:0] eng_last_dw_reg;
  reg  [               1:0] stage_src_reg;
  reg                       stage_sop_reg;
  reg                       stage_eop_reg;
  reg  [`TRV_LAST_DW_W-1:0] stage_last_dw_reg;
  reg  [               1:0] start_src;
  reg  [      P_LINE_W-1:0] start_line;
  reg  [       BEATS_W-1:0] start_beats;
  reg  [`TRV_LAST_DW_W-1:0] start_last_dw;
  wire                      read_more;
  wire                      read_beat;
  wire                      read_last;
  wire [               1:0] read_src;
  wire [      P_LINE_W-1:0] read_line;
  wire [       BEATS_W-1:0] read_left;
  wire [`TRV_LAST_DW_W-1:0] read_last_dw;
  wire                      eng_release;
  wire [               1:0] release_src;
  wire [       BEATS_W-1:0] release_beats;
  wire                      out_in_ready;
  wire                      out_valid;
  wire                      out_pop;
  wire [         OUT_W-1:0] out_head;
  reg  [   `TRV_DATA_W-1:0] stage_data;

  always @(*) begin
    if (class_grant[2]) begin
      start_src     = SRC_CPL;
      start_line    = {1'b0, c_head_line};
      start_beats   = c_head_beats;
      start_last_dw = c_head_last_dw;
    end else if (class_grant[1]) begin
      start_src     = SRC_NP;
      start_line    = {P_LINE_W{1'b0}};
      start_beats   = {{(BEATS_W - 1) {1'b0}}, 1'b1};
      start_last_dw = np_head_last_dw;
    end else begin
      start_src     = SRC_P;
      start_line    = p_head_line;
      start_beats   = p_head_beats;
      start_last_dw = p_head_last_dw;
    end
  end

  assign read_more     = eng_active_reg && !halt && out_room;
  assign read_beat     = start || read_more;
  assign read_src      = start ? start_src : eng_src_reg;
  assign read_line     = start ? start_line : eng_line_reg;
  assign read_left     = start ? start_beats : eng_left_reg;
  assign read_last_dw  = start ? start_last_dw : eng_last_dw_reg;
  assign read_last     = read_beat && (read_left == {{(BEATS_W - 1) {1'b0}}, 1'b1});

  // Ring lines of a TLP are returned together, at its last read or when a
  // stop cuts it short.
  assign eng_release   = (read_beat && read_last) || (eng_active_reg && halt);
  assign release_src   = start ? start_src : eng_src_reg;
  assign release_beats = start ? start_beats : eng_beats_reg;

  assign p_rd_en       = read_beat && (read_src == SRC_P);
  assign p_rd_line     = read_line;
  assign np_rd_en      = read_beat && (read_src == SRC_NP);
  assign c_rd_en       = read_beat && (read_src == SRC_CPL);
  assign c_rd_line     = read_line[C_LINE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_active_reg  <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      if (read_beat) begin
        eng_active_reg <= !read_last;
      end else if (halt) begin
        eng_active_reg <= 1'b0;
      end
      stage_valid_reg <= read_beat;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      eng_src_reg     <= start_src;
      eng_beats_reg   <= start_beats;
      eng_last_dw_reg <= start_last_dw;
    end
    if (read_beat) begin
      eng_left_reg <= read_left - 1'b1;
      if (read_src == SRC_CPL) begin
        eng_line_reg <= {1'b0, read_line[C_LINE_W-1:0] + 1'b1};
      end else begin
        eng_line_reg <= read_line + 1'b1;
      end
      stage_src_reg     <= read_src;
      stage_sop_reg     <= start;
      stage_eop_reg     <= read_last;
      stage_last_dw_reg <= read_last ? read_last_dw : {`TRV_LAST_DW_W{1'b1}};
    end
  end

  always @(*) begin
    if (stage_src_reg == SRC_NP) begin
      stage_data = {{(`TRV_DATA_W - NP_DATA_W) {1'b0}}, ring_rd_data[NP_DATA_W-1:0]};
    end else begin
      stage_data = ring_rd_data;
    end
  end

  // Lines of the finished or cut TLP go back to its ring
  assign p_release_lines = (eng_release && (release_src == SRC_P)) ? {3'd0, release_beats} : {(P_LINE_W + 1) {1'b0}};
  assign c_release_lines = (eng_release && (release_src == SRC_CPL)) ? {2'd0, release_beats} : {(C_LINE_W + 1) {1'b0}};


  // ==========================================================================
  // Output FIFO and transmit stream
  // ==========================================================================
  reg  in_tlp_reg;
  wire stop_nullify;
  wire out_handshake;

  trv_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .ADDR_W (2),
      .COUNT_W(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_reg),
      .in_ready (out_in_ready),
      .in_data  ({stage_sop_reg, stage_eop_reg, stage_last_dw_reg, stage_data}),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .count    (out_count)
  );

  // A TLP already started when the port stops is cut with one final beat
  // marked nullify, which may be a filler beat if the next one is not read.
  assign stop_nullify = halt && in_tlp_reg;
  assign m_tx_valid = stop_nullify || (out_valid && !halt);
  assign m_tx_sop = out_head[OUT_W-1] && !stop_nullify;
  assign m_tx_eop = out_head[OUT_W-2] || stop_nullify;
  assign m_tx_last_dw  = stop_nullify ? {`TRV_LAST_DW_W{1'b1}} : out_head[`TRV_DATA_W+:`TRV_LAST_DW_W];
  assign m_tx_data = out_head[`TRV_DATA_W-1:0];
  assign m_tx_nullify = stop_nullify;
  assign out_handshake = m_tx_valid && m_tx_ready;
  assign out_pop = out_valid && (out_handshake || (halt && !in_tlp_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tlp_reg <= 1'b0;
    end else if (out_handshake) begin
      in_tlp_reg <= !m_tx_eop;
    end
  end


  // The output FIFO's depth is covered by out_room, so its ready output is
  // only observed by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, out_in_ready};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign idle = queue_idle && !skid_valid_reg && !eng_active_reg && !stage_valid_reg && !out_valid && !in_tlp_reg;

endmodule

// ============================================================================
// trv_ord_tx_queue.v : transmit class queues of one port
// ============================================================================

`include "trv_defs.vh"

module trv_ord_tx_queue #(
    parameter NUM_PORTS = 4,
    parameter P_LINE_W  = 6,
    parameter C_LINE_W  = 5,
    parameter BEATS_W   = 4
) (
    input wire clk,
    input wire rst_n,
    input wire drop_queued,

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

    // Posted head
    output wire                      p_head_valid,
    output wire [       BEATS_W-1:0] p_head_beats,
    output wire [`TRV_LAST_DW_W-1:0] p_head_last_dw,
    output wire [               5:0] p_head_pd,
    output wire [      P_LINE_W-1:0] p_head_line,
    input  wire                      p_pop,

    // Non-posted head
    output wire                      np_head_valid,
    output wire [`TRV_LAST_DW_W-1:0] np_head_last_dw,
    output wire [               5:0] np_head_pd,
    output wire                      np_posted_clear,
    input  wire                      np_pop,

    // Completion head
    output wire                      c_head_valid,
    output wire [       BEATS_W-1:0] c_head_beats,
    output wire [`TRV_LAST_DW_W-1:0] c_head_last_dw,
    output wire [               5:0] c_head_pd,
    output wire [      C_LINE_W-1:0] c_head_line,
    output wire                      c_posted_clear,
    input  wire                      c_pop,

    // Ring reads and line release
    input  wire                   p_rd_en,
    input  wire [   P_LINE_W-1:0] p_rd_line,
    input  wire                   np_rd_en,
    input  wire                   c_rd_en,
    input  wire [   C_LINE_W-1:0] c_rd_line,
    output wire [`TRV_DATA_W-1:0] ring_rd_data,
    input  wire [     P_LINE_W:0] p_release_lines,
    input  wire [     C_LINE_W:0] c_release_lines,

    output wire idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam P_LINES = `TRV_TXP_LINES;
  localparam C_LINES = `TRV_TXC_LINES;
  localparam NP_DEPTH = 8;
  localparam NP_SLOT_W = 3;
  localparam RING_W = P_LINE_W + 1;
  localparam RING_LINES = 1 << RING_W;
  localparam NP_BASE = P_LINES;
  localparam C_BASE = RING_LINES - C_LINES;
  localparam SEQ_W = 8;
  localparam WRITERS = NUM_PORTS + 1;
  localparam WRITER_TXR = NUM_PORTS;

  localparam P_DESC_W = BEATS_W + `TRV_LAST_DW_W + 6;
  localparam C_DESC_W = BEATS_W + `TRV_LAST_DW_W + 6 + 1 + SEQ_W;
  localparam NP_DESC_W = `TRV_LAST_DW_W + 6 + SEQ_W;

  // ==========================================================================
  // Data credits
  // ==========================================================================
  // Payloads never exceed 128 DW here, so the low eight length bits suffice
  function [5:0] data_credits;
    input has_data;
    input [7:0] length;
    begin
      if (has_data) begin
        data_credits = length[7:2] + {5'd0, (length[1:0] != 2'b00)};
      end else begin
        data_credits = 6'd0;
      end
    end
  endfunction

  // ==========================================================================
  // Posted writer lock
  // ==========================================================================
  reg                       owner_valid_reg;
  reg  [       WRITERS-1:0] owner_reg;
  wire [       WRITERS-1:0] writer_request;
  wire [       WRITERS-1:0] writer_grant;
  wire [       WRITERS-1:0] writer_select;
  wire [       WRITERS-1:0] writer_valid;
  wire [       WRITERS-1:0] writer_sop;
  wire [       WRITERS-1:0] writer_eop;
  reg  [   `TRV_DATA_W-1:0] pw_data;
  reg  [`TRV_LAST_DW_W-1:0] pw_last_dw;
  wire                      pw_valid;
  wire                      pw_sop;
  wire                      pw_eop;
  wire                      pw_accept;
  wire                      p_space;

  assign writer_valid   = {txr_valid && !txr_np, peer_valid};
  assign writer_sop     = {txr_sop, peer_sop};
  assign writer_eop     = {txr_eop, peer_eop};
  assign writer_request = writer_valid & writer_sop;
  assign writer_select  = owner_valid_reg ? owner_reg : writer_grant;

  trv_rr_arb #(
      .N(WRITERS)
  ) u_writer_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(writer_request),
      .advance(pw_accept && !owner_valid_reg),
      .grant  (writer_grant)
  );

  // A non-posted request takes the ring write port for its one beat, so the
  // peer beat of that cycle waits and the write data is the request's.
  wire np_write;
  wire p_side_blocked;

  integer w;
  always @(*) begin
    pw_data    = txr_data;
    pw_last_dw = txr_last_dw;
    for (w = 0; w < NUM_PORTS; w = w + 1) begin
      if (writer_select[w] && !np_write) begin
        pw_data    = peer_data[w*`TRV_DATA_W+:`TRV_DATA_W];
        pw_last_dw = peer_last_dw[w*`TRV_LAST_DW_W+:`TRV_LAST_DW_W];
      end
    end
  end

  assign pw_valid = |(writer_select & writer_valid);
  assign pw_sop   = |(writer_select & writer_sop);
  assign pw_eop   = |(writer_select & writer_eop);
  // A TLP is kept only if the port runs when its first and its last beat are
  // taken. Otherwise it is taken without holding the writer, and lines it
  // already wrote are given back by rewinding the write pointer.
  reg  p_drop_reg;
  wire p_drop_now;
  wire p_discard;
  wire p_store;
  wire p_rewind;

  assign p_drop_now = pw_sop ? drop_queued : p_drop_reg;
  assign p_discard = p_drop_now || (pw_eop && drop_queued);
  assign pw_accept = pw_valid && (p_discard || (p_space && !p_side_blocked)) && !np_write;
  assign p_store = pw_accept && !p_discard;
  assign p_rewind = pw_accept && pw_eop && !p_drop_now && drop_queued;

  assign peer_ready = (p_discard || (p_space && !p_side_blocked)) && !np_write ?
      writer_select[NUM_PORTS-1:0] : {NUM_PORTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      p_drop_reg <= 1'b0;
    end else if (pw_accept) begin
      p_drop_reg <= p_drop_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_reg <= 1'b0;
      owner_reg       <= {WRITERS{1'b0}};
    end else if (pw_accept) begin
      owner_valid_reg <= !pw_eop;
      owner_reg       <= writer_select;
    end
  end

  // ==========================================================================
  // Posted ring
  // ==========================================================================
  reg  [  P_LINE_W-1:0] p_wr_ptr_reg;
  reg  [  P_LINE_W-1:0] p_rd_ptr_reg;
  reg  [    P_LINE_W:0] p_used_reg;
  reg  [   BEATS_W-1:0] p_beats_reg;
  reg  [           5:0] p_pd_reg;
  wire [           5:0] p_pd_now;
  wire [   BEATS_W-1:0] p_beats_now;
  wire                  p_push;
  wire [  P_DESC_W-1:0] p_head;
  wire [P_LINE_W+1-1:0] p_count;
  wire                  p_desc_ready;

  assign p_space     = (p_used_reg != P_LINES);
  assign p_pd_now    = pw_sop ? data_credits(pw_data[30], pw_data[7:0]) : p_pd_reg;
  assign p_beats_now = pw_sop ? {{(BEATS_W - 1) {1'b0}}, 1'b1} : p_beats_reg + 1'b1;
  assign p_push      = pw_accept && pw_eop && !p_discard;

  trv_fifo #(
      .WIDTH  (P_DESC_W),
      .DEPTH  (P_LINES),
      .ADDR_W (P_LINE_W),
      .COUNT_W(P_LINE_W + 1)
  ) u_p_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p_push),
      .in_ready (p_desc_ready),
      .in_data  ({p_beats_now, pw_last_dw, p_pd_now}),
      .out_valid(p_head_valid),
      .out_ready(p_pop),
      .out_data (p_head),
      .count    (p_count)
  );

  assign {p_head_beats, p_head_last_dw, p_head_pd} = p_head;

  always @(posedge clk) begin
    if (pw_accept) begin
      p_beats_reg <= p_beats_now;
      p_pd_reg    <= p_pd_now;
    end
  end

  // ==========================================================================
  // Completion ring
  // ==========================================================================
  reg  [C_LINE_W-1:0] c_wr_ptr_reg;
  reg  [C_LINE_W-1:0] c_rd_ptr_reg;
  reg  [  C_LINE_W:0] c_used_reg;
  reg  [ BEATS_W-1:0] c_beats_reg;
  reg  [         5:0] c_pd_reg;
  reg                 c_ro_reg;
  reg                 c_in_tlp_reg;
  wire [         5:0] c_pd_now;
  wire [ BEATS_W-1:0] c_beats_now;
  wire                c_ro_now;
  wire                c_accept;
  wire                c_push;
  wire [C_DESC_W-1:0] c_head;
  wire                c_head_ro;
  wire [   SEQ_W-1:0] c_head_seq;
  wire [  C_LINE_W:0] c_count;
  wire                c_desc_ready;
  reg  [   SEQ_W-1:0] p_enq_seq_reg;
  reg  [   SEQ_W-1:0] p_left_seq_reg;

  reg                 c_drop_reg;
  wire                c_drop_now;
  wire                c_discard;
  wire                c_store;
  wire                c_rewind;
  wire                c_blocked;

  assign c_drop_now  = txc_sop ? drop_queued : c_drop_reg;
  assign c_discard   = c_drop_now || (txc_eop && drop_queued);
  assign txc_ready   = c_discard || ((c_used_reg != C_LINES) && !c_blocked);
  assign c_accept    = txc_valid && txc_ready;
  assign c_store     = c_accept && !c_discard;
  assign c_rewind    = c_accept && txc_eop && !c_drop_now && drop_queued;
  assign c_push      = c_accept && txc_eop && !c_discard;
  assign c_pd_now    = txc_sop ? data_credits(txc_data[30], txc_data[7:0]) : c_pd_reg;
  assign c_ro_now    = txc_sop ? txc_ro : c_ro_reg;
  assign c_beats_now = txc_sop ? {{(BEATS_W - 1) {1'b0}}, 1'b1} : c_beats_reg + 1'b1;

  trv_fifo #(
      .WIDTH  (C_DESC_W),
      .DEPTH  (C_LINES),
      .ADDR_W (C_LINE_W),
      .COUNT_W(C_LINE_W + 1)
  ) u_c_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_push),
      .in_ready (c_desc_ready),
      .in_data  ({c_beats_now, txc_last_dw, c_pd_now, c_ro_now, p_enq_seq_reg}),
      .out_valid(c_head_valid),
      .out_ready(c_pop),
      .out_data (c_head),
      .count    (c_count)
  );

  assign {c_head_beats, c_head_last_dw, c_head_pd, c_head_ro, c_head_seq} = c_head;

  always @(posedge clk) begin
    if (c_accept) begin
      c_beats_reg <= c_beats_now;
      c_pd_reg    <= c_pd_now;
      c_ro_reg    <= c_ro_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_in_tlp_reg <= 1'b0;
      c_drop_reg   <= 1'b0;
    end else if (c_accept) begin
      c_in_tlp_reg <= !txc_eop;
      c_drop_reg   <= c_drop_now;
    end
  end

  // ==========================================================================
  // Non-posted store
  // ==========================================================================
  // Every non-posted TLP that trv_obreq builds (MRd, CfgRd, CfgWr) is one
  // beat. The beat goes to a ring slot and the FIFO keeps the rest in the
  // same order, so the beat of the FIFO head is at np_slot_rd_reg.
  wire                 np_accept;
  wire                 np_push;
  wire                 np_in_ready;
  wire [NP_DESC_W-1:0] np_head;
  wire [    SEQ_W-1:0] np_head_seq;
  wire [          3:0] np_count;
  reg  [NP_SLOT_W-1:0] np_slot_wr_reg;
  reg  [NP_SLOT_W-1:0] np_slot_rd_reg;

  assign np_accept = txr_valid && txr_np && (drop_queued || (np_in_ready && !p_side_blocked));
  assign np_push   = np_accept && txr_sop && !drop_queued;
  assign np_write  = np_push;

  trv_fifo #(
      .WIDTH  (NP_DESC_W),
      .DEPTH  (NP_DEPTH),
      .ADDR_W (3),
      .COUNT_W(4)
  ) u_np (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(np_push),
      .in_ready(np_in_ready),
      .in_data({txr_last_dw, data_credits(txr_data[30], txr_data[7:0]), p_enq_seq_reg}),
      .out_valid(np_head_valid),
      .out_ready(np_pop),
      .out_data(np_head),
      .count(np_count)
  );

  assign {np_head_last_dw, np_head_pd, np_head_seq} = np_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      np_slot_wr_reg <= {NP_SLOT_W{1'b0}};
      np_slot_rd_reg <= {NP_SLOT_W{1'b0}};
    end else begin
      if (np_push) begin
        np_slot_wr_reg <= np_slot_wr_reg + 1'b1;
      end
      if (np_pop) begin
        np_slot_rd_reg <= np_slot_rd_reg + 1'b1;
      end
    end
  end

  assign txr_ready = txr_np ? (drop_queued || (np_in_ready && !p_side_blocked))
                            : (writer_select[WRITER_TXR] && (p_discard || (p_space && !p_side_blocked)));

  // ==========================================================================
  // Shared ring
  // ==========================================================================
  // Posted lines, non-posted slots and completion lines share one RAM, so
  // that the transmit side keeps one set of macros. The beat reader takes
  // one class at a time, and only writes can meet. A completion beat goes
  // first, and the posted side (a posted beat or a non-posted request) that
  // it held back has the write port in the next cycle. That turn is a flop,
  // so that txc_ready does not wait on the posted writer arbitration.
  wire                   p_side_request;
  wire                   c_request;
  reg                    p_side_turn_reg;
  wire                   ring_wr_en;
  wire [     RING_W-1:0] ring_wr_addr;
  wire [`TRV_DATA_W-1:0] ring_wr_data;
  wire                   ring_rd_en;
  wire [     RING_W-1:0] ring_rd_addr;

  assign p_side_request = (txr_valid && txr_np && txr_sop && np_in_ready && !drop_queued)
                          || (pw_valid && p_space && !p_discard);
  assign c_request = txc_valid && (c_used_reg != C_LINES) && !c_discard;
  assign p_side_blocked = c_request && !p_side_turn_reg;
  assign c_blocked = p_side_turn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_side_turn_reg <= 1'b0;
    end else begin
      p_side_turn_reg <= p_side_request && p_side_blocked;
    end
  end

  assign ring_wr_en = p_store || np_write || c_store;
  assign ring_wr_addr = c_store ? C_BASE[RING_W-1:0] + {{(RING_W - C_LINE_W) {1'b0}}, c_wr_ptr_reg} :
      np_write ? NP_BASE[RING_W-1:0] + {{(RING_W - NP_SLOT_W) {1'b0}}, np_slot_wr_reg} :
      {1'b0, p_wr_ptr_reg};
  assign ring_wr_data = c_store ? txc_data : pw_data;
  assign ring_rd_en = p_rd_en || np_rd_en || c_rd_en;
  assign ring_rd_addr = c_rd_en ? C_BASE[RING_W-1:0] + {{(RING_W - C_LINE_W) {1'b0}}, c_rd_line} :
      np_rd_en ? NP_BASE[RING_W-1:0] + {{(RING_W - NP_SLOT_W) {1'b0}}, np_slot_rd_reg} :
      {1'b0, p_rd_line};

  trv_ram_1r1w #(
      .DEPTH (RING_LINES),
      .WIDTH (`TRV_DATA_W),
      .ADDR_W(RING_W)
  ) u_ring_ram (
      .clk    (clk),
      .wr_en  (ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  // ==========================================================================
  // Posted count before each non-posted TLP and completion
  // ==========================================================================
  wire [SEQ_W-1:0] np_wait;
  wire [SEQ_W-1:0] c_wait;

  assign np_wait         = np_head_seq - p_left_seq_reg;
  assign c_wait          = c_head_seq - p_left_seq_reg;
  assign np_posted_clear = (np_wait == {SEQ_W{1'b0}}) || np_wait[SEQ_W-1];
  assign c_posted_clear  = (c_wait == {SEQ_W{1'b0}}) || c_wait[SEQ_W-1] || c_head_ro;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_enq_seq_reg  <= {SEQ_W{1'b0}};
      p_left_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (p_push) begin
        p_enq_seq_reg <= p_enq_seq_reg + 1'b1;
      end
      if (p_pop) begin
        p_left_seq_reg <= p_left_seq_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Ring occupancy
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      p_wr_ptr_reg <= {P_LINE_W{1'b0}};
      p_rd_ptr_reg <= {P_LINE_W{1'b0}};
      p_used_reg   <= {(P_LINE_W + 1) {1'b0}};
      c_wr_ptr_reg <= {C_LINE_W{1'b0}};
      c_rd_ptr_reg <= {C_LINE_W{1'b0}};
      c_used_reg   <= {(C_LINE_W + 1) {1'b0}};
    end else begin
      if (p_store) begin
        p_wr_ptr_reg <= p_wr_ptr_reg + 1'b1;
      end else if (p_rewind) begin
        p_wr_ptr_reg <= p_wr_ptr_reg - {2'd0, p_beats_reg};
      end
      if (p_pop) begin
        p_rd_ptr_reg <= p_rd_ptr_reg + {2'd0, p_head_beats};
      end
      p_used_reg <= p_used_reg + {{P_LINE_W{1'b0}}, p_store} - p_release_lines
                    - (p_rewind ? {3'd0, p_beats_reg} : {(P_LINE_W + 1) {1'b0}})
                    - ((drop_queued && p_head_valid) ? {3'd0, p_head_beats} : {(P_LINE_W + 1) {1'b0}});

      if (c_store) begin
        c_wr_ptr_reg <= c_wr_ptr_reg + 1'b1;
      end else if (c_rewind) begin
        c_wr_ptr_reg <= c_wr_ptr_reg - {1'b0, c_beats_reg};
      end
      if (c_pop) begin
        c_rd_ptr_reg <= c_rd_ptr_reg + {1'b0, c_head_beats};
      end
      c_used_reg <= c_used_reg + {{C_LINE_W{1'b0}}, c_store} - c_release_lines
                    - (c_rewind ? {2'd0, c_beats_reg} : {(C_LINE_W + 1) {1'b0}})
                    - ((drop_queued && c_head_valid) ? {2'd0, c_head_beats} : {(C_LINE_W + 1) {1'b0}});
    end
  end

  // ==========================================================================
  // Heads and idle
  // ==========================================================================
  assign p_head_line = p_rd_ptr_reg;
  assign c_head_line = c_rd_ptr_reg;

  assign idle = !owner_valid_reg && !c_in_tlp_reg && (p_used_reg == {(P_LINE_W + 1) {1'b0}})
                && (c_used_reg == {(C_LINE_W + 1) {1'b0}}) && !np_head_valid;

  // Occupancy and ready outputs of the FIFOs are only observed by the bound
  // checker, since their depth is covered by the ring and credit limits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, p_count, p_desc_ready, c_count, c_desc_ready, np_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

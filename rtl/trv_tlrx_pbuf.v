// ============================================================================
// trv_tlrx_pbuf.v : posted buffer, line links and free list
// ============================================================================

`include "trv_defs.vh"

module trv_tlrx_pbuf (
    input wire clk,
    input wire rst_n,

    // Line write from the parser, always at the free head
    input  wire                      wr_en,
    input  wire [   `TRV_DATA_W-1:0] wr_data,
    output wire [`TRV_PB_LINE_W-1:0] free_head,
    output wire [  `TRV_PB_LINE_W:0] free_count,

    // Chains returned
    input wire                        dw_free_valid,
    input wire [  `TRV_PB_LINE_W-1:0] dw_free_head,
    input wire [  `TRV_PB_LINE_W-1:0] dw_free_tail,
    input wire [`TRV_PB_NLINES_W-1:0] dw_free_nlines,
    input wire                        pc_free_valid,
    input wire [  `TRV_PB_LINE_W-1:0] pc_free_head,
    input wire [  `TRV_PB_LINE_W-1:0] pc_free_tail,
    input wire [`TRV_PB_NLINES_W-1:0] pc_free_nlines,
    input wire                        own_free_valid,
    input wire [  `TRV_PB_LINE_W-1:0] own_free_head,
    input wire [  `TRV_PB_LINE_W-1:0] own_free_tail,
    input wire [`TRV_PB_NLINES_W-1:0] own_free_nlines,

    // Read ports
    input  wire                      pb_rd_en,
    input  wire [`TRV_PB_LINE_W-1:0] pb_rd_line,
    output wire [   `TRV_DATA_W-1:0] pb_rd_data,
    output wire [`TRV_PB_LINE_W-1:0] pb_rd_next,
    input  wire                      pb_peer_rd_en,
    input  wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_line,
    output wire                      pb_peer_rd_grant,
    output wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_next
);

  localparam LINES = `TRV_PB_LINES;
  localparam LINE_W = `TRV_PB_LINE_W;
  localparam PAD_W = LINE_W + 1 - `TRV_PB_NLINES_W;
  localparam [LINE_W-1:0] LAST_LINE = {LINE_W{1'b1}};
  localparam [LINE_W:0] ALL_LINES = LINES;

  // ==========================================================================
  // Line storage
  // ==========================================================================
  wire              rd_en;
  wire [LINE_W-1:0] rd_line;

  assign pb_peer_rd_grant = pb_peer_rd_en && !pb_rd_en;
  assign rd_en            = pb_rd_en || pb_peer_rd_en;
  assign rd_line          = pb_rd_en ? pb_rd_line : pb_peer_rd_line;

  // ==========================================================================
  // Free list
  // ==========================================================================
  reg  [LINE_W-1:0] next_reg    [0:LINES-1];
  reg  [LINE_W-1:0] head_reg;
  reg  [LINE_W-1:0] tail_reg;
  reg  [  LINE_W:0] count_reg;

  wire [  LINE_W:0] remaining;
  wire              keep_list;
  wire              before_pc;
  wire              before_own;
  wire [LINE_W-1:0] link_to_dw;
  wire [LINE_W-1:0] link_to_pc;
  wire [LINE_W-1:0] link_to_own;
  wire [LINE_W-1:0] head_next;
  wire [LINE_W-1:0] tail_next;
  wire [  LINE_W:0] count_next;

  // The peer copy reads only in cycles the write engine leaves free, so both
  // take the next line from one lookup at the read address
  assign free_head = head_reg;
  assign free_count = count_reg;
  assign pb_rd_next = next_reg[rd_line];
  assign pb_peer_rd_next = pb_rd_next;

  // Chains are appended in a fixed order (write engine, peer copy, own drop),
  // each one linked behind the tail left by the chains before it.
  assign remaining = count_reg - {{LINE_W{1'b0}}, wr_en};
  assign keep_list = (remaining != {(LINE_W + 1) {1'b0}});
  assign before_pc = keep_list || dw_free_valid;
  assign before_own = before_pc || pc_free_valid;
  assign link_to_dw = tail_reg;
  assign link_to_pc = dw_free_valid ? dw_free_tail : tail_reg;
  assign link_to_own = pc_free_valid ? pc_free_tail : link_to_pc;

  assign head_next        = keep_list ? (wr_en ? next_reg[head_reg] : head_reg) :
                            dw_free_valid ? dw_free_head :
                            pc_free_valid ? pc_free_head :
                            own_free_valid ? own_free_head : head_reg;
  assign tail_next        = own_free_valid ? own_free_tail :
                            pc_free_valid ? pc_free_tail :
                            dw_free_valid ? dw_free_tail : tail_reg;
  assign count_next       = remaining +
                            (dw_free_valid ? {{PAD_W{1'b0}}, dw_free_nlines} : {(LINE_W + 1){1'b0}}) +
                            (pc_free_valid ? {{PAD_W{1'b0}}, pc_free_nlines} : {(LINE_W + 1){1'b0}}) +
                            (own_free_valid ? {{PAD_W{1'b0}}, own_free_nlines} : {(LINE_W + 1){1'b0}});

  trv_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (`TRV_DATA_W),
      .ADDR_W(LINE_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(head_reg),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_line),
      .rd_data(pb_rd_data)
  );

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LINES; i = i + 1) begin
        next_reg[i] <= i[LINE_W-1:0] + 1'b1;
      end
      head_reg  <= {LINE_W{1'b0}};
      tail_reg  <= LAST_LINE;
      count_reg <= ALL_LINES;
    end else begin
      if (dw_free_valid && keep_list) begin
        next_reg[link_to_dw] <= dw_free_head;
      end
      if (pc_free_valid && before_pc) begin
        next_reg[link_to_pc] <= pc_free_head;
      end
      if (own_free_valid && before_own) begin
        next_reg[link_to_own] <= own_free_head;
      end
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
    end
  end

endmodule

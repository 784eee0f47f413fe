// ============================================================================
// trv_dmar_freelist.v : reorder buffer line free list
// ============================================================================

module trv_dmar_freelist #(
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push_valid,
    input  wire [ADDR_W-1:0] push_line,
    input  wire              pop,
    output wire              head_valid,
    output wire [ADDR_W-1:0] head_line
);

  // ==========================================================================
  // Storage
  // ==========================================================================
  localparam PREFETCH = 3;

  reg  [  ADDR_W:0] fresh_reg;
  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [  ADDR_W:0] stored_reg;
  reg               inflight_reg;
  reg  [ADDR_W-1:0] prefetch_reg       [0:PREFETCH-1];
  reg  [       1:0] prefetch_count_reg;

  wire              fresh_avail;
  wire              prefetch_pop;
  wire              ram_read;
  wire [ADDR_W-1:0] ram_data;
  wire [       1:0] count_after_pop;

  // Lines never handed out since reset come from a counter, so the list
  // needs no initialisation pass over the RAM.
  assign fresh_avail = (fresh_reg != DEPTH);
  assign head_valid = fresh_avail || (prefetch_count_reg != 2'd0);
  assign head_line = fresh_avail ? fresh_reg[ADDR_W-1:0] : prefetch_reg[0];
  assign prefetch_pop = pop && !fresh_avail;
  assign count_after_pop = prefetch_count_reg - {1'b0, prefetch_pop};
  assign ram_read = (stored_reg != {(ADDR_W + 1) {1'b0}}) &&
      (({1'b0, prefetch_count_reg} + {2'b00, inflight_reg}) < PREFETCH);

  trv_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (ADDR_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_line),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg          <= {(ADDR_W + 1) {1'b0}};
      wr_ptr_reg         <= {ADDR_W{1'b0}};
      rd_ptr_reg         <= {ADDR_W{1'b0}};
      stored_reg         <= {(ADDR_W + 1) {1'b0}};
      inflight_reg       <= 1'b0;
      prefetch_count_reg <= 2'd0;
    end else begin
      if (pop && fresh_avail) begin
        fresh_reg <= fresh_reg + 1'b1;
      end
      if (push_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{ADDR_W{1'b0}}, push_valid} - {{ADDR_W{1'b0}}, ram_read};
      inflight_reg <= ram_read;
      prefetch_count_reg <= count_after_pop + {1'b0, inflight_reg};
    end
  end

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  integer index;
  always @(posedge clk) begin
    for (index = 0; index < PREFETCH; index = index + 1) begin
      if (inflight_reg && (count_after_pop == index[1:0])) begin
        prefetch_reg[index] <= ram_data;
      end else if (prefetch_pop && (index < PREFETCH - 1)) begin
        prefetch_reg[index] <= prefetch_reg[index+1];
      end
    end
  end

endmodule

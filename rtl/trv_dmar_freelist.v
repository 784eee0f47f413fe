// ============================================================================
// trv_dmar_freelist.v : free list of one reorder buffer bank
// ============================================================================

module trv_dmar_freelist #(
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter COPIES = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     push_valid,
    input  wire [       ADDR_W-1:0] push_line,
    input  wire                     pop,
    output wire                     head_valid,
    output wire [       ADDR_W-1:0] head_line,
    output wire [COPIES*ADDR_W-1:0] head_copy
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
  reg               head_valid_reg;
  reg  [ADDR_W-1:0] head_line_reg;

  // Each copy drives the write address of one macro row of the bank
  (* keep *)
  reg  [ADDR_W-1:0] head_copy_reg      [  0:COPIES-1];

  wire              fresh_avail;
  wire              prefetch_pop;
  wire              ram_read;
  wire [ADDR_W-1:0] ram_data;
  wire [       1:0] count_after_pop;
  wire [  ADDR_W:0] fresh_next;
  wire [       1:0] count_next;
  wire [ADDR_W-1:0] first_next;
  wire              head_valid_next;
  wire [ADDR_W-1:0] head_line_next;

  // Lines never handed out since reset come from a counter, so the list
  // needs no initialisation pass over the RAM.
  assign fresh_avail = (fresh_reg != DEPTH);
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
  assign fresh_next = fresh_reg + {{ADDR_W{1'b0}}, pop && fresh_avail};
  assign count_next = count_after_pop + {1'b0, inflight_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg          <= {(ADDR_W + 1) {1'b0}};
      wr_ptr_reg         <= {ADDR_W{1'b0}};
      rd_ptr_reg         <= {ADDR_W{1'b0}};
      stored_reg         <= {(ADDR_W + 1) {1'b0}};
      inflight_reg       <= 1'b0;
      prefetch_count_reg <= 2'd0;
    end else begin
      fresh_reg <= fresh_next;
      if (push_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{ADDR_W{1'b0}}, push_valid} - {{ADDR_W{1'b0}}, ram_read};
      inflight_reg <= ram_read;
      prefetch_count_reg <= count_next;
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

  // ==========================================================================
  // Registered head
  // ==========================================================================
  // The head is loaded from the next state, so the fresh compare and the
  // head select stay off the write address path of the buffer.
  assign first_next = (inflight_reg && (count_after_pop == 2'd0)) ? ram_data :
      prefetch_pop ? prefetch_reg[1] : prefetch_reg[0];
  assign head_valid_next = (fresh_next != DEPTH) || (count_next != 2'd0);
  assign head_line_next = (fresh_next != DEPTH) ? fresh_next[ADDR_W-1:0] : first_next;

  integer copy;
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
    end
    head_line_reg <= head_line_next;
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      head_copy_reg[copy] <= head_line_next;
    end
  end

  assign head_valid = head_valid_reg;
  assign head_line  = head_line_reg;

  genvar row;
  generate
    for (row = 0; row < COPIES; row = row + 1) begin : g_copy
      assign head_copy[row*ADDR_W+:ADDR_W] = head_copy_reg[row];
    end
  endgenerate

endmodule

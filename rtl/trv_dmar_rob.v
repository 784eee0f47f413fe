// ============================================================================
// trv_dmar_rob.v : read slots and reorder buffer of one master
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_rob #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // R channel
    input  wire [`TRV_M_ID_W-1:0] rid,
    input  wire [`TRV_DATA_W-1:0] rdata,
    input  wire [            1:0] rresp,
    input  wire                   rvalid,
    output wire                   rready,

    // Slot allocation at AR issue
    input  wire                      alloc_valid,
    input  wire [     NUM_PORTS-1:0] alloc_port,
    output wire [`TRV_AR_SLOT_W-1:0] alloc_slot,

    // Slot status toward the completion formers
    output wire [`TRV_AR_SLOTS*4-1:0] slot_rcv,
    output wire [  `TRV_AR_SLOTS-1:0] slot_err,
    output wire [`TRV_AR_SLOTS*4-1:0] slot_err_beat,
    output wire [  `TRV_AR_SLOTS-1:0] slot_decerr,

    // Line reads from the completion formers
    input  wire [               NUM_PORTS-1:0] rd_req,
    input  wire [            NUM_PORTS*10-1:0] rd_addr,
    input  wire [               NUM_PORTS-1:0] rd_discard,
    input  wire [               NUM_PORTS-1:0] rd_free_slot,
    input  wire [NUM_PORTS*`TRV_AR_SLOT_W-1:0] rd_slot,
    output wire [               NUM_PORTS-1:0] rd_grant,

    // Line data toward the completion formers
    output wire                   out_valid,
    output wire [  NUM_PORTS-1:0] out_port,
    output wire [`TRV_DATA_W-1:0] out_data,

    // Arrivals and releases toward the issue counters
    output wire [NUM_PORTS-1:0] arrive_line,
    output wire [NUM_PORTS-1:0] free_line,
    output wire [NUM_PORTS-1:0] free_slot
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam SLOTS = `TRV_AR_SLOTS;
  localparam SLOT_W = `TRV_AR_SLOT_W;
  localparam LINE_W = `TRV_ROB_LINE_W;
  localparam BEATS = 9;
  localparam TABLE_DEPTH = SLOTS * BEATS;
  localparam TABLE_W = 10;

  // Slot state
  reg  [      SLOTS-1:0] slot_busy_reg;
  reg  [            3:0] rcv_reg         [0:SLOTS-1];
  reg  [      SLOTS-1:0] err_reg;
  reg  [            3:0] err_beat_reg    [0:SLOTS-1];
  reg  [      SLOTS-1:0] decerr_reg;
  reg  [  NUM_PORTS-1:0] owner_reg       [0:SLOTS-1];

  // R intake
  reg                    run_reg;
  reg                    beat_valid_reg;
  reg  [     SLOT_W-1:0] beat_slot_reg;
  reg  [`TRV_DATA_W-1:0] beat_data_reg;
  reg  [            1:0] beat_resp_reg;

  wire                   line_avail;
  wire [     LINE_W-1:0] line_head;
  wire                   beat_store;
  wire [            3:0] beat_index;
  wire [    TABLE_W-1:0] beat_table_addr;

  // Read pipeline
  reg                    a_valid_reg;
  reg                    a_discard_reg;
  reg                    a_free_reg;
  reg  [     SLOT_W-1:0] a_slot_reg;
  reg  [  NUM_PORTS-1:0] a_port_reg;
  reg                    b_valid_reg;
  reg  [  NUM_PORTS-1:0] b_port_reg;

  wire [  NUM_PORTS-1:0] grant;
  wire                   read_any;
  wire [    TABLE_W-1:0] read_addr;
  wire                   read_discard;
  wire                   read_free;
  wire [     SLOT_W-1:0] read_slot;
  wire [     LINE_W-1:0] table_line;

  // ==========================================================================
  // Slot allocation
  // ==========================================================================
  function [SLOT_W-1:0] first_free;
    input [SLOTS-1:0] busy;
    integer i;
    begin
      first_free = {SLOT_W{1'b0}};
      for (i = SLOTS - 1; i >= 0; i = i - 1) begin
        if (!busy[i]) begin
          first_free = i[SLOT_W-1:0];
        end
      end
    end
  endfunction

  assign alloc_slot = first_free(slot_busy_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= {SLOTS{1'b0}};
    end else begin
      if (a_valid_reg && a_free_reg) begin
        slot_busy_reg[a_slot_reg] <= 1'b0;
      end
      if (alloc_valid) begin
        slot_busy_reg[alloc_slot] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // R intake
  // ==========================================================================
  // The beat stage holds when the free list has no line ready. Lines are
  // reserved at issue, so this only covers the free list prefetch refill.
  assign rready = rst_n && run_reg && (!beat_valid_reg || line_avail);
  assign beat_store = beat_valid_reg && line_avail;
  assign beat_index = rcv_reg[beat_slot_reg];
  assign beat_table_addr = {1'b0, beat_slot_reg, 3'b000} + {4'b0000, beat_slot_reg} +
      {6'b000000, beat_index};

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (rready) begin
        beat_valid_reg <= rvalid;
      end
    end
  end

  always @(posedge clk) begin
    if (rready && rvalid) begin
      beat_slot_reg <= rid;
      beat_data_reg <= rdata;
      beat_resp_reg <= rresp;
    end
  end

  // Arrival counts and the first error of each slot
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg    <= {SLOTS{1'b0}};
      decerr_reg <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        rcv_reg[slot]      <= 4'd0;
        err_beat_reg[slot] <= 4'd0;
      end
    end else begin
      if (beat_store) begin
        rcv_reg[beat_slot_reg] <= beat_index + 4'd1;
        if (beat_resp_reg[1] && !err_reg[beat_slot_reg]) begin
          err_reg[beat_slot_reg]      <= 1'b1;
          err_beat_reg[beat_slot_reg] <= beat_index;
          decerr_reg[beat_slot_reg]   <= beat_resp_reg[0];
        end
      end
      if (alloc_valid) begin
        rcv_reg[alloc_slot]    <= 4'd0;
        err_reg[alloc_slot]    <= 1'b0;
        decerr_reg[alloc_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      owner_reg[alloc_slot] <= alloc_port;
    end
  end

  assign arrive_line = beat_store ? owner_reg[beat_slot_reg] : {NUM_PORTS{1'b0}};

  genvar status;
  generate
    for (status = 0; status < SLOTS; status = status + 1) begin : g_status
      assign slot_rcv[status*4+:4]      = rcv_reg[status];
      assign slot_err_beat[status*4+:4] = err_beat_reg[status];
    end
  endgenerate

  assign slot_err    = err_reg;
  assign slot_decerr = decerr_reg;

  // ==========================================================================
  // Line storage
  // ==========================================================================
  trv_dmar_freelist #(
      .DEPTH (`TRV_ROB_LINES),
      .ADDR_W(LINE_W)
  ) u_freelist (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(a_valid_reg),
      .push_line (table_line),
      .pop       (beat_store),
      .head_valid(line_avail),
      .head_line (line_head)
  );

  // Line of every beat, indexed by slot * 9 + beat
  trv_ram_1r1w #(
      .DEPTH (TABLE_DEPTH),
      .WIDTH (LINE_W),
      .ADDR_W(TABLE_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (beat_store),
      .wr_addr(beat_table_addr),
      .wr_data(line_head),
      .rd_en  (read_any),
      .rd_addr(read_addr),
      .rd_data(table_line)
  );

  trv_ram_1r1w #(
      .DEPTH (`TRV_ROB_LINES),
      .WIDTH (`TRV_DATA_W),
      .ADDR_W(LINE_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (beat_store),
      .wr_addr(line_head),
      .wr_data(beat_data_reg),
      .rd_en  (a_valid_reg && !a_discard_reg),
      .rd_addr(table_line),
      .rd_data(out_data)
  );

  // ==========================================================================
  // Read pipeline
  // ==========================================================================
  trv_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rd_req),
      .advance(1'b1),
      .grant  (grant)
  );

  assign rd_grant = grant;
  assign read_any = (rd_req != {NUM_PORTS{1'b0}});

  // One-hot select of the granted request
  function [TABLE_W+SLOT_W+1:0] select_read;
    input [NUM_PORTS-1:0] onehot;
    input [NUM_PORTS*TABLE_W-1:0] addr;
    input [NUM_PORTS-1:0] discard;
    input [NUM_PORTS-1:0] free;
    input [NUM_PORTS*SLOT_W-1:0] slot_in;
    integer i;
    begin
      select_read = {(TABLE_W + SLOT_W + 2) {1'b0}};
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        if (onehot[i]) begin
          select_read = select_read | {addr[i*TABLE_W+:TABLE_W], discard[i], free[i],
                                       slot_in[i*SLOT_W+:SLOT_W]};
        end
      end
    end
  endfunction

  assign {read_addr, read_discard, read_free, read_slot} = select_read(
      grant, rd_addr, rd_discard, rd_free_slot, rd_slot
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= read_any;
      b_valid_reg <= a_valid_reg && !a_discard_reg;
    end
  end

  always @(posedge clk) begin
    a_discard_reg <= read_discard;
    a_free_reg    <= read_free;
    a_slot_reg    <= read_slot;
    a_port_reg    <= grant;
    b_port_reg    <= a_port_reg;
  end

  assign out_valid = b_valid_reg;
  assign out_port  = b_port_reg;
  assign free_line = a_valid_reg ? a_port_reg : {NUM_PORTS{1'b0}};
  assign free_slot = (a_valid_reg && a_free_reg) ? a_port_reg : {NUM_PORTS{1'b0}};

endmodule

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
    input  wire                   rlast,
    input  wire                   rvalid,
    output wire                   rready,

    // Slot allocation at AR issue
    input  wire                        alloc_valid,
    input  wire [       NUM_PORTS-1:0] alloc_port,
    input  wire [`TRV_CPL_ENTRY_W-1:0] alloc_entry,
    output wire [  `TRV_AR_SLOT_W-1:0] alloc_slot,

    // Slot status toward the completion formers
    output wire [`TRV_AR_SLOTS*9-1:0] slot_bank,
    output wire [  `TRV_AR_SLOTS-1:0] slot_err,
    output wire [`TRV_AR_SLOTS*4-1:0] slot_err_beat,
    output wire [  `TRV_AR_SLOTS-1:0] slot_decerr,

    // Last beat of a slot stored
    output wire [       NUM_PORTS-1:0] done_port,
    output wire [`TRV_CPL_ENTRY_W-1:0] done_entry,

    // Line reads from the walkers, one bank request each
    input  wire [               2*NUM_PORTS-1:0] rd_req,
    input  wire [NUM_PORTS*`TRV_ROB_TABLE_W-1:0] rd_addr,
    input  wire [                 NUM_PORTS-1:0] rd_discard,
    input  wire [                 NUM_PORTS-1:0] rd_free_slot,
    input  wire [  NUM_PORTS*`TRV_AR_SLOT_W-1:0] rd_slot,
    output wire [               2*NUM_PORTS-1:0] rd_grant,

    // Line data toward the walkers, per bank
    output wire [              1:0] out_valid,
    output wire [  2*NUM_PORTS-1:0] out_port,
    output wire [2*`TRV_DATA_W-1:0] out_data,

    // Arrivals and releases toward the issue counters, per bank
    output wire [  NUM_PORTS-1:0] arrive_line,
    output wire [2*NUM_PORTS-1:0] free_line,
    output wire [2*NUM_PORTS-1:0] free_slot
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam SLOTS = `TRV_AR_SLOTS;
  localparam SLOT_W = `TRV_AR_SLOT_W;
  localparam ENTRY_W = `TRV_CPL_ENTRY_W;
  localparam TABLE_W = `TRV_ROB_TABLE_W;
  localparam BEATS = 9;

  // Slot state
  reg  [      SLOTS-1:0] slot_busy_reg;
  reg  [            3:0] rcv_reg         [0:SLOTS-1];
  reg  [      SLOTS-1:0] err_reg;
  reg  [            3:0] err_beat_reg    [0:SLOTS-1];
  reg  [      SLOTS-1:0] decerr_reg;
  reg  [      BEATS-1:0] bank_reg        [0:SLOTS-1];
  reg  [  NUM_PORTS-1:0] owner_reg       [0:SLOTS-1];
  reg  [    ENTRY_W-1:0] entry_reg       [0:SLOTS-1];

  // R intake
  reg                    run_reg;
  reg                    beat_valid_reg;
  reg  [     SLOT_W-1:0] beat_slot_reg;
  reg  [`TRV_DATA_W-1:0] beat_data_reg;
  reg  [            1:0] beat_resp_reg;
  reg                    beat_last_reg;
  reg                    last_bank_reg;

  wire [            1:0] line_avail;
  wire                   done_valid;
  wire                   beat_store;
  wire [            3:0] beat_index;
  wire [      BEATS-1:0] beat_banks;
  wire                   prefer;
  wire                   bank;
  wire [    TABLE_W-1:0] beat_table_addr;

  wire [            1:0] free_slot_valid;
  wire [   2*SLOT_W-1:0] free_slot_index;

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
      if (free_slot_valid[0]) begin
        slot_busy_reg[free_slot_index[0+:SLOT_W]] <= 1'b0;
      end
      if (free_slot_valid[1]) begin
        slot_busy_reg[free_slot_index[SLOT_W+:SLOT_W]] <= 1'b0;
      end
      if (alloc_valid) begin
        slot_busy_reg[alloc_slot] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // R intake
  // ==========================================================================
  // The beat stage holds when neither free list has a line ready. Lines are
  // reserved at issue, so this only covers the free list prefetch refill.
  assign rready = run_reg && (!beat_valid_reg || (line_avail != 2'b00));
  assign beat_store = beat_valid_reg && (line_avail != 2'b00);
  assign beat_index = rcv_reg[beat_slot_reg];
  assign beat_banks = bank_reg[beat_slot_reg];
  assign beat_table_addr = {1'b0, beat_slot_reg, 3'b000} + {4'b0000, beat_slot_reg} +
      {6'b000000, beat_index};

  // Beats of a read alternate banks, and a read starts opposite the last
  // beat stored, which keeps the two free lists level.
  assign prefer = (beat_index == 4'd0) ? !last_bank_reg : !beat_banks[beat_index-4'd1];
  assign bank = line_avail[prefer] ? prefer : !prefer;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      beat_valid_reg <= 1'b0;
      last_bank_reg  <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (rready) begin
        beat_valid_reg <= rvalid;
      end
      if (beat_store) begin
        last_bank_reg <= bank;
      end
    end
  end

  always @(posedge clk) begin
    if (rready && rvalid) begin
      beat_slot_reg <= rid;
      beat_data_reg <= rdata;
      beat_resp_reg <= rresp;
      beat_last_reg <= rlast;
    end
  end

  // Arrival counts, banks and the first error of each slot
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
    if (beat_store) begin
      bank_reg[beat_slot_reg][beat_index] <= bank;
    end
    if (alloc_valid) begin
      owner_reg[alloc_slot] <= alloc_port;
      entry_reg[alloc_slot] <= alloc_entry;
    end
  end

  assign arrive_line = beat_store ? owner_reg[beat_slot_reg] : {NUM_PORTS{1'b0}};
  assign done_valid  = beat_store && beat_last_reg;
  assign done_port   = done_valid ? owner_reg[beat_slot_reg] : {NUM_PORTS{1'b0}};
  assign done_entry  = entry_reg[beat_slot_reg];

  genvar status;
  generate
    for (status = 0; status < SLOTS; status = status + 1) begin : g_status
      assign slot_bank[status*BEATS+:BEATS] = bank_reg[status];
      assign slot_err_beat[status*4+:4]     = err_beat_reg[status];
    end
  endgenerate

  assign slot_err    = err_reg;
  assign slot_decerr = decerr_reg;

  // ==========================================================================
  // Banks
  // ==========================================================================
  genvar index;
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_bank
      trv_dmar_bank #(
          .NUM_PORTS(NUM_PORTS)
      ) u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .wr_en          (beat_store && (bank == index)),
          .wr_table_addr  (beat_table_addr),
          .wr_data        (beat_data_reg),
          .line_avail     (line_avail[index]),
          .rd_req         (rd_req[index*NUM_PORTS+:NUM_PORTS]),
          .rd_addr        (rd_addr),
          .rd_discard     (rd_discard),
          .rd_free_slot   (rd_free_slot),
          .rd_slot        (rd_slot),
          .rd_grant       (rd_grant[index*NUM_PORTS+:NUM_PORTS]),
          .out_valid      (out_valid[index]),
          .out_port       (out_port[index*NUM_PORTS+:NUM_PORTS]),
          .out_data       (out_data[index*`TRV_DATA_W+:`TRV_DATA_W]),
          .free_line      (free_line[index*NUM_PORTS+:NUM_PORTS]),
          .free_slot      (free_slot[index*NUM_PORTS+:NUM_PORTS]),
          .free_slot_valid(free_slot_valid[index]),
          .free_slot_index(free_slot_index[index*SLOT_W+:SLOT_W])
      );
    end
  endgenerate

endmodule

// ============================================================================
// trv_obreq_decode.v : s_axi address decode against ECAM and windows
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_decode #(
    parameter NUM_PORTS = 4,
    parameter IS_READ   = 1
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire [                    19:0] ecam_base,
    input wire                            hold,

    // AXI address channel
    input  wire                     in_valid,
    output wire                     in_ready,
    input  wire [  `TRV_S_ID_W-1:0] in_id,
    input  wire [`TRV_S_ADDR_W-1:0] in_addr,
    input  wire [              7:0] in_len,
    input  wire [              2:0] in_size,
    input  wire [              1:0] in_burst,

    // Decoded request
    output wire                     out_valid,
    input  wire                     out_ready,
    output reg  [`TRV_OB_CMD_W-1:0] out_cmd,
    output wire                     busy
);

  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;

  // ==========================================================================
  // Per-port configuration
  // ==========================================================================
  wire [`TRV_CFG_W-1:0] port_cfg[0:NUM_PORTS-1];

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_cfg
      assign port_cfg[port] = cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W];
    end
  endgenerate

  // ==========================================================================
  // Stage 1: request capture
  // ==========================================================================
  reg                      s1_valid_reg;
  reg  [  `TRV_S_ID_W-1:0] s1_id_reg;
  reg  [`TRV_S_ADDR_W-1:0] s1_addr_reg;
  reg  [              7:0] s1_len_reg;
  reg  [              2:0] s1_size_reg;
  reg  [              1:0] s1_burst_reg;

  reg                      s2_valid_reg;
  wire                     s2_advance;
  wire                     s1_advance;
  wire                     s1_load;

  assign s2_advance = !s2_valid_reg || out_ready;
  assign s1_advance = s1_valid_reg && s2_advance;
  assign in_ready   = !hold && (!s1_valid_reg || s2_advance);
  assign s1_load    = in_valid && in_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_load) begin
      s1_valid_reg <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s1_load) begin
      s1_id_reg    <= in_id;
      s1_addr_reg  <= in_addr;
      s1_len_reg   <= in_len;
      s1_size_reg  <= in_size;
      s1_burst_reg <= in_burst;
    end
  end

  // ==========================================================================
  // Stage 1 compares
  // ==========================================================================
  wire    [          7:0] bus;
  wire    [          4:0] device;
  wire    [          2:0] function_number;
  wire                    ecam_hit;
  reg     [NUM_PORTS-1:0] sec_equal;
  reg     [NUM_PORTS-1:0] sub_inside;
  reg     [NUM_PORTS-1:0] window_hit;
  wire    [         43:0] pref_page;
  integer                 index;

  assign bus             = s1_addr_reg[27:20];
  assign device          = s1_addr_reg[19:15];
  assign function_number = s1_addr_reg[14:12];
  assign ecam_hit        = (s1_addr_reg[47:28] == ecam_base);
  assign pref_page       = {16'h0000, s1_addr_reg[47:20]};

  always @* begin
    for (index = 0; index < NUM_PORTS; index = index + 1) begin
      sec_equal[index] = (bus == port_cfg[index][`TRV_CFG_SEC_BUS]);
      sub_inside[index] = (bus > port_cfg[index][`TRV_CFG_SEC_BUS]) &&
          (bus <= port_cfg[index][`TRV_CFG_SUB_BUS]);
      // Memory Space Enable clear turns both windows into a decode miss
      window_hit[index] = port_cfg[index][`TRV_CFG_MEM_EN] &&
          (((s1_addr_reg[47:32] == 16'h0000) &&
            (s1_addr_reg[31:20] >= port_cfg[index][`TRV_CFG_MEM_BASE]) &&
            (s1_addr_reg[31:20] <= port_cfg[index][`TRV_CFG_MEM_LIMIT])) ||
           ((pref_page >= port_cfg[index][`TRV_CFG_PREF_BASE]) &&
            (pref_page <= port_cfg[index][`TRV_CFG_PREF_LIMIT])));
    end
  end

  // ==========================================================================
  // Stage 1 byte range
  // ==========================================================================
  wire [ 8:0] beat_count;
  wire [15:0] burst_bytes;
  wire [ 5:0] size_mask;
  wire [15:0] byte_count;
  wire [15:0] dw_span;
  wire [15:0] last_byte;
  // verilator lint_off UNUSEDSIGNAL
  // Only reads of up to 512 bytes use the block count
  wire [15:0] block_end;
  wire [15:0] block_span;
  // verilator lint_on UNUSEDSIGNAL
  wire        illegal;
  wire        too_large;
  reg  [ 3:0] first_be;
  reg  [ 3:0] last_be;
  wire [ 3:0] fbe;
  wire [ 3:0] lbe;

  assign beat_count = {1'b0, s1_len_reg} + 9'd1;
  assign burst_bytes = {7'd0, beat_count} << s1_size_reg;
  assign size_mask = ~(6'h3f << s1_size_reg);
  assign byte_count = burst_bytes - {10'd0, s1_addr_reg[5:0] & size_mask};
  assign last_byte = {14'd0, s1_addr_reg[1:0]} + byte_count - 16'd1;
  assign dw_span = (last_byte >> 2) + 16'd1;
  assign block_end = {10'd0, s1_addr_reg[5:0]} + byte_count - 16'd1;
  assign block_span = (block_end >> 6) + 16'd1;
  assign illegal = (s1_size_reg > 3'd6) || (s1_burst_reg != `TRV_AXI_BURST_INCR);
  assign too_large   = (IS_READ != 0) &&
      ((byte_count > `TRV_OB_MAX_READ_BYTES) || (beat_count > `TRV_OB_MAX_READ_BEATS));

  always @* begin
    case (s1_addr_reg[1:0])
      2'd0:    first_be = 4'b1111;
      2'd1:    first_be = 4'b1110;
      2'd2:    first_be = 4'b1100;
      default: first_be = 4'b1000;
    endcase
    case (last_byte[1:0])
      2'd0:    last_be = 4'b0001;
      2'd1:    last_be = 4'b0011;
      2'd2:    last_be = 4'b0111;
      default: last_be = 4'b1111;
    endcase
  end

  assign fbe = (dw_span == 16'd1) ? (first_be & last_be) : first_be;
  assign lbe = (dw_span == 16'd1) ? 4'b0000 : last_be;

  // ==========================================================================
  // Stage 1 resolution
  // ==========================================================================
  reg [`TRV_OB_KIND_W-1:0] kind;
  reg [               1:0] target;
  reg [               1:0] resp;
  reg                      bus_found;
  reg                      bus_secondary;
  reg                      window_found;
  reg [               1:0] bus_port;
  reg [               1:0] window_port;
  reg [               2:0] port_mps;

  // Lowest port wins an overlap. The bus is claimed first and only then
  // split into type 0 and type 1, so a higher port whose secondary bus lies
  // inside a lower port's range never takes the request.
  always @* begin
    bus_found     = 1'b0;
    bus_secondary = 1'b0;
    window_found  = 1'b0;
    bus_port      = 2'd0;
    window_port   = 2'd0;
    for (index = NUM_PORTS - 1; index >= 0; index = index - 1) begin
      if (sec_equal[index] || sub_inside[index]) begin
        bus_found     = 1'b1;
        bus_secondary = sec_equal[index];
        bus_port      = index[1:0];
      end
      if (window_hit[index]) begin
        window_found = 1'b1;
        window_port  = index[1:0];
      end
    end
  end

  always @* begin
    kind   = `TRV_OB_KIND_ONES;
    target = 2'd0;
    resp   = `TRV_AXI_RESP_OKAY;
    if (illegal) begin
      kind = `TRV_OB_KIND_ERR;
      resp = `TRV_AXI_RESP_SLVERR;
    end else if (ecam_hit) begin
      if (s1_len_reg != 8'd0) begin
        kind = `TRV_OB_KIND_ERR;
        resp = `TRV_AXI_RESP_SLVERR;
      end else if (bus == 8'd0) begin
        if ((device < NUM_PORTS[4:0]) && (function_number == 3'd0)) begin
          kind   = `TRV_OB_KIND_REGS;
          target = s1_addr_reg[16:15];
        end
      end else if (bus_found && bus_secondary) begin
        if (device == 5'd0) begin
          kind   = `TRV_OB_KIND_CFG0;
          target = bus_port;
        end
      end else if (bus_found) begin
        kind   = `TRV_OB_KIND_CFG1;
        target = bus_port;
      end
    end else if (too_large) begin
      kind = `TRV_OB_KIND_ERR;
      resp = `TRV_AXI_RESP_SLVERR;
    end else if (window_found) begin
      kind   = `TRV_OB_KIND_MEM;
      target = window_port;
    end else begin
      kind = `TRV_OB_KIND_ERR;
      resp = `TRV_AXI_RESP_DECERR;
    end
  end

  // Payloads above 512 bytes are split at 512 whatever the programmed size.
  // The size is taken one cycle before the request leaves, which is exact
  // because a commit waits for both decoders to empty.
  always @* begin
    port_mps = port_cfg[target[PORT_W-1:0]][`TRV_CFG_MPS];
    if (port_mps > `TRV_MPS_512) begin
      port_mps = `TRV_MPS_512;
    end
  end

  // ==========================================================================
  // Stage 2: decoded request
  // ==========================================================================
  reg [   `TRV_S_ID_W-1:0] s2_id_reg;
  reg [`TRV_OB_KIND_W-1:0] s2_kind_reg;
  reg [               1:0] s2_target_reg;
  reg [ `TRV_S_ADDR_W-1:0] s2_addr_reg;
  reg [               7:0] s2_len_reg;
  reg [               2:0] s2_size_reg;
  reg [               1:0] s2_resp_reg;
  reg [               3:0] s2_fbe_reg;
  reg [               3:0] s2_lbe_reg;
  reg [               7:0] s2_lendw_reg;
  reg [               3:0] s2_nblocks_reg;
  reg [               8:0] s2_nbeats_reg;
  reg [               1:0] s2_mps_reg;
  reg [               9:0] s2_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else if (s2_advance) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_advance) begin
      s2_id_reg      <= s1_id_reg;
      s2_kind_reg    <= kind;
      s2_target_reg  <= target;
      s2_addr_reg    <= s1_addr_reg;
      s2_len_reg     <= s1_len_reg;
      s2_size_reg    <= s1_size_reg;
      s2_resp_reg    <= resp;
      s2_fbe_reg     <= fbe;
      s2_lbe_reg     <= lbe;
      s2_lendw_reg   <= dw_span[7:0];
      s2_nblocks_reg <= block_span[3:0];
      s2_nbeats_reg  <= beat_count;
      s2_mps_reg     <= port_mps[1:0];
      s2_bytes_reg   <= byte_count[9:0];
    end
  end

  always @* begin
    out_cmd                      = {`TRV_OB_CMD_W{1'b0}};
    out_cmd[`TRV_OB_CMD_ID]      = s2_id_reg;
    out_cmd[`TRV_OB_CMD_KIND]    = s2_kind_reg;
    out_cmd[`TRV_OB_CMD_PORT]    = s2_target_reg;
    out_cmd[`TRV_OB_CMD_ADDR]    = s2_addr_reg;
    out_cmd[`TRV_OB_CMD_LEN]     = s2_len_reg;
    out_cmd[`TRV_OB_CMD_SIZE]    = s2_size_reg;
    out_cmd[`TRV_OB_CMD_RESP]    = s2_resp_reg;
    out_cmd[`TRV_OB_CMD_FBE]     = s2_fbe_reg;
    out_cmd[`TRV_OB_CMD_LBE]     = s2_lbe_reg;
    out_cmd[`TRV_OB_CMD_LENDW]   = s2_lendw_reg;
    out_cmd[`TRV_OB_CMD_NBLOCKS] = s2_nblocks_reg;
    out_cmd[`TRV_OB_CMD_BYTES]   = s2_bytes_reg;
    out_cmd[`TRV_OB_CMD_NBEATS]  = s2_nbeats_reg;
    out_cmd[`TRV_OB_CMD_MPS]     = s2_mps_reg;
  end

  assign out_valid = s2_valid_reg;
  assign busy      = s1_valid_reg || s2_valid_reg;

endmodule

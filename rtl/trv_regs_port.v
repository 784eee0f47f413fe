// ============================================================================
// trv_regs_port.v : per-port registers, logs and root port header
// ============================================================================

`include "trv_defs.vh"

module trv_regs_port #(
    parameter PORT_ID   = 0,
    parameter VENDOR_ID = 16'h1234,
    parameter DEVICE_ID = 16'h5250
) (
    input wire clk,
    input wire rst_n,

    // APB access, offset within the port block
    input  wire        apb_wr,
    input  wire [ 9:2] apb_addr,
    input  wire [31:0] apb_wdata,
    input  wire [ 3:0] apb_strb,
    output reg  [31:0] apb_rdata,
    output reg         apb_hit,
    output reg         apb_read_only,

    // ECAM access to the type-1 header
    input  wire        ecam_wr,
    input  wire [ 9:0] ecam_reg,
    input  wire [ 3:0] ecam_be,
    input  wire [31:0] ecam_wdata,
    output reg  [31:0] ecam_rdata,

    // Active configuration and commit
    input  wire                  commit,
    output wire [`TRV_CFG_W-1:0] cfg,
    output wire                  link_enable,

    // Port state
    input wire                        link_up,
    input wire [`TRV_CTN_STATE_W-1:0] ctn_state,
    input wire [     `TRV_TRIG_W-1:0] ctn_cause,
    input wire                        txstall_seen,
    input wire                        ctn_contain_event,

    // Events
    input wire [`TRV_EV_W-1:0] rx_ev,
    input wire [        127:0] rx_ev_hdr,
    input wire [         15:0] rx_ev_src_id,
    input wire                 bresp_err,
    input wire                 rresp_err,
    input wire                 cpl_timeout,
    input wire                 cpl_err,

    // INTx
    input wire       intx_valid,
    input wire [2:0] intx,

    // Interrupts
    output wire       irq_err,
    output wire [3:0] irq_intx
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam        ERR_W                  = `TRV_EV_W + 1;
  localparam        ERR_CONTAIN            = `TRV_EV_W;

  // Register index within a group (offset bits 7:2)
  localparam        IDX_BUS                = 6'd0;
  localparam        IDX_MEM_BASE           = 6'd1;
  localparam        IDX_MEM_LIMIT          = 6'd2;
  localparam        IDX_PREF_BASE_LO       = 6'd3;
  localparam        IDX_PREF_BASE_HI       = 6'd4;
  localparam        IDX_PREF_LIMIT_LO      = 6'd5;
  localparam        IDX_PREF_LIMIT_HI      = 6'd6;
  localparam        IDX_MSI_BASE_LO        = 6'd7;
  localparam        IDX_MSI_BASE_HI        = 6'd8;
  localparam        IDX_MSI_LIMIT_LO       = 6'd9;
  localparam        IDX_MSI_LIMIT_HI       = 6'd10;
  localparam        IDX_COMPLETION_TIMEOUT = 6'd11;
  localparam        IDX_STALL_TIMEOUT      = 6'd12;
  localparam        IDX_PORT_CTRL          = 6'd13;
  localparam        IDX_TRIG_EN            = 6'd14;

  localparam        IDX_LINK_CTRL          = 6'd0;
  localparam        IDX_LINK_STATUS        = 6'd1;
  localparam        IDX_ERR_STATUS         = 6'd2;
  localparam        IDX_ERR_INT_EN         = 6'd3;
  localparam        IDX_ERR_HDR0           = 6'd4;
  localparam        IDX_ERR_HDR1           = 6'd5;
  localparam        IDX_ERR_HDR2           = 6'd6;
  localparam        IDX_ERR_HDR3           = 6'd7;
  localparam        IDX_ERR_SRC_ID         = 6'd8;
  localparam        IDX_CNT_UNEXP_CPL      = 6'd9;
  localparam        IDX_CNT_MSG_OTHER      = 6'd10;
  localparam        IDX_CNT_MALFORMED      = 6'd11;
  localparam        IDX_INTX_STATUS        = 6'd12;
  localparam        IDX_INTX_INT_EN        = 6'd13;

  // Register groups (offset bits 9:8)
  localparam        GROUP_SHADOW           = 2'd0;
  localparam        GROUP_ACTIVE           = 2'd1;
  localparam        GROUP_DIRECT           = 2'd2;

  // Header DW index
  localparam        HDR_ID                 = 10'd0;
  localparam        HDR_COMMAND            = 10'd1;
  localparam        HDR_CLASS              = 10'd2;
  localparam        HDR_TYPE               = 10'd3;
  localparam        HDR_BUS                = 10'd6;
  localparam        HDR_MEM                = 10'd8;
  localparam        HDR_PREF               = 10'd9;
  localparam        HDR_PREF_BASE_UP       = 10'd10;
  localparam        HDR_PREF_LIMIT_UP      = 10'd11;
  localparam        HDR_CAP_PTR            = 10'd13;
  localparam        HDR_INT                = 10'd15;
  localparam        HDR_PCIE_CAP           = 10'd16;
  localparam        HDR_DEV_CAP            = 10'd17;
  localparam        HDR_DEV_CTRL           = 10'd18;
  localparam        HDR_LINK_CAP           = 10'd19;
  localparam        HDR_LINK_CTRL          = 10'd20;
  localparam        HDR_LINK_CAP2          = 10'd27;
  localparam        HDR_LINK_CTRL2         = 10'd28;

  localparam [31:0] CLASS_REV              = 32'h0604_0000;
  localparam [31:0] HEADER_TYPE            = 32'h0001_0000;
  localparam [31:0] CAP_PTR                = 32'h0000_0040;
  localparam [31:0] PCIE_CAP               = 32'h0042_0010;
  localparam [31:0] DEV_CAP                = 32'h0000_8002;
  localparam [31:0] LINK_CAP               = 32'h0010_0045 | (PORT_ID << 24);
  localparam [31:0] LINK_CAP2              = 32'h0000_003E;
  localparam [31:0] LINK_CTRL2             = 32'h0000_0005;
  localparam  [2:0] MRRS_512               = 3'd2;
  localparam  [3:0] LINK_SPEED             = 4'd5;
  localparam  [5:0] LINK_WIDTH             = 6'd4;
  localparam  [3:0] PREF_64BIT             = 4'h1;
  // verilog_format: on

  // ==========================================================================
  // Functions
  // ==========================================================================
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8]
                                                    : old_value[byte_index*8+:8];
      end
    end
  endfunction

  // Reserved payload sizes are stored as 512 bytes
  function [2:0] clamp_mps;
    input [2:0] value;
    begin
      clamp_mps = (value > `TRV_MPS_512) ? `TRV_MPS_512 : value;
    end
  endfunction

  function [15:0] saturating_increment;
    input [15:0] value;
    begin
      saturating_increment = (&value) ? value : value + 16'd1;
    end
  endfunction

  // APB view of one configuration register
  function [31:0] cfg_word;
    input [`TRV_CFG_BME:0] set;
    input [5:0] index;
    reg [43:0] pref_base;
    reg [43:0] pref_limit;
    reg [51:0] msi_base;
    reg [51:0] msi_limit;
    begin
      pref_base  = set[`TRV_CFG_PREF_BASE];
      pref_limit = set[`TRV_CFG_PREF_LIMIT];
      msi_base   = set[`TRV_CFG_MSI_BASE];
      msi_limit  = set[`TRV_CFG_MSI_LIMIT];
      cfg_word   = 32'd0;
      case (index)
        IDX_BUS: cfg_word[15:0] = {set[`TRV_CFG_SUB_BUS], set[`TRV_CFG_SEC_BUS]};
        IDX_MEM_BASE: cfg_word[11:0] = set[`TRV_CFG_MEM_BASE];
        IDX_MEM_LIMIT: cfg_word[11:0] = set[`TRV_CFG_MEM_LIMIT];
        IDX_PREF_BASE_LO: cfg_word = pref_base[31:0];
        IDX_PREF_BASE_HI: cfg_word[11:0] = pref_base[43:32];
        IDX_PREF_LIMIT_LO: cfg_word = pref_limit[31:0];
        IDX_PREF_LIMIT_HI: cfg_word[11:0] = pref_limit[43:32];
        IDX_MSI_BASE_LO: cfg_word = msi_base[31:0];
        IDX_MSI_BASE_HI: cfg_word[19:0] = msi_base[51:32];
        IDX_MSI_LIMIT_LO: cfg_word = msi_limit[31:0];
        IDX_MSI_LIMIT_HI: cfg_word[19:0] = msi_limit[51:32];
        IDX_COMPLETION_TIMEOUT: cfg_word = set[`TRV_CFG_CPL_TIMEOUT];
        IDX_STALL_TIMEOUT: cfg_word = set[`TRV_CFG_STALL_TIMEOUT];
        IDX_PORT_CTRL: begin
          cfg_word[2:0] = set[`TRV_CFG_MPS];
          cfg_word[4]   = set[`TRV_CFG_RCB];
          cfg_word[8]   = set[`TRV_CFG_ERR_MODE];
          cfg_word[9]   = set[`TRV_CFG_RELAXED];
          cfg_word[10]  = set[`TRV_CFG_P2P_EN];
          cfg_word[16]  = set[`TRV_CFG_MEM_EN];
          cfg_word[17]  = set[`TRV_CFG_BME];
        end
        IDX_TRIG_EN: cfg_word[4:0] = set[`TRV_CFG_TRIG_EN];
        default: cfg_word = 32'd0;
      endcase
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg  [`TRV_CFG_W-1:0] shadow_reg;
  reg  [`TRV_CFG_W-1:0] active_reg;
  reg                   link_enable_reg;
  reg  [     ERR_W-1:0] err_status_reg;
  reg  [     ERR_W-1:0] err_int_en_reg;
  reg  [         127:0] err_hdr_reg;
  reg  [          15:0] err_src_cor_reg;
  reg  [          15:0] err_src_uncor_reg;
  reg  [          15:0] cnt_unexp_cpl_reg;
  reg  [          15:0] cnt_msg_other_reg;
  reg  [          15:0] cnt_malformed_reg;
  reg  [           3:0] intx_level_reg;
  reg  [           3:0] intx_int_en_reg;
  reg  [           7:0] interrupt_line_reg;

  // Wide shadow fields
  wire [          43:0] shadow_pref_base;
  wire [          43:0] shadow_pref_limit;
  wire [          51:0] shadow_msi_base;
  wire [          51:0] shadow_msi_limit;

  assign shadow_pref_base  = shadow_reg[`TRV_CFG_PREF_BASE];
  assign shadow_pref_limit = shadow_reg[`TRV_CFG_PREF_LIMIT];
  assign shadow_msi_base   = shadow_reg[`TRV_CFG_MSI_BASE];
  assign shadow_msi_limit  = shadow_reg[`TRV_CFG_MSI_LIMIT];

  // ==========================================================================
  // Reset configuration, every window closed
  // ==========================================================================
  wire [`TRV_CFG_W-1:0] cfg_reset;

  assign cfg_reset[`TRV_CFG_SEC_BUS]            = 8'd0;
  assign cfg_reset[`TRV_CFG_SUB_BUS]            = 8'd0;
  assign cfg_reset[`TRV_CFG_MEM_BASE]           = {12{1'b1}};
  assign cfg_reset[`TRV_CFG_MEM_LIMIT]          = 12'd0;
  assign cfg_reset[`TRV_CFG_PREF_BASE]          = {44{1'b1}};
  assign cfg_reset[`TRV_CFG_PREF_LIMIT]         = 44'd0;
  assign cfg_reset[`TRV_CFG_MSI_BASE]           = {52{1'b1}};
  assign cfg_reset[`TRV_CFG_MSI_LIMIT]          = 52'd0;
  assign cfg_reset[`TRV_CFG_CPL_TIMEOUT]        = 32'h0010_0000;
  assign cfg_reset[`TRV_CFG_STALL_TIMEOUT]      = 32'h0010_0000;
  assign cfg_reset[`TRV_CFG_MPS]                = `TRV_MPS_128;
  assign cfg_reset[`TRV_CFG_RCB]                = 1'b0;
  assign cfg_reset[`TRV_CFG_ERR_MODE]           = 1'b0;
  assign cfg_reset[`TRV_CFG_RELAXED]            = 1'b0;
  assign cfg_reset[`TRV_CFG_P2P_EN]             = 1'b0;
  assign cfg_reset[`TRV_CFG_TRIG_EN]            = 5'd0;
  assign cfg_reset[`TRV_CFG_MEM_EN]             = 1'b0;
  assign cfg_reset[`TRV_CFG_BME]                = 1'b0;
  assign cfg_reset[`TRV_CFG_W-1:`TRV_CFG_BME+1] = {(`TRV_CFG_W - `TRV_CFG_BME - 1) {1'b0}};

  // ==========================================================================
  // APB decode
  // ==========================================================================
  wire [1:0] apb_group;
  wire [5:0] apb_index;

  assign apb_group = apb_addr[9:8];
  assign apb_index = apb_addr[7:2];

  wire shadow_wr;
  wire direct_wr;

  assign shadow_wr = apb_wr && (apb_group == GROUP_SHADOW);
  assign direct_wr = apb_wr && (apb_group == GROUP_DIRECT);

  // ==========================================================================
  // Header views of the shadow set
  // ==========================================================================
  wire [31:0] hdr_command;
  wire [31:0] hdr_bus;
  wire [31:0] hdr_mem;
  wire [31:0] hdr_pref;
  wire [31:0] hdr_pref_base_up;
  wire [31:0] hdr_pref_limit_up;
  wire [31:0] hdr_int;
  wire [31:0] hdr_dev_ctrl;
  wire [31:0] hdr_link_ctrl;

  assign hdr_command = {
    11'd0, 1'b1, 17'd0, shadow_reg[`TRV_CFG_BME], shadow_reg[`TRV_CFG_MEM_EN], 1'b0
  };
  assign hdr_bus = {8'd0, shadow_reg[`TRV_CFG_SUB_BUS], shadow_reg[`TRV_CFG_SEC_BUS], 8'd0};
  assign hdr_mem = {shadow_reg[`TRV_CFG_MEM_LIMIT], 4'd0, shadow_reg[`TRV_CFG_MEM_BASE], 4'd0};
  assign hdr_pref = {shadow_pref_limit[11:0], PREF_64BIT, shadow_pref_base[11:0], PREF_64BIT};
  assign hdr_pref_base_up = shadow_pref_base[43:12];
  assign hdr_pref_limit_up = shadow_pref_limit[43:12];
  assign hdr_int = {24'd0, interrupt_line_reg};
  assign hdr_dev_ctrl = {17'd0, MRRS_512, 4'd0, shadow_reg[`TRV_CFG_MPS], 5'd0};
  assign hdr_link_ctrl = {
    2'd0, link_up, 3'd0, LINK_WIDTH, LINK_SPEED, 12'd0, shadow_reg[`TRV_CFG_RCB], 3'd0
  };

  // ==========================================================================
  // Write data merged with the current register
  // ==========================================================================
  wire [31:0] ecam_merged;
  wire [31:0] apb_merged_cfg;
  wire [31:0] shadow_word;
  wire [31:0] active_word;

  // One register of each set at the APB index, shared by the read and the
  // merge of a shadow write
  assign shadow_word = cfg_word(shadow_reg[`TRV_CFG_BME:0], apb_index);
  assign active_word = cfg_word(active_reg[`TRV_CFG_BME:0], apb_index);
  assign ecam_merged = merge(ecam_rdata, ecam_wdata, ecam_be);
  assign apb_merged_cfg = merge(shadow_word, apb_wdata, apb_strb);

  // ==========================================================================
  // Shadow and active sets
  // ==========================================================================
  // APB and ECAM never write in the same cycle, cfg_req_ready is held low
  // in the APB access phase.
  reg [`TRV_CFG_W-1:0] shadow_next;

  always @(*) begin
    shadow_next = shadow_reg;

    if (shadow_wr) begin
      case (apb_index)
        IDX_BUS: begin
          shadow_next[`TRV_CFG_SEC_BUS] = apb_merged_cfg[7:0];
          shadow_next[`TRV_CFG_SUB_BUS] = apb_merged_cfg[15:8];
        end
        IDX_MEM_BASE: shadow_next[`TRV_CFG_MEM_BASE] = apb_merged_cfg[11:0];
        IDX_MEM_LIMIT: shadow_next[`TRV_CFG_MEM_LIMIT] = apb_merged_cfg[11:0];
        IDX_PREF_BASE_LO:
        shadow_next[`TRV_CFG_PREF_BASE] = {shadow_pref_base[43:32], apb_merged_cfg};
        IDX_PREF_BASE_HI:
        shadow_next[`TRV_CFG_PREF_BASE] = {apb_merged_cfg[11:0], shadow_pref_base[31:0]};
        IDX_PREF_LIMIT_LO:
        shadow_next[`TRV_CFG_PREF_LIMIT] = {shadow_pref_limit[43:32], apb_merged_cfg};
        IDX_PREF_LIMIT_HI:
        shadow_next[`TRV_CFG_PREF_LIMIT] = {apb_merged_cfg[11:0], shadow_pref_limit[31:0]};
        IDX_MSI_BASE_LO: shadow_next[`TRV_CFG_MSI_BASE] = {shadow_msi_base[51:32], apb_merged_cfg};
        IDX_MSI_BASE_HI:
        shadow_next[`TRV_CFG_MSI_BASE] = {apb_merged_cfg[19:0], shadow_msi_base[31:0]};
        IDX_MSI_LIMIT_LO:
        shadow_next[`TRV_CFG_MSI_LIMIT] = {shadow_msi_limit[51:32], apb_merged_cfg};
        IDX_MSI_LIMIT_HI:
        shadow_next[`TRV_CFG_MSI_LIMIT] = {apb_merged_cfg[19:0], shadow_msi_limit[31:0]};
        IDX_COMPLETION_TIMEOUT: shadow_next[`TRV_CFG_CPL_TIMEOUT] = apb_merged_cfg;
        IDX_STALL_TIMEOUT: shadow_next[`TRV_CFG_STALL_TIMEOUT] = apb_merged_cfg;
        IDX_PORT_CTRL: begin
          shadow_next[`TRV_CFG_MPS]      = clamp_mps(apb_merged_cfg[2:0]);
          shadow_next[`TRV_CFG_RCB]      = apb_merged_cfg[4];
          shadow_next[`TRV_CFG_ERR_MODE] = apb_merged_cfg[8];
          shadow_next[`TRV_CFG_RELAXED]  = apb_merged_cfg[9];
          shadow_next[`TRV_CFG_P2P_EN]   = apb_merged_cfg[10];
          shadow_next[`TRV_CFG_MEM_EN]   = apb_merged_cfg[16];
          shadow_next[`TRV_CFG_BME]      = apb_merged_cfg[17];
        end
        IDX_TRIG_EN: shadow_next[`TRV_CFG_TRIG_EN] = apb_merged_cfg[4:0];
        default: ;
      endcase
    end

    if (ecam_wr) begin
      case (ecam_reg)
        HDR_COMMAND: begin
          shadow_next[`TRV_CFG_MEM_EN] = ecam_merged[1];
          shadow_next[`TRV_CFG_BME]    = ecam_merged[2];
        end
        HDR_BUS: begin
          shadow_next[`TRV_CFG_SEC_BUS] = ecam_merged[15:8];
          shadow_next[`TRV_CFG_SUB_BUS] = ecam_merged[23:16];
        end
        HDR_MEM: begin
          shadow_next[`TRV_CFG_MEM_BASE]  = ecam_merged[15:4];
          shadow_next[`TRV_CFG_MEM_LIMIT] = ecam_merged[31:20];
        end
        HDR_PREF: begin
          shadow_next[`TRV_CFG_PREF_BASE]  = {shadow_pref_base[43:12], ecam_merged[15:4]};
          shadow_next[`TRV_CFG_PREF_LIMIT] = {shadow_pref_limit[43:12], ecam_merged[31:20]};
        end
        HDR_PREF_BASE_UP: shadow_next[`TRV_CFG_PREF_BASE] = {ecam_merged, shadow_pref_base[11:0]};
        HDR_PREF_LIMIT_UP:
        shadow_next[`TRV_CFG_PREF_LIMIT] = {ecam_merged, shadow_pref_limit[11:0]};
        HDR_DEV_CTRL: shadow_next[`TRV_CFG_MPS] = clamp_mps(ecam_merged[7:5]);
        HDR_LINK_CTRL: shadow_next[`TRV_CFG_RCB] = ecam_merged[3];
        default: ;
      endcase
    end
  end

  // The commit copies the shadow set as it was before any write of this cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= cfg_reset;
      active_reg <= cfg_reset;
    end else begin
      shadow_reg <= shadow_next;
      if (commit) begin
        active_reg <= shadow_reg;
      end
    end
  end

  assign cfg = active_reg;

  // ==========================================================================
  // Events
  // ==========================================================================
  reg  [ERR_W-1:0] events;
  wire             rx_hdr_event;

  always @(*) begin
    events                      = {1'b0, rx_ev};
    events[`TRV_EV_CPL_TIMEOUT] = rx_ev[`TRV_EV_CPL_TIMEOUT] || cpl_timeout;
    events[`TRV_EV_BRESP_ERR]   = rx_ev[`TRV_EV_BRESP_ERR] || bresp_err;
    events[`TRV_EV_RRESP_ERR]   = rx_ev[`TRV_EV_RRESP_ERR] || rresp_err;
    events[`TRV_EV_TX_STALL]    = rx_ev[`TRV_EV_TX_STALL] || txstall_seen;
    events[`TRV_EV_CPL_ERR]     = rx_ev[`TRV_EV_CPL_ERR] || cpl_err;
    events[ERR_CONTAIN]         = ctn_contain_event;
  end

  assign rx_hdr_event = |rx_ev[`TRV_EV_ERR_FATAL:0];

  // ==========================================================================
  // Direct registers
  // ==========================================================================
  wire [ERR_W-1:0] apb_mask;
  wire [ERR_W-1:0] err_clear;
  wire [ERR_W-1:0] err_status_kept;
  wire             port_running;

  assign apb_mask = {apb_strb[2], {8{apb_strb[1]}}, {8{apb_strb[0]}}};
  assign err_clear = (direct_wr && (apb_index == IDX_ERR_STATUS)) ?
      (apb_wdata[ERR_W-1:0] & apb_mask) : {ERR_W{1'b0}};
  assign err_status_kept = err_status_reg & ~err_clear;
  assign port_running = (ctn_state == `TRV_CTN_RUNNING);

  wire cnt_unexp_cpl_clear;
  wire cnt_msg_other_clear;
  wire cnt_malformed_clear;

  assign cnt_unexp_cpl_clear = direct_wr && (apb_index == IDX_CNT_UNEXP_CPL);
  assign cnt_msg_other_clear = direct_wr && (apb_index == IDX_CNT_MSG_OTHER);
  assign cnt_malformed_clear = direct_wr && (apb_index == IDX_CNT_MALFORMED);

  always @(posedge clk) begin
    if (!rst_n) begin
      link_enable_reg    <= 1'b0;
      err_status_reg     <= {ERR_W{1'b0}};
      err_int_en_reg     <= {ERR_W{1'b0}};
      err_hdr_reg        <= 128'd0;
      err_src_cor_reg    <= 16'd0;
      err_src_uncor_reg  <= 16'd0;
      cnt_unexp_cpl_reg  <= 16'd0;
      cnt_msg_other_reg  <= 16'd0;
      cnt_malformed_reg  <= 16'd0;
      intx_level_reg     <= 4'd0;
      intx_int_en_reg    <= 4'd0;
      interrupt_line_reg <= 8'd0;
    end else begin
      // Link enable
      // Entry to containment wins over a software write.
      if (ctn_contain_event) begin
        link_enable_reg <= 1'b0;
      end else if (direct_wr && (apb_index == IDX_LINK_CTRL)) begin
        link_enable_reg <= apb_strb[0] ? apb_wdata[0] : link_enable_reg;
      end

      // Error status and first error log
      err_status_reg <= err_status_kept | events;
      if (!(|err_status_kept) && (|events)) begin
        err_hdr_reg <= rx_hdr_event ? rx_ev_hdr : 128'd0;
      end
      if (direct_wr && (apb_index == IDX_ERR_INT_EN)) begin
        err_int_en_reg <= (err_int_en_reg & ~apb_mask) | (apb_wdata[ERR_W-1:0] & apb_mask);
      end

      // Error source ID
      if (rx_ev[`TRV_EV_ERR_COR]) begin
        err_src_cor_reg <= rx_ev_src_id;
      end
      if (rx_ev[`TRV_EV_ERR_NONFATAL] || rx_ev[`TRV_EV_ERR_FATAL]) begin
        err_src_uncor_reg <= rx_ev_src_id;
      end

      // Counters
      // An event in the cycle of a clearing write is still counted.
      if (cnt_unexp_cpl_clear || rx_ev[`TRV_EV_UNEXP_CPL]) begin
        cnt_unexp_cpl_reg <= rx_ev[`TRV_EV_UNEXP_CPL] ?
            saturating_increment(cnt_unexp_cpl_clear ? 16'd0 : cnt_unexp_cpl_reg) : 16'd0;
      end
      if (cnt_msg_other_clear || rx_ev[`TRV_EV_MSG_OTHER]) begin
        cnt_msg_other_reg <= rx_ev[`TRV_EV_MSG_OTHER] ?
            saturating_increment(cnt_msg_other_clear ? 16'd0 : cnt_msg_other_reg) : 16'd0;
      end
      if (cnt_malformed_clear || rx_ev[`TRV_EV_MALFORMED]) begin
        cnt_malformed_reg <= rx_ev[`TRV_EV_MALFORMED] ?
            saturating_increment(cnt_malformed_clear ? 16'd0 : cnt_malformed_reg) : 16'd0;
      end

      // INTx levels
      if (!port_running || ctn_contain_event) begin
        intx_level_reg <= 4'd0;
      end else if (intx_valid) begin
        intx_level_reg[intx[1:0]] <= intx[`TRV_INTX_ASSERT_BIT];
      end
      if (direct_wr && (apb_index == IDX_INTX_INT_EN)) begin
        intx_int_en_reg <= apb_strb[0] ? apb_wdata[3:0] : intx_int_en_reg;
      end

      // Interrupt line of the header
      if (ecam_wr && (ecam_reg == HDR_INT)) begin
        interrupt_line_reg <= ecam_merged[7:0];
      end
    end
  end

  assign link_enable = link_enable_reg;
  assign irq_err     = |(err_status_reg & err_int_en_reg);
  assign irq_intx    = intx_level_reg & intx_int_en_reg;

  // ==========================================================================
  // APB read
  // ==========================================================================
  always @(*) begin
    apb_rdata     = 32'd0;
    apb_hit       = 1'b0;
    apb_read_only = 1'b0;

    case (apb_group)
      GROUP_SHADOW, GROUP_ACTIVE: begin
        apb_hit = (apb_index <= IDX_TRIG_EN);
        apb_read_only = (apb_group == GROUP_ACTIVE);
        apb_rdata = (apb_group == GROUP_ACTIVE) ? active_word : shadow_word;
      end

      GROUP_DIRECT: begin
        apb_hit = (apb_index <= IDX_INTX_INT_EN);
        case (apb_index)
          IDX_LINK_CTRL:     apb_rdata[0] = link_enable_reg;
          IDX_LINK_STATUS: begin
            apb_rdata[0]    = link_up;
            apb_rdata[5:4]  = ctn_state;
            apb_rdata[13:8] = ctn_cause;
            apb_read_only   = 1'b1;
          end
          IDX_ERR_STATUS:    apb_rdata[ERR_W-1:0] = err_status_reg;
          IDX_ERR_INT_EN:    apb_rdata[ERR_W-1:0] = err_int_en_reg;
          IDX_ERR_HDR0: begin
            apb_rdata     = err_hdr_reg[31:0];
            apb_read_only = 1'b1;
          end
          IDX_ERR_HDR1: begin
            apb_rdata     = err_hdr_reg[63:32];
            apb_read_only = 1'b1;
          end
          IDX_ERR_HDR2: begin
            apb_rdata     = err_hdr_reg[95:64];
            apb_read_only = 1'b1;
          end
          IDX_ERR_HDR3: begin
            apb_rdata     = err_hdr_reg[127:96];
            apb_read_only = 1'b1;
          end
          IDX_ERR_SRC_ID: begin
            apb_rdata     = {err_src_uncor_reg, err_src_cor_reg};
            apb_read_only = 1'b1;
          end
          IDX_CNT_UNEXP_CPL: apb_rdata[15:0] = cnt_unexp_cpl_reg;
          IDX_CNT_MSG_OTHER: apb_rdata[15:0] = cnt_msg_other_reg;
          IDX_CNT_MALFORMED: apb_rdata[15:0] = cnt_malformed_reg;
          IDX_INTX_STATUS: begin
            apb_rdata[3:0] = intx_level_reg;
            apb_read_only  = 1'b1;
          end
          IDX_INTX_INT_EN:   apb_rdata[3:0] = intx_int_en_reg;
          default:           ;
        endcase
      end

      default: ;
    endcase
  end

  // ==========================================================================
  // ECAM read
  // ==========================================================================
  always @(*) begin
    case (ecam_reg)
      HDR_ID: ecam_rdata = {DEVICE_ID[15:0], VENDOR_ID[15:0]};
      HDR_COMMAND: ecam_rdata = hdr_command;
      HDR_CLASS: ecam_rdata = CLASS_REV;
      HDR_TYPE: ecam_rdata = HEADER_TYPE;
      HDR_BUS: ecam_rdata = hdr_bus;
      HDR_MEM: ecam_rdata = hdr_mem;
      HDR_PREF: ecam_rdata = hdr_pref;
      HDR_PREF_BASE_UP: ecam_rdata = hdr_pref_base_up;
      HDR_PREF_LIMIT_UP: ecam_rdata = hdr_pref_limit_up;
      HDR_CAP_PTR: ecam_rdata = CAP_PTR;
      HDR_INT: ecam_rdata = hdr_int;
      HDR_PCIE_CAP: ecam_rdata = PCIE_CAP;
      HDR_DEV_CAP: ecam_rdata = DEV_CAP;
      HDR_DEV_CTRL: ecam_rdata = hdr_dev_ctrl;
      HDR_LINK_CAP: ecam_rdata = LINK_CAP;
      HDR_LINK_CTRL: ecam_rdata = hdr_link_ctrl;
      HDR_LINK_CAP2: ecam_rdata = LINK_CAP2;
      HDR_LINK_CTRL2: ecam_rdata = LINK_CTRL2;
      default: ecam_rdata = 32'd0;
    endcase
  end

endmodule

// ============================================================================
// trv_regs.v : APB4 register block and root port headers
// ============================================================================

`include "trv_defs.vh"

module trv_regs #(
    parameter NUM_PORTS = 4,
    parameter VENDOR_ID = 16'h1234,
    parameter DEVICE_ID = 16'h5250
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`TRV_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TRV_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [`TRV_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // Root port headers through ECAM bus 0
    input  wire        cfg_req_valid,
    output wire        cfg_req_ready,
    input  wire        cfg_req_write,
    input  wire [ 1:0] cfg_req_dev,
    input  wire [ 9:0] cfg_req_reg,
    input  wire [ 3:0] cfg_req_be,
    input  wire [31:0] cfg_req_data,
    output wire        cfg_rsp_valid,
    output wire [31:0] cfg_rsp_data,

    // Active configuration and commit
    output wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    output wire [                    19:0] ecam_base,
    output wire                            commit_pending,
    input  wire [           NUM_PORTS-1:0] quiesce_rx,
    input  wire                            quiesce_ob,
    output wire [           NUM_PORTS-1:0] commit,
    output wire [           NUM_PORTS-1:0] link_enable,

    // Port state
    input wire [                 NUM_PORTS-1:0] link_up,
    input wire [NUM_PORTS*`TRV_CTN_STATE_W-1:0] ctn_state,
    input wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_cause,
    input wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_trig_seen,
    input wire [                 NUM_PORTS-1:0] ctn_contain_event,

    // Events
    input wire [NUM_PORTS*`TRV_EV_W-1:0] rx_ev,
    input wire [      NUM_PORTS*128-1:0] rx_ev_hdr,
    input wire [       NUM_PORTS*16-1:0] rx_ev_src_id,
    input wire [          NUM_PORTS-1:0] bresp_err,
    input wire [          NUM_PORTS-1:0] rresp_err,
    input wire [          NUM_PORTS-1:0] cpl_timeout,
    input wire [          NUM_PORTS-1:0] cpl_err,

    // INTx
    input wire [  NUM_PORTS-1:0] intx_valid,
    input wire [NUM_PORTS*3-1:0] intx,

    // Interrupts
    output wire [  NUM_PORTS-1:0] irq_err,
    output wire [NUM_PORTS*4-1:0] irq_intx
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  // verilog_format: off
  localparam  [3:0] BLOCK_GLOBAL   = 4'h0;
  localparam  [3:0] BLOCK_PORTS    = 4'h1;

  localparam  [9:0] IDX_BLOCK_ID   = 10'h000;
  localparam  [9:0] IDX_VERSION    = 10'h001;
  localparam  [9:0] IDX_ECAM_BASE  = 10'h004;
  localparam  [9:0] IDX_COMMIT     = 10'h005;
  localparam  [9:0] IDX_IRQ_STATUS = 10'h008;

  localparam        MAX_PORTS      = 4;
  localparam  [2:0] PORT_COUNT     = NUM_PORTS[2:0];

  localparam [31:0] BLOCK_ID       = 32'h5452_5643;
  localparam  [7:0] VERSION_MAJOR  = 8'd1;
  localparam  [7:0] VERSION_MINOR  = 8'd0;
  // verilog_format: on

  // ==========================================================================
  // APB request
  // ==========================================================================
  // The request is registered in the setup phase, which APB4 always places
  // one cycle ahead of the access phase with the same address, control and
  // data. Decode then starts from flops instead of the APB inputs. Decode,
  // write and read capture happen in the first access cycle and pready
  // follows in the second, so every access has one wait state.
  reg [`TRV_APB_ADDR_W-1:2] req_addr_reg;
  reg                       req_write_reg;
  reg [`TRV_APB_DATA_W-1:0] req_wdata_reg;
  reg [                3:0] req_strb_reg;

  always @(posedge clk) begin
    if (s_apb_psel && !s_apb_penable) begin
      req_addr_reg  <= s_apb_paddr[`TRV_APB_ADDR_W-1:2];
      req_write_reg <= s_apb_pwrite;
      req_wdata_reg <= s_apb_pwdata;
      req_strb_reg  <= s_apb_pstrb;
    end
  end

  reg         pready_reg;
  reg  [31:0] prdata_reg;
  reg         pslverr_reg;

  wire        apb_access;
  wire        apb_first;
  wire [ 3:0] apb_block;
  wire [ 1:0] apb_port;
  wire [ 9:0] apb_global_index;

  assign apb_access = s_apb_psel && s_apb_penable;
  assign apb_first = apb_access && !pready_reg;
  assign apb_block = req_addr_reg[15:12];
  assign apb_port = req_addr_reg[11:10];
  assign apb_global_index = req_addr_reg[11:2];

  // ==========================================================================
  // Global registers
  // ==========================================================================
  reg  [           19:0] ecam_base_reg;
  reg  [  NUM_PORTS-1:0] pending_reg;

  reg  [           31:0] global_rdata;
  reg                    global_hit;
  reg                    global_read_only;

  wire [  NUM_PORTS-1:0] port_irq_err;
  wire [NUM_PORTS*4-1:0] port_irq_intx;
  reg  [           31:0] irq_status;

  always @(*) begin
    irq_status                  = 32'd0;
    irq_status[NUM_PORTS-1:0]   = port_irq_err;
    irq_status[16+:NUM_PORTS*4] = port_irq_intx;
  end

  always @(*) begin
    global_rdata     = 32'd0;
    global_hit       = 1'b1;
    global_read_only = 1'b0;

    case (apb_global_index)
      IDX_BLOCK_ID: begin
        global_rdata     = BLOCK_ID;
        global_read_only = 1'b1;
      end
      IDX_VERSION: begin
        global_rdata     = {VERSION_MAJOR, VERSION_MINOR, 8'd0, NUM_PORTS[7:0]};
        global_read_only = 1'b1;
      end
      IDX_ECAM_BASE: global_rdata[19:0] = ecam_base_reg;
      IDX_COMMIT:    global_rdata[NUM_PORTS-1:0] = pending_reg;
      IDX_IRQ_STATUS: begin
        global_rdata     = irq_status;
        global_read_only = 1'b1;
      end
      default:       global_hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Port select and response
  // ==========================================================================
  wire [NUM_PORTS*32-1:0] port_rdata;
  wire [   NUM_PORTS-1:0] port_hit;
  wire [   NUM_PORTS-1:0] port_read_only;

  // Per-port results padded to the four ports that the address field can name
  wire [MAX_PORTS*32-1:0] padded_rdata;
  wire [   MAX_PORTS-1:0] padded_hit;
  wire [   MAX_PORTS-1:0] padded_read_only;
  wire [MAX_PORTS*32-1:0] padded_ecam_rdata;

  reg  [            31:0] apb_rdata;
  reg                     apb_hit;
  reg                     apb_read_only;

  always @(*) begin
    apb_rdata     = 32'd0;
    apb_hit       = 1'b0;
    apb_read_only = 1'b0;

    if (apb_block == BLOCK_GLOBAL) begin
      apb_rdata     = global_rdata;
      apb_hit       = global_hit;
      apb_read_only = global_read_only;
    end else if ((apb_block == BLOCK_PORTS) && ({1'b0, apb_port} < PORT_COUNT)) begin
      apb_rdata     = padded_rdata[apb_port*32+:32];
      apb_hit       = padded_hit[apb_port];
      apb_read_only = padded_read_only[apb_port];
    end
  end

  wire apb_error;
  wire apb_write;

  assign apb_error = !apb_hit || (req_write_reg && apb_read_only);
  assign apb_write = apb_first && req_write_reg && !apb_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg  <= apb_first;
      pslverr_reg <= apb_first && apb_error;
    end
  end

  always @(posedge clk) begin
    if (apb_first) begin
      prdata_reg <= (req_write_reg || apb_error) ? 32'd0 : apb_rdata;
    end
  end

  // The reset gate keeps pready low from the first cycle of reset, when the
  // flops still hold their old values.
  assign s_apb_pready  = pready_reg && rst_n;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg && rst_n;

  // ==========================================================================
  // ECAM base and commit
  // ==========================================================================
  wire                 global_write;
  wire                 commit_go;
  wire [NUM_PORTS-1:0] commit_request;

  assign global_write = apb_write && (apb_block == BLOCK_GLOBAL);
  assign commit_request = (global_write && (apb_global_index == IDX_COMMIT) && req_strb_reg[0]) ?
      req_wdata_reg[NUM_PORTS-1:0] : {NUM_PORTS{1'b0}};
  assign commit_go = (|pending_reg) && (&quiesce_rx) && quiesce_ob;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecam_base_reg <= 20'd0;
      pending_reg   <= {NUM_PORTS{1'b0}};
    end else begin
      if (global_write && (apb_global_index == IDX_ECAM_BASE)) begin
        ecam_base_reg[7:0]   <= req_strb_reg[0] ? req_wdata_reg[7:0] : ecam_base_reg[7:0];
        ecam_base_reg[15:8]  <= req_strb_reg[1] ? req_wdata_reg[15:8] : ecam_base_reg[15:8];
        ecam_base_reg[19:16] <= req_strb_reg[2] ? req_wdata_reg[19:16] : ecam_base_reg[19:16];
      end
      pending_reg <= (pending_reg & ~commit) | commit_request;
    end
  end

  assign commit = commit_go ? pending_reg : {NUM_PORTS{1'b0}};
  assign commit_pending = |pending_reg;
  assign ecam_base = ecam_base_reg;

  // ==========================================================================
  // ECAM access
  // ==========================================================================
  // cfg_req_ready is dropped for the whole APB access phase so that APB and
  // ECAM never write a shadow register in the same cycle.
  reg                     cfg_rsp_valid_reg;
  reg  [            31:0] cfg_rsp_data_reg;
  wire                    cfg_accept;
  wire                    cfg_dev_valid;
  wire [NUM_PORTS*32-1:0] port_ecam_rdata;

  assign cfg_req_ready = !apb_access;
  assign cfg_accept = cfg_req_valid && cfg_req_ready;
  assign cfg_dev_valid = ({1'b0, cfg_req_dev} < PORT_COUNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_rsp_valid_reg <= 1'b0;
    end else begin
      cfg_rsp_valid_reg <= cfg_accept;
    end
  end

  always @(posedge clk) begin
    if (cfg_accept) begin
      if (cfg_req_write) begin
        cfg_rsp_data_reg <= 32'd0;
      end else if (cfg_dev_valid) begin
        cfg_rsp_data_reg <= padded_ecam_rdata[cfg_req_dev*32+:32];
      end else begin
        cfg_rsp_data_reg <= 32'hFFFF_FFFF;
      end
    end
  end

  assign cfg_rsp_valid = cfg_rsp_valid_reg;
  assign cfg_rsp_data  = cfg_rsp_data_reg;

  // ==========================================================================
  // Ports
  // ==========================================================================
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire apb_port_write;
      wire ecam_port_write;

      assign apb_port_write  = apb_write && (apb_block == BLOCK_PORTS) && (apb_port == port);
      assign ecam_port_write = cfg_accept && cfg_req_write && (cfg_req_dev == port);

      trv_regs_port #(
          .PORT_ID  (port),
          .VENDOR_ID(VENDOR_ID),
          .DEVICE_ID(DEVICE_ID)
      ) u_port (
          .clk              (clk),
          .rst_n            (rst_n),
          .apb_wr           (apb_port_write),
          .apb_addr         (req_addr_reg[9:2]),
          .apb_wdata        (req_wdata_reg),
          .apb_strb         (req_strb_reg),
          .apb_rdata        (port_rdata[port*32+:32]),
          .apb_hit          (port_hit[port]),
          .apb_read_only    (port_read_only[port]),
          .ecam_wr          (ecam_port_write),
          .ecam_reg         (cfg_req_reg),
          .ecam_be          (cfg_req_be),
          .ecam_wdata       (cfg_req_data),
          .ecam_rdata       (port_ecam_rdata[port*32+:32]),
          .commit           (commit[port]),
          .cfg              (cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W]),
          .link_enable      (link_enable[port]),
          .link_up          (link_up[port]),
          .ctn_state        (ctn_state[port*`TRV_CTN_STATE_W+:`TRV_CTN_STATE_W]),
          .ctn_cause        (ctn_cause[port*`TRV_TRIG_W+:`TRV_TRIG_W]),
          .txstall_seen     (ctn_trig_seen[port*`TRV_TRIG_W+`TRV_TRIG_TXSTALL]),
          .ctn_contain_event(ctn_contain_event[port]),
          .rx_ev            (rx_ev[port*`TRV_EV_W+:`TRV_EV_W]),
          .rx_ev_hdr        (rx_ev_hdr[port*128+:128]),
          .rx_ev_src_id     (rx_ev_src_id[port*16+:16]),
          .bresp_err        (bresp_err[port]),
          .rresp_err        (rresp_err[port]),
          .cpl_timeout      (cpl_timeout[port]),
          .cpl_err          (cpl_err[port]),
          .intx_valid       (intx_valid[port]),
          .intx             (intx[port*3+:3]),
          .irq_err          (port_irq_err[port]),
          .irq_intx         (port_irq_intx[port*4+:4])
      );
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < MAX_PORTS; slot = slot + 1) begin : g_pad
      if (slot < NUM_PORTS) begin : g_used
        assign padded_rdata[slot*32+:32]      = port_rdata[slot*32+:32];
        assign padded_hit[slot]               = port_hit[slot];
        assign padded_read_only[slot]         = port_read_only[slot];
        assign padded_ecam_rdata[slot*32+:32] = port_ecam_rdata[slot*32+:32];
      end else begin : g_unused
        assign padded_rdata[slot*32+:32]      = 32'd0;
        assign padded_hit[slot]               = 1'b0;
        assign padded_read_only[slot]         = 1'b0;
        assign padded_ecam_rdata[slot*32+:32] = 32'd0;
      end
    end
  endgenerate

  // Interrupts are held low from the first cycle of reset
  assign irq_err  = port_irq_err & {NUM_PORTS{rst_n}};
  assign irq_intx = port_irq_intx & {(NUM_PORTS * 4) {rst_n}};

  // Address bits 1:0 and pprot are ignored. Of trig_seen only the transmit
  // stall bit is logged, the other triggers arrive as events of their own.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;
  assign unused_inputs = &{1'b0, s_apb_paddr[1:0], s_apb_pprot, ctn_trig_seen};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// ============================================================================
// trv_dmar.v : inbound read engine, reorder buffers and completions
// ============================================================================

`include "trv_defs.vh"

module trv_dmar #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,

    // Non-posted issue
    input  wire [           NUM_PORTS-1:0] np_valid,
    output wire [           NUM_PORTS-1:0] np_ready,
    input  wire [NUM_PORTS*`TRV_IBD_W-1:0] np_desc,

    // Completions toward each port
    output wire [               NUM_PORTS-1:0] txc_valid,
    input  wire [               NUM_PORTS-1:0] txc_ready,
    output wire [               NUM_PORTS-1:0] txc_sop,
    output wire [               NUM_PORTS-1:0] txc_eop,
    output wire [   NUM_PORTS*`TRV_DATA_W-1:0] txc_data,
    output wire [NUM_PORTS*`TRV_LAST_DW_W-1:0] txc_last_dw,
    output wire [               NUM_PORTS-1:0] txc_ro,

    // Containment
    input  wire [NUM_PORTS-1:0] port_running,
    output wire [NUM_PORTS-1:0] idle,
    output wire [NUM_PORTS-1:0] rresp_err,

    // Master 0 read channels
    output wire [  `TRV_M_ID_W-1:0] m_axi0_arid,
    output wire [`TRV_M_ADDR_W-1:0] m_axi0_araddr,
    output wire [              7:0] m_axi0_arlen,
    output wire [              2:0] m_axi0_arsize,
    output wire [              1:0] m_axi0_arburst,
    output wire [              3:0] m_axi0_arcache,
    output wire [              2:0] m_axi0_arprot,
    output wire [`TRV_M_USER_W-1:0] m_axi0_aruser,
    output wire                     m_axi0_arvalid,
    input  wire                     m_axi0_arready,
    input  wire [  `TRV_M_ID_W-1:0] m_axi0_rid,
    input  wire [  `TRV_DATA_W-1:0] m_axi0_rdata,
    input  wire [              1:0] m_axi0_rresp,
    input  wire                     m_axi0_rlast,
    input  wire                     m_axi0_rvalid,
    output wire                     m_axi0_rready,

    // Master 1 read channels
    output wire [  `TRV_M_ID_W-1:0] m_axi1_arid,
    output wire [`TRV_M_ADDR_W-1:0] m_axi1_araddr,
    output wire [              7:0] m_axi1_arlen,
    output wire [              2:0] m_axi1_arsize,
    output wire [              1:0] m_axi1_arburst,
    output wire [              3:0] m_axi1_arcache,
    output wire [              2:0] m_axi1_arprot,
    output wire [`TRV_M_USER_W-1:0] m_axi1_aruser,
    output wire                     m_axi1_arvalid,
    input  wire                     m_axi1_arready,
    input  wire [  `TRV_M_ID_W-1:0] m_axi1_rid,
    input  wire [  `TRV_DATA_W-1:0] m_axi1_rdata,
    input  wire [              1:0] m_axi1_rresp,
    input  wire                     m_axi1_rlast,
    input  wire                     m_axi1_rvalid,
    output wire                     m_axi1_rready
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam SLOT_W = `TRV_AR_SLOT_W;
  localparam SLOTS = `TRV_AR_SLOTS;

  // Request entries
  wire [         NUM_PORTS-1:0] req_ready;
  wire [         NUM_PORTS-1:0] req_push;
  wire [                   1:0] req_kind;
  wire                          req_master;
  wire [                   9:0] req_start;
  wire [                  10:0] req_end;
  wire [                  10:0] req_chunk_end;
  wire [                   1:0] req_lead;
  wire [                   1:0] req_trail;
  wire [                   1:0] req_mps;
  wire                          req_rcb;
  wire [                  15:0] req_rid;
  wire [        `TRV_TAG_W-1:0] req_tag;
  wire [                   2:0] req_tc;
  wire [                   2:0] req_attr;
  wire [         NUM_PORTS-1:0] slot_push;
  wire [            SLOT_W-1:0] slot_value;
  wire [         NUM_PORTS-1:0] issue_idle;
  wire [         NUM_PORTS-1:0] cpl_idle;
  wire [         NUM_PORTS-1:0] backed_up;

  // AR channels
  wire [                   1:0] ar_valid;
  wire [                   1:0] ar_ready;
  wire [     2*`TRV_M_ID_W-1:0] ar_id;
  wire [   2*`TRV_M_ADDR_W-1:0] ar_addr;
  wire [                  15:0] ar_len;
  wire [   2*`TRV_M_USER_W-1:0] ar_user;

  // Per master
  wire [                   1:0] alloc_valid;
  wire [         NUM_PORTS-1:0] alloc_port;
  wire [       2*NUM_PORTS-1:0] arrive_line;
  wire [          2*SLOT_W-1:0] alloc_slot;
  wire [       2*NUM_PORTS-1:0] free_line;
  wire [       2*NUM_PORTS-1:0] free_slot;
  wire [         2*SLOTS*4-1:0] slot_rcv;
  wire [           2*SLOTS-1:0] slot_err;
  wire [         2*SLOTS*4-1:0] slot_err_beat;
  wire [           2*SLOTS-1:0] slot_decerr;
  wire [       2*NUM_PORTS-1:0] rd_grant;
  wire [                   1:0] out_valid;
  wire [       2*NUM_PORTS-1:0] out_port;
  wire [     2*`TRV_DATA_W-1:0] out_data;

  // Line reads, per master
  wire [       2*NUM_PORTS-1:0] rd_req;
  wire [    2*NUM_PORTS*10-1:0] rd_addr;
  wire [       2*NUM_PORTS-1:0] rd_discard;
  wire [       2*NUM_PORTS-1:0] rd_free_slot;
  wire [2*NUM_PORTS*SLOT_W-1:0] rd_slot;

  // ==========================================================================
  // Issue
  // ==========================================================================
  trv_dmar_issue #(
      .NUM_PORTS(NUM_PORTS)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_all      (cfg_all),
      .np_valid     (np_valid),
      .np_ready     (np_ready),
      .np_desc      (np_desc),
      .req_ready    (req_ready),
      .req_push     (req_push),
      .req_kind     (req_kind),
      .req_master   (req_master),
      .req_start    (req_start),
      .req_end      (req_end),
      .req_chunk_end(req_chunk_end),
      .req_lead     (req_lead),
      .req_trail    (req_trail),
      .req_mps      (req_mps),
      .req_rcb      (req_rcb),
      .req_rid      (req_rid),
      .req_tag      (req_tag),
      .req_tc       (req_tc),
      .req_attr     (req_attr),
      .slot_push    (slot_push),
      .slot_value   (slot_value),
      .alloc_valid  (alloc_valid),
      .alloc_port   (alloc_port),
      .alloc_slot   (alloc_slot),
      .arrive_line  (arrive_line),
      .free_line    (free_line),
      .free_slot    (free_slot),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .ar_user      (ar_user),
      .backed_up    (backed_up),
      .idle         (issue_idle)
  );

  // AR channel constants
  assign m_axi0_arid    = ar_id[0+:`TRV_M_ID_W];
  assign m_axi0_araddr  = ar_addr[0+:`TRV_M_ADDR_W];
  assign m_axi0_arlen   = ar_len[7:0];
  assign m_axi0_arsize  = 3'd6;
  assign m_axi0_arburst = `TRV_AXI_BURST_INCR;
  assign m_axi0_arcache = 4'b0011;
  assign m_axi0_arprot  = 3'b000;
  assign m_axi0_aruser  = ar_user[0+:`TRV_M_USER_W];
  assign m_axi0_arvalid = ar_valid[0];
  assign ar_ready[0]    = m_axi0_arready;

  assign m_axi1_arid    = ar_id[`TRV_M_ID_W+:`TRV_M_ID_W];
  assign m_axi1_araddr  = ar_addr[`TRV_M_ADDR_W+:`TRV_M_ADDR_W];
  assign m_axi1_arlen   = ar_len[15:8];
  assign m_axi1_arsize  = 3'd6;
  assign m_axi1_arburst = `TRV_AXI_BURST_INCR;
  assign m_axi1_arcache = 4'b0011;
  assign m_axi1_arprot  = 3'b000;
  assign m_axi1_aruser  = ar_user[`TRV_M_USER_W+:`TRV_M_USER_W];
  assign m_axi1_arvalid = ar_valid[1];
  assign ar_ready[1]    = m_axi1_arready;

  // ==========================================================================
  // Reorder buffers
  // ==========================================================================
  trv_dmar_rob #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rob0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .rid          (m_axi0_rid),
      .rdata        (m_axi0_rdata),
      .rresp        (m_axi0_rresp),
      .rvalid       (m_axi0_rvalid),
      .rready       (m_axi0_rready),
      .alloc_valid  (alloc_valid[0]),
      .alloc_port   (alloc_port),
      .alloc_slot   (alloc_slot[0+:SLOT_W]),
      .slot_rcv     (slot_rcv[0+:SLOTS*4]),
      .slot_err     (slot_err[0+:SLOTS]),
      .slot_err_beat(slot_err_beat[0+:SLOTS*4]),
      .slot_decerr  (slot_decerr[0+:SLOTS]),
      .rd_req       (rd_req[0+:NUM_PORTS]),
      .rd_addr      (rd_addr[0+:NUM_PORTS*10]),
      .rd_discard   (rd_discard[0+:NUM_PORTS]),
      .rd_free_slot (rd_free_slot[0+:NUM_PORTS]),
      .rd_slot      (rd_slot[0+:NUM_PORTS*SLOT_W]),
      .rd_grant     (rd_grant[0+:NUM_PORTS]),
      .out_valid    (out_valid[0]),
      .out_port     (out_port[0+:NUM_PORTS]),
      .out_data     (out_data[0+:`TRV_DATA_W]),
      .arrive_line  (arrive_line[0+:NUM_PORTS]),
      .free_line    (free_line[0+:NUM_PORTS]),
      .free_slot    (free_slot[0+:NUM_PORTS])
  );

  trv_dmar_rob #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rob1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .rid          (m_axi1_rid),
      .rdata        (m_axi1_rdata),
      .rresp        (m_axi1_rresp),
      .rvalid       (m_axi1_rvalid),
      .rready       (m_axi1_rready),
      .alloc_valid  (alloc_valid[1]),
      .alloc_port   (alloc_port),
      .alloc_slot   (alloc_slot[SLOT_W+:SLOT_W]),
      .slot_rcv     (slot_rcv[SLOTS*4+:SLOTS*4]),
      .slot_err     (slot_err[SLOTS+:SLOTS]),
      .slot_err_beat(slot_err_beat[SLOTS*4+:SLOTS*4]),
      .slot_decerr  (slot_decerr[SLOTS+:SLOTS]),
      .rd_req       (rd_req[NUM_PORTS+:NUM_PORTS]),
      .rd_addr      (rd_addr[NUM_PORTS*10+:NUM_PORTS*10]),
      .rd_discard   (rd_discard[NUM_PORTS+:NUM_PORTS]),
      .rd_free_slot (rd_free_slot[NUM_PORTS+:NUM_PORTS]),
      .rd_slot      (rd_slot[NUM_PORTS*SLOT_W+:NUM_PORTS*SLOT_W]),
      .rd_grant     (rd_grant[NUM_PORTS+:NUM_PORTS]),
      .out_valid    (out_valid[1]),
      .out_port     (out_port[NUM_PORTS+:NUM_PORTS]),
      .out_data     (out_data[`TRV_DATA_W+:`TRV_DATA_W]),
      .arrive_line  (arrive_line[NUM_PORTS+:NUM_PORTS]),
      .free_line    (free_line[NUM_PORTS+:NUM_PORTS]),
      .free_slot    (free_slot[NUM_PORTS+:NUM_PORTS])
  );

  // Every slot counts its own beats, so RLAST carries nothing new
  wire [1:0] rlast_unused;

  assign rlast_unused = {m_axi1_rlast, m_axi0_rlast};

  // ==========================================================================
  // Completion formers
  // ==========================================================================
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_cpl
      wire [1:0] from;

      assign from = {out_valid[1] && out_port[NUM_PORTS+port], out_valid[0] && out_port[port]};

      trv_dmar_cpl #(
          .PORT(port)
      ) u_cpl (
          .clk          (clk),
          .rst_n        (rst_n),
          .port_running (port_running[port]),
          .req_push     (req_push[port]),
          .req_ready    (req_ready[port]),
          .req_kind     (req_kind),
          .req_master   (req_master),
          .req_start    (req_start),
          .req_end      (req_end),
          .req_chunk_end(req_chunk_end),
          .req_lead     (req_lead),
          .req_trail    (req_trail),
          .req_mps      (req_mps),
          .req_rcb      (req_rcb),
          .req_rid      (req_rid),
          .req_tag      (req_tag),
          .req_tc       (req_tc),
          .req_attr     (req_attr),
          .slot_push    (slot_push[port]),
          .slot_value   (slot_value),
          .slot_rcv     (slot_rcv),
          .slot_err     (slot_err),
          .slot_err_beat(slot_err_beat),
          .slot_decerr  (slot_decerr),
          .rd_req       ({rd_req[NUM_PORTS+port], rd_req[port]}),
          .rd_addr      ({rd_addr[(NUM_PORTS+port)*10+:10], rd_addr[port*10+:10]}),
          .rd_discard   ({rd_discard[NUM_PORTS+port], rd_discard[port]}),
          .rd_free_slot ({rd_free_slot[NUM_PORTS+port], rd_free_slot[port]}),
          .rd_slot      ({rd_slot[(NUM_PORTS+port)*SLOT_W+:SLOT_W], rd_slot[port*SLOT_W+:SLOT_W]}),
          .rd_grant     ({rd_grant[NUM_PORTS+port], rd_grant[port]}),
          .line_valid   (from),
          .line_data    (out_data),
          .txc_valid    (txc_valid[port]),
          .txc_ready    (txc_ready[port]),
          .txc_sop      (txc_sop[port]),
          .txc_eop      (txc_eop[port]),
          .txc_data     (txc_data[port*`TRV_DATA_W+:`TRV_DATA_W]),
          .txc_last_dw  (txc_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W]),
          .txc_ro       (txc_ro[port]),
          .rresp_err    (rresp_err[port]),
          .backed_up    (backed_up[port]),
          .idle         (cpl_idle[port])
      );
    end
  endgenerate

  assign idle = issue_idle & cpl_idle;

endmodule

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
    input  wire [NUM_PORTS-1:0] link_ready,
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
  localparam ENTRY_W = `TRV_CPL_ENTRY_W;
  localparam TABLE_W = `TRV_ROB_TABLE_W;

  // Entries toward the completion formers
  wire [NUM_PORTS*ENTRY_W-1:0] ent_tail;
  wire [        NUM_PORTS-1:0] ent_release;
  wire [        NUM_PORTS-1:0] ent_push;
  wire [                  1:0] ent_kind;
  wire                         ent_master;
  wire [           SLOT_W-1:0] ent_slot;
  wire [                 10:0] ent_start;
  wire [                 10:0] ent_chunk_end;
  wire [                 10:0] ent_end;
  wire                         ent_first;
  wire [                  1:0] ent_lead;
  wire [                  1:0] ent_trail;
  wire [                  1:0] ent_mps;
  wire                         ent_rcb;
  wire [                 15:0] ent_rid;
  wire [       `TRV_TAG_W-1:0] ent_tag;
  wire [                  2:0] ent_tc;
  wire [                  2:0] ent_attr;
  wire [        NUM_PORTS-1:0] issue_idle;
  wire [        NUM_PORTS-1:0] cpl_idle;
  wire [        NUM_PORTS-1:0] backed_up;

  // AR channels
  wire [                  1:0] ar_valid;
  wire [                  1:0] ar_ready;
  wire [    2*`TRV_M_ID_W-1:0] ar_id;
  wire [  2*`TRV_M_ADDR_W-1:0] ar_addr;
  wire [                 15:0] ar_len;
  wire [  2*`TRV_M_USER_W-1:0] ar_user;

  // Per master, releases and line data per bank
  wire [                  1:0] alloc_valid;
  wire [        NUM_PORTS-1:0] alloc_port;
  wire [          ENTRY_W-1:0] alloc_entry;
  wire [         2*SLOT_W-1:0] alloc_slot;
  wire [      2*NUM_PORTS-1:0] arrive_line;
  wire [      4*NUM_PORTS-1:0] free_line;
  wire [      4*NUM_PORTS-1:0] free_slot;
  wire [        2*SLOTS*9-1:0] slot_bank;
  wire [          2*SLOTS-1:0] slot_err;
  wire [        2*SLOTS*4-1:0] slot_err_beat;
  wire [          2*SLOTS-1:0] slot_decerr;
  wire [      2*NUM_PORTS-1:0] done_port;
  wire [        2*ENTRY_W-1:0] done_entry;
  wire [      4*NUM_PORTS-1:0] rd_grant;
  wire [                  3:0] out_valid;
  wire [      4*NUM_PORTS-1:0] out_port;
  wire [    4*`TRV_DATA_W-1:0] out_data;

  // Line reads, per port
  wire [NUM_PORTS*TABLE_W-1:0] rd_addr;
  wire [        NUM_PORTS-1:0] rd_discard;
  wire [        NUM_PORTS-1:0] rd_free_slot;
  wire [ NUM_PORTS*SLOT_W-1:0] rd_slot;
  wire [      4*NUM_PORTS-1:0] bank_req;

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
      .ent_tail     (ent_tail),
      .ent_release  (ent_release),
      .ent_push     (ent_push),
      .ent_kind     (ent_kind),
      .ent_master   (ent_master),
      .ent_slot     (ent_slot),
      .ent_start    (ent_start),
      .ent_chunk_end(ent_chunk_end),
      .ent_end      (ent_end),
      .ent_first    (ent_first),
      .ent_lead     (ent_lead),
      .ent_trail    (ent_trail),
      .ent_mps      (ent_mps),
      .ent_rcb      (ent_rcb),
      .ent_rid      (ent_rid),
      .ent_tag      (ent_tag),
      .ent_tc       (ent_tc),
      .ent_attr     (ent_attr),
      .alloc_valid  (alloc_valid),
      .alloc_port   (alloc_port),
      .alloc_entry  (alloc_entry),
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
      .txc_valid    (txc_valid),
      .txc_ready    (txc_ready),
      .port_running (port_running),
      .link_ready   (link_ready),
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
      .rlast        (m_axi0_rlast),
      .rvalid       (m_axi0_rvalid),
      .rready       (m_axi0_rready),
      .alloc_valid  (alloc_valid[0]),
      .alloc_port   (alloc_port),
      .alloc_entry  (alloc_entry),
      .alloc_slot   (alloc_slot[0+:SLOT_W]),
      .slot_bank    (slot_bank[0+:SLOTS*9]),
      .slot_err     (slot_err[0+:SLOTS]),
      .slot_err_beat(slot_err_beat[0+:SLOTS*4]),
      .slot_decerr  (slot_decerr[0+:SLOTS]),
      .done_port    (done_port[0+:NUM_PORTS]),
      .done_entry   (done_entry[0+:ENTRY_W]),
      .rd_req       (bank_req[0+:2*NUM_PORTS]),
      .rd_addr      (rd_addr),
      .rd_discard   (rd_discard),
      .rd_free_slot (rd_free_slot),
      .rd_slot      (rd_slot),
      .rd_grant     (rd_grant[0+:2*NUM_PORTS]),
      .out_valid    (out_valid[1:0]),
      .out_port     (out_port[0+:2*NUM_PORTS]),
      .out_data     (out_data[0+:2*`TRV_DATA_W]),
      .arrive_line  (arrive_line[0+:NUM_PORTS]),
      .free_line    (free_line[0+:2*NUM_PORTS]),
      .free_slot    (free_slot[0+:2*NUM_PORTS])
  );

  trv_dmar_rob #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rob1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .rid          (m_axi1_rid),
      .rdata        (m_axi1_rdata),
      .rresp        (m_axi1_rresp),
      .rlast        (m_axi1_rlast),
      .rvalid       (m_axi1_rvalid),
      .rready       (m_axi1_rready),
      .alloc_valid  (alloc_valid[1]),
      .alloc_port   (alloc_port),
      .alloc_entry  (alloc_entry),
      .alloc_slot   (alloc_slot[SLOT_W+:SLOT_W]),
      .slot_bank    (slot_bank[SLOTS*9+:SLOTS*9]),
      .slot_err     (slot_err[SLOTS+:SLOTS]),
      .slot_err_beat(slot_err_beat[SLOTS*4+:SLOTS*4]),
      .slot_decerr  (slot_decerr[SLOTS+:SLOTS]),
      .done_port    (done_port[NUM_PORTS+:NUM_PORTS]),
      .done_entry   (done_entry[ENTRY_W+:ENTRY_W]),
      .rd_req       (bank_req[2*NUM_PORTS+:2*NUM_PORTS]),
      .rd_addr      (rd_addr),
      .rd_discard   (rd_discard),
      .rd_free_slot (rd_free_slot),
      .rd_slot      (rd_slot),
      .rd_grant     (rd_grant[2*NUM_PORTS+:2*NUM_PORTS]),
      .out_valid    (out_valid[3:2]),
      .out_port     (out_port[2*NUM_PORTS+:2*NUM_PORTS]),
      .out_data     (out_data[2*`TRV_DATA_W+:2*`TRV_DATA_W]),
      .arrive_line  (arrive_line[NUM_PORTS+:NUM_PORTS]),
      .free_line    (free_line[2*NUM_PORTS+:2*NUM_PORTS]),
      .free_slot    (free_slot[2*NUM_PORTS+:2*NUM_PORTS])
  );

  // ==========================================================================
  // Completion formers
  // ==========================================================================
  // Read requests, grants and line returns are indexed by master and bank
  // (source = master * 2 + bank), and each source carries one bit per port.
  genvar port;
  genvar source;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_cpl
      wire [3:0] port_req;
      wire [3:0] port_grant;
      wire [3:0] port_line;

      for (source = 0; source < 4; source = source + 1) begin : g_source
        assign bank_req[source*NUM_PORTS+port] = port_req[source];
        assign port_grant[source] = rd_grant[source*NUM_PORTS+port];
        assign port_line[source] = out_valid[source] && out_port[source*NUM_PORTS+port];
      end

      trv_dmar_cpl #(
          .PORT(port)
      ) u_cpl (
          .clk          (clk),
          .rst_n        (rst_n),
          .port_running (port_running[port]),
          .ent_push     (ent_push[port]),
          .ent_tail     (ent_tail[port*ENTRY_W+:ENTRY_W]),
          .ent_release  (ent_release[port]),
          .ent_kind     (ent_kind),
          .ent_master   (ent_master),
          .ent_slot     (ent_slot),
          .ent_start    (ent_start),
          .ent_chunk_end(ent_chunk_end),
          .ent_end      (ent_end),
          .ent_first    (ent_first),
          .ent_lead     (ent_lead),
          .ent_trail    (ent_trail),
          .ent_mps      (ent_mps),
          .ent_rcb      (ent_rcb),
          .ent_rid      (ent_rid),
          .ent_tag      (ent_tag),
          .ent_tc       (ent_tc),
          .ent_attr     (ent_attr),
          .done_valid   ({done_port[NUM_PORTS+port], done_port[port]}),
          .done_entry   (done_entry),
          .slot_bank    (slot_bank),
          .slot_err     (slot_err),
          .slot_err_beat(slot_err_beat),
          .slot_decerr  (slot_decerr),
          .rd_req       (port_req),
          .rd_addr      (rd_addr[port*TABLE_W+:TABLE_W]),
          .rd_discard   (rd_discard[port]),
          .rd_free_slot (rd_free_slot[port]),
          .rd_slot      (rd_slot[port*SLOT_W+:SLOT_W]),
          .rd_grant     (port_grant),
          .line_valid   (port_line),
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

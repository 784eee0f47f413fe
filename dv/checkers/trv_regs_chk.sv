// ============================================================================
// trv_regs_chk.sv : register block assertions
// ============================================================================

`include "trv_defs.vh"

// The checker takes every port of its unit through .*, so some go unused.
/* verilator lint_off UNUSEDSIGNAL */
module trv_regs_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  s_apb_psel,
    input wire                                  s_apb_penable,
    input wire                                  s_apb_pwrite,
    input wire [           `TRV_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [           `TRV_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [                           3:0] s_apb_pstrb,
    input wire [                           2:0] s_apb_pprot,
    input wire                                  s_apb_pready,
    input wire [           `TRV_APB_DATA_W-1:0] s_apb_prdata,
    input wire                                  s_apb_pslverr,
    input wire                                  cfg_req_valid,
    input wire                                  cfg_req_ready,
    input wire                                  cfg_req_write,
    input wire [                           1:0] cfg_req_dev,
    input wire [                           9:0] cfg_req_reg,
    input wire [                           3:0] cfg_req_be,
    input wire [                          31:0] cfg_req_data,
    input wire                                  cfg_rsp_valid,
    input wire [                          31:0] cfg_rsp_data,
    input wire [      NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire [                          19:0] ecam_base,
    input wire                                  commit_pending,
    input wire [                 NUM_PORTS-1:0] quiesce_rx,
    input wire                                  quiesce_ob,
    input wire [                 NUM_PORTS-1:0] commit,
    input wire [                 NUM_PORTS-1:0] link_enable,
    input wire [                 NUM_PORTS-1:0] link_up,
    input wire [NUM_PORTS*`TRV_CTN_STATE_W-1:0] ctn_state,
    input wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_cause,
    input wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_trig_seen,
    input wire [                 NUM_PORTS-1:0] ctn_contain_event,
    input wire [       NUM_PORTS*`TRV_EV_W-1:0] rx_ev,
    input wire [             NUM_PORTS*128-1:0] rx_ev_hdr,
    input wire [              NUM_PORTS*16-1:0] rx_ev_src_id,
    input wire [                 NUM_PORTS-1:0] bresp_err,
    input wire [                 NUM_PORTS-1:0] rresp_err,
    input wire [                 NUM_PORTS-1:0] cpl_timeout,
    input wire [                 NUM_PORTS-1:0] cpl_err,
    input wire [                 NUM_PORTS-1:0] intx_valid,
    input wire [               NUM_PORTS*3-1:0] intx,
    input wire [                 NUM_PORTS-1:0] irq_err,
    input wire [               NUM_PORTS*4-1:0] irq_intx
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_pready :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && irq_err == 0 && irq_intx == 0);

  a_reset_cfg_rsp :
  assert property (@(posedge clk) !rst_n |=> !cfg_rsp_valid && commit == 0 && link_enable == 0);

  // ==========================================================================
  // APB
  // ==========================================================================
  wire apb_access;

  assign apb_access = s_apb_psel && s_apb_penable;

  a_apb_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> apb_access);

  a_apb_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);

  a_apb_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_access && !s_apb_pready |=> s_apb_pready);

  // Requester side of the APB protocol
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_access && !s_apb_pready |=> $stable(s_apb_paddr) && $stable(s_apb_pwrite)
                   && $stable(s_apb_pwdata) && $stable(s_apb_pstrb));

  // ==========================================================================
  // ECAM requests
  // ==========================================================================
  a_cfg_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_req_valid && !cfg_req_ready |=> cfg_req_valid && $stable(cfg_req_write)
                   && $stable(cfg_req_dev) && $stable(cfg_req_reg) && $stable(cfg_req_be)
                   && $stable(cfg_req_data));

  a_cfg_ready_not_in_apb :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> !cfg_req_ready);

  a_cfg_rsp_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) |-> cfg_rsp_valid == $past(cfg_req_valid && cfg_req_ready));

  // ==========================================================================
  // Commit
  // ==========================================================================
  a_commit_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|commit) |-> commit_pending && (&quiesce_rx) && quiesce_ob);

  a_commit_all_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_pending && (&quiesce_rx) && quiesce_ob |-> (|commit));

  a_pending_falls_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) && $fell(commit_pending) |-> $past(|commit));

  // Commit latency under any traffic
  reg [1:0] pending_age_reg;

  always @(posedge clk) begin
    if (!rst_n || (|commit) || !commit_pending) begin
      pending_age_reg <= 2'd0;
    end else if (pending_age_reg != 2'd3) begin
      pending_age_reg <= pending_age_reg + 2'd1;
    end
  end

  a_commit_within_three :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |-> pending_age_reg != 2'd3);

  // Previous-cycle copies, kept explicitly because $past of a wide slice
  // inside a generate loop misbehaves in Verilator
  reg                          rst_n_q;
  reg [         NUM_PORTS-1:0] commit_q;
  reg [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all_q;
  reg [NUM_PORTS*`TRV_CTN_STATE_W-1:0] ctn_state_q;

  always @(posedge clk) begin
    rst_n_q     <= rst_n;
    commit_q    <= commit;
    cfg_all_q   <= cfg_all;
    ctn_state_q <= ctn_state;
  end

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [`TRV_CFG_W-1:0] port_cfg;

      assign port_cfg   = cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W];

      a_active_only_on_commit :
      assert property (@(posedge clk) disable iff (!rst_n)
                       rst_n_q && !commit_q[port]
                       |-> port_cfg == cfg_all_q[port*`TRV_CFG_W+:`TRV_CFG_W]);

      a_link_enable_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
                       ctn_contain_event[port] |=> !link_enable[port]);

      a_intx_only_running :
      assert property (@(posedge clk) disable iff (!rst_n)
                       rst_n_q && irq_intx[port*4+:4] != 0
                       |-> ctn_state_q[port*`TRV_CTN_STATE_W+:`TRV_CTN_STATE_W] == `TRV_CTN_RUNNING);

      // Reset values of the register map, every window closed
      a_reset_active_set :
      assert property (@(posedge clk) !rst_n |=> port_cfg[`TRV_CFG_SEC_BUS] == 8'h00
                       && port_cfg[`TRV_CFG_SUB_BUS] == 8'h00
                       && port_cfg[`TRV_CFG_MEM_BASE] == 12'hFFF
                       && port_cfg[`TRV_CFG_MEM_LIMIT] == 12'h000
                       && port_cfg[`TRV_CFG_PREF_BASE] == {44{1'b1}}
                       && port_cfg[`TRV_CFG_PREF_LIMIT] == 44'd0
                       && port_cfg[`TRV_CFG_MSI_BASE] == {52{1'b1}}
                       && port_cfg[`TRV_CFG_MSI_LIMIT] == 52'd0
                       && port_cfg[`TRV_CFG_CPL_TIMEOUT] == 32'h0010_0000
                       && port_cfg[`TRV_CFG_STALL_TIMEOUT] == 32'h0010_0000
                       && port_cfg[`TRV_CFG_MPS] == `TRV_MPS_128
                       && !port_cfg[`TRV_CFG_RCB] && !port_cfg[`TRV_CFG_ERR_MODE]
                       && !port_cfg[`TRV_CFG_RELAXED] && !port_cfg[`TRV_CFG_P2P_EN]
                       && port_cfg[`TRV_CFG_TRIG_EN] == 5'd0
                       && !port_cfg[`TRV_CFG_MEM_EN] && !port_cfg[`TRV_CFG_BME]);

      a_mps_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
                       port_cfg[`TRV_CFG_MPS] <= `TRV_MPS_512);
    end
  endgenerate

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// ============================================================================
// trv_regs_fv.sv : formal harness for the atomic commit of windows
// ============================================================================

`include "trv_defs.vh"

module trv_regs_fv (
    input wire clk,

    // APB and configuration requests
    input wire                       psel,
    input wire                       penable,
    input wire                       pwrite,
    input wire [`TRV_APB_ADDR_W-1:0] paddr,
    input wire [`TRV_APB_DATA_W-1:0] pwdata,
    input wire [                3:0] pstrb,
    input wire [                2:0] pprot,
    input wire                       cfg_req_valid,
    input wire                       cfg_req_write,
    input wire [                1:0] cfg_req_dev,
    input wire [                9:0] cfg_req_reg,
    input wire [                3:0] cfg_req_be,
    input wire [               31:0] cfg_req_data,

    // Quiesce and status from the other units
    input wire [                  1:0] quiesce_rx,
    input wire                         quiesce_ob,
    input wire [                  1:0] link_up,
    input wire [2*`TRV_CTN_STATE_W-1:0] ctn_state,
    input wire [     2*`TRV_TRIG_W-1:0] ctn_cause,
    input wire [     2*`TRV_TRIG_W-1:0] ctn_trig_seen,
    input wire [                  1:0] ctn_contain_event,
    input wire [     2*`TRV_EV_W-1:0] rx_ev,
    input wire [             2*128-1:0] rx_ev_hdr,
    input wire [              2*16-1:0] rx_ev_src_id,
    input wire [                  1:0] bresp_err,
    input wire [                  1:0] rresp_err,
    input wire [                  1:0] cpl_timeout,
    input wire [                  1:0] cpl_err,
    input wire [                  1:0] intx_valid,
    input wire [                5:0] intx
);

  localparam W = `TRV_CFG_W;

  // ==========================================================================
  // Reset for the first cycle only
  // ==========================================================================
  reg  started_reg = 1'b0;
  wire rst_n = started_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  wire [2*W-1:0] cfg_all;
  wire           commit_pending;
  wire [    1:0] commit;

  trv_regs #(
      .NUM_PORTS(2)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (pstrb),
      .s_apb_pprot      (pprot),
      .s_apb_pready     (),
      .s_apb_prdata     (),
      .s_apb_pslverr    (),
      .cfg_req_valid    (cfg_req_valid),
      .cfg_req_ready    (),
      .cfg_req_write    (cfg_req_write),
      .cfg_req_dev      (cfg_req_dev),
      .cfg_req_reg      (cfg_req_reg),
      .cfg_req_be       (cfg_req_be),
      .cfg_req_data     (cfg_req_data),
      .cfg_rsp_valid    (),
      .cfg_rsp_data     (),
      .cfg_all          (cfg_all),
      .ecam_base        (),
      .commit_pending   (commit_pending),
      .quiesce_rx       (quiesce_rx),
      .quiesce_ob       (quiesce_ob),
      .commit           (commit),
      .link_enable      (),
      .link_up          (link_up),
      .ctn_state        (ctn_state),
      .ctn_cause        (ctn_cause),
      .ctn_trig_seen    (ctn_trig_seen),
      .ctn_contain_event(ctn_contain_event),
      .rx_ev            (rx_ev),
      .rx_ev_hdr        (rx_ev_hdr),
      .rx_ev_src_id     (rx_ev_src_id),
      .bresp_err        (bresp_err),
      .rresp_err        (rresp_err),
      .cpl_timeout      (cpl_timeout),
      .cpl_err          (cpl_err),
      .intx_valid       (intx_valid),
      .intx             (intx),
      .irq_err          (),
      .irq_intx         ()
  );

  // ==========================================================================
  // Properties per port
  // ==========================================================================
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_port
      wire [W-1:0] active = cfg_all[p*W+:W];
      wire [W-1:0] shadow = u_dut.g_port[p].u_port.shadow_reg;
      reg  [W-1:0] active_prev_reg;
      reg  [W-1:0] shadow_prev_reg;
      reg          commit_prev_reg;
      reg          valid_prev_reg = 1'b0;

      always @(posedge clk) begin
        active_prev_reg <= active;
        shadow_prev_reg <= shadow;
        commit_prev_reg <= commit[p];
        valid_prev_reg  <= rst_n;
      end

      always @(posedge clk) begin
        if (rst_n && valid_prev_reg) begin
          // The active set changes only at a commit, and then to the whole
          // shadow set of the commit cycle
          if (active != active_prev_reg) begin
            assert (commit_prev_reg);
          end
          if (commit_prev_reg) begin
            assert (active == shadow_prev_reg);
          end
        end

        // A commit waits for every unit to be quiet
        if (rst_n && commit[p]) begin
          assert (commit_pending && (&quiesce_rx) && quiesce_ob);
        end
      end
    end
  endgenerate

endmodule

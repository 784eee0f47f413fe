// ============================================================================
// trv_regs_fv.sv : formal harness for the atomic commit of windows
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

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

    // s_axi address channels and decoded request consumers
    input wire                     ar_valid,
    input wire [  `TRV_S_ID_W-1:0] ar_id,
    input wire [`TRV_S_ADDR_W-1:0] ar_addr,
    input wire [              7:0] ar_len,
    input wire [              2:0] ar_size,
    input wire [              1:0] ar_burst,
    input wire                     ar_cmd_ready,
    input wire                     aw_valid,
    input wire [  `TRV_S_ID_W-1:0] aw_id,
    input wire [`TRV_S_ADDR_W-1:0] aw_addr,
    input wire [              7:0] aw_len,
    input wire [              2:0] aw_size,
    input wire [              1:0] aw_burst,
    input wire                     aw_cmd_ready,

    // Receive header decode of port 0
    input wire                                          sop_start,
    input wire [                                 127:0] hdr_raw,
    input wire [               (1<<`TRV_TAG_IDX_W)-1:0] tag_pending,
    input wire [(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Quiesce and status from the other units
    input wire [                   1:0] quiesce_rx,
    input wire [                   1:0] link_up,
    input wire [2*`TRV_CTN_STATE_W-1:0] ctn_state,
    input wire [     2*`TRV_TRIG_W-1:0] ctn_cause,
    input wire [     2*`TRV_TRIG_W-1:0] ctn_trig_seen,
    input wire [                   1:0] ctn_contain_event,
    input wire [       2*`TRV_EV_W-1:0] rx_ev,
    input wire [             2*128-1:0] rx_ev_hdr,
    input wire [              2*16-1:0] rx_ev_src_id,
    input wire [                   1:0] bresp_err,
    input wire [                   1:0] rresp_err,
    input wire [                   1:0] cpl_timeout,
    input wire [                   1:0] cpl_err,
    input wire [                   1:0] intx_valid,
    input wire [                   5:0] intx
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
  wire [   19:0] ecam_base;
  wire           commit_pending;
  wire [    1:0] commit;
  wire           quiesce_ob;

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
      .ecam_base        (ecam_base),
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
  // Outbound address decoders
  // ==========================================================================
  // Wired as in trv_obreq: new requests wait while a commit is pending, and
  // the block is quiet only when both decoders are empty.
  wire ar_busy;
  wire aw_busy;

  assign quiesce_ob = !ar_busy && !aw_busy;

  trv_obreq_decode #(
      .NUM_PORTS(2),
      .IS_READ  (1)
  ) u_ar_decode (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_all  (cfg_all),
      .ecam_base(ecam_base),
      .hold     (commit_pending),
      .in_valid (ar_valid),
      .in_ready (),
      .in_id    (ar_id),
      .in_addr  (ar_addr),
      .in_len   (ar_len),
      .in_size  (ar_size),
      .in_burst (ar_burst),
      .out_valid(),
      .out_ready(ar_cmd_ready),
      .out_cmd  (),
      .busy     (ar_busy)
  );

  trv_obreq_decode #(
      .NUM_PORTS(2),
      .IS_READ  (0)
  ) u_aw_decode (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_all  (cfg_all),
      .ecam_base(ecam_base),
      .hold     (commit_pending),
      .in_valid (aw_valid),
      .in_ready (),
      .in_id    (aw_id),
      .in_addr  (aw_addr),
      .in_len   (aw_len),
      .in_size  (aw_size),
      .in_burst (aw_burst),
      .out_valid(),
      .out_ready(aw_cmd_ready),
      .out_cmd  (),
      .busy     (aw_busy)
  );

  // ==========================================================================
  // Receive header decode
  // ==========================================================================
  localparam ROUTE_W = 1 + 1 + 3 + 3 + 1 + 2 + 1 + 3 + 1 + 1 + 1 + `TRV_EV_W;

  wire [  ROUTE_W-1:0] route;
  wire                 hdr_malformed;
  wire                 store;
  wire [          2:0] pkind;
  wire [          2:0] dest;
  wire                 peer_check;
  wire [          1:0] peer_port;
  wire                 np_desc;
  wire [          2:0] np_kind;
  wire                 intx_msg;
  wire                 msg_fatal;
  wire                 msg_nonfatal;
  wire [`TRV_EV_W-1:0] ev_mask;

  trv_tlrx_decode #(
      .NUM_PORTS(2),
      .PORT_ID  (0)
  ) u_rx_decode (
      .clk              (clk),
      .sop_start        (sop_start),
      .hdr_raw          (hdr_raw),
      .cfg_all          (cfg_all),
      .tag_pending      (tag_pending),
      .tag_gen          (tag_gen),
      .sop_pos_sel      (),
      .tlp_raw          (),
      .tlp_is_posted    (),
      .tlp_is_cpl       (),
      .tlp_hdr_malformed(hdr_malformed),
      .tlp_exp_last_beat(),
      .tlp_exp_last_dw  (),
      .tlp_pd_credits   (),
      .tlp_pos_sel      (),
      .tlp_lag          (),
      .tlp_nlines       (),
      .tlp_store        (store),
      .tlp_pkind        (pkind),
      .tlp_dest         (dest),
      .tlp_peer_check   (peer_check),
      .tlp_peer_port    (peer_port),
      .tlp_np_desc      (np_desc),
      .tlp_np_kind      (np_kind),
      .tlp_cpl_expected (),
      .tlp_cpl_store    (),
      .tlp_intx_msg     (intx_msg),
      .tlp_intx         (),
      .tlp_msg_fatal    (msg_fatal),
      .tlp_msg_nonfatal (msg_nonfatal),
      .tlp_ev_mask      (ev_mask),
      .tlp_addr         (),
      .tlp_len_field    (),
      .tlp_fbe          (),
      .tlp_lbe          (),
      .tlp_rid          (),
      .tlp_tag          (),
      .tlp_tc           (),
      .tlp_ro           (),
      .tlp_ido          (),
      .tlp_ns           (),
      .tlp_ep           (),
      .tlp_status       (),
      .tlp_bytecnt      (),
      .tlp_lowaddr      (),
      .tlp_has_data     ()
  );

  assign route = {
    hdr_malformed,
    store,
    pkind,
    dest,
    peer_check,
    peer_port,
    np_desc,
    np_kind,
    intx_msg,
    msg_fatal,
    msg_nonfatal,
    ev_mask
  };

  // ==========================================================================
  // Commit count
  // ==========================================================================
  // The active sets of every port in a cycle belong to one commit count.
  // The address decoders read the sets of both ports.
  reg  [3:0] commits_reg;
  wire [3:0] commits_next = commits_reg + {3'd0, (commit != 2'b00)};

  always @(posedge clk) begin
    if (!rst_n) begin
      commits_reg <= 4'd0;
    end else begin
      commits_reg <= commits_next;
    end
  end

  // ==========================================================================
  // Properties of the decoders
  // ==========================================================================
  // A request is decoded against one commit count, from its first stage to
  // the cycle it leaves the second.
  genvar d;
  generate
    for (d = 0; d < 2; d = d + 1) begin : g_decode
      wire       s1_load;
      wire       s1_advance;
      wire       s1_valid;
      wire       s2_valid;
      reg  [3:0] s1_count_reg;
      reg  [3:0] s2_count_reg;

      if (d == 0) begin : g_read
        assign s1_load    = u_ar_decode.s1_load;
        assign s1_advance = u_ar_decode.s1_advance;
        assign s1_valid   = u_ar_decode.s1_valid_reg;
        assign s2_valid   = u_ar_decode.s2_valid_reg;
      end else begin : g_write
        assign s1_load    = u_aw_decode.s1_load;
        assign s1_advance = u_aw_decode.s1_advance;
        assign s1_valid   = u_aw_decode.s1_valid_reg;
        assign s2_valid   = u_aw_decode.s2_valid_reg;
      end

      always @(posedge clk) begin
        if (s1_load) begin
          s1_count_reg <= commits_next;
        end
        if (s1_advance) begin
          s2_count_reg <= s1_count_reg;
        end
      end

      always @(posedge clk) begin
        if (rst_n && s1_valid) begin
          assert (s1_count_reg == commits_reg);
        end
        if (rst_n && s2_valid) begin
          assert (s2_count_reg == commits_reg);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Properties of the receive decode
  // ==========================================================================
  // The routing fields of a TLP are taken in its sop cycle and held to the
  // next sop, so a commit inside the TLP leaves them alone.
  reg [ROUTE_W-1:0] route_prev_reg;
  reg               sop_prev_reg;
  reg               decoded_reg = 1'b0;

  always @(posedge clk) begin
    route_prev_reg <= route;
    sop_prev_reg   <= sop_start;
    decoded_reg    <= decoded_reg || sop_start;
  end

  always @(posedge clk) begin
    if (decoded_reg && !sop_prev_reg) begin
      assert (route == route_prev_reg);
    end
  end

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

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      // A commit while a read request waits at the decoder
      cover ((commit != 2'b00) && ar_valid);

      // A read decoded under the sets of a later commit
      cover (u_ar_decode.s2_valid_reg && (commits_reg != 4'd0));

      // A commit inside a received TLP
      cover (decoded_reg && !sop_start && (commit[0] != 1'b0));
    end
  end

endmodule

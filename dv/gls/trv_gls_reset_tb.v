// ============================================================================
// trv_gls_reset_tb.v : netlist reset from X, control outputs
// ============================================================================

`timescale 1ns / 1ps
`include "trv_defs.vh"

module trv_gls_reset_tb;

  localparam PORTS = 4;
  localparam HALF_PERIOD = 1.176;
  localparam SIGNALS = 25;

  // Cycles with rst_n low, and cycles checked after it rises
  integer reset_cycles;
  integer after_cycles;

  reg clk;
  reg rst_n;

  // --------------------------------------------------------------------------
  // Inputs, held at 0
  // --------------------------------------------------------------------------
  reg  [                  PORTS-1:0] s_rx_valid = 0;
  reg  [                  PORTS-1:0] s_rx_sop = 0;
  reg  [                  PORTS-1:0] s_rx_eop = 0;
  reg  [      PORTS*`TRV_DATA_W-1:0] s_rx_data = 0;
  reg  [   PORTS*`TRV_LAST_DW_W-1:0] s_rx_last_dw = 0;
  reg  [                  PORTS-1:0] m_tx_ready = 0;
  reg  [   PORTS*`TRV_FC_HDR_W-1:0]  txfc_ph_limit = 0;
  reg  [  PORTS*`TRV_FC_DATA_W-1:0]  txfc_pd_limit = 0;
  reg  [   PORTS*`TRV_FC_HDR_W-1:0]  txfc_nph_limit = 0;
  reg  [  PORTS*`TRV_FC_DATA_W-1:0]  txfc_npd_limit = 0;
  reg  [   PORTS*`TRV_FC_HDR_W-1:0]  txfc_cplh_limit = 0;
  reg  [  PORTS*`TRV_FC_DATA_W-1:0]  txfc_cpld_limit = 0;
  reg  [                PORTS*6-1:0] txfc_inf = 0;
  reg  [                  PORTS-1:0] link_up = 0;
  reg  [            `TRV_S_ID_W-1:0] s_axi_id = 0;
  reg  [          `TRV_S_ADDR_W-1:0] s_axi_addr = 0;
  reg  [                        7:0] s_axi_len = 0;
  reg  [                        2:0] s_axi_size = 0;
  reg  [                        1:0] s_axi_burst = 0;
  reg  [                        3:0] s_axi_cache = 0;
  reg  [                        2:0] s_axi_prot = 0;
  reg                                in_low = 0;
  reg  [            `TRV_DATA_W-1:0] wide_data = 0;
  reg  [            `TRV_STRB_W-1:0] wide_strb = 0;
  reg  [            `TRV_M_ID_W-1:0] m_axi_id = 0;
  reg  [                        1:0] m_axi_resp = 0;
  reg  [        `TRV_APB_ADDR_W-1:0] apb_addr = 0;
  reg  [        `TRV_APB_DATA_W-1:0] apb_data = 0;
  reg  [                        3:0] apb_strb = 0;
  reg  [                        2:0] apb_prot = 0;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [                  PORTS-1:0] s_rx_ready;
  wire [                  PORTS-1:0] m_tx_valid;
  wire [                  PORTS-1:0] m_tx_sop;
  wire [                  PORTS-1:0] m_tx_eop;
  wire [      PORTS*`TRV_DATA_W-1:0] m_tx_data;
  wire [   PORTS*`TRV_LAST_DW_W-1:0] m_tx_last_dw;
  wire [                  PORTS-1:0] m_tx_nullify;
  wire [   PORTS*`TRV_FC_HDR_W-1:0]  rxfc_ph_inc;
  wire [  PORTS*`TRV_FC_DATA_W-1:0]  rxfc_pd_inc;
  wire [   PORTS*`TRV_FC_HDR_W-1:0]  rxfc_nph_inc;
  wire [  PORTS*`TRV_FC_DATA_W-1:0]  rxfc_npd_inc;
  wire [                  PORTS-1:0] link_disable;
  wire                               s_axi_awready;
  wire                               s_axi_wready;
  wire [            `TRV_S_ID_W-1:0] s_axi_bid;
  wire [                        1:0] s_axi_bresp;
  wire                               s_axi_bvalid;
  wire                               s_axi_arready;
  wire [            `TRV_S_ID_W-1:0] s_axi_rid;
  wire [            `TRV_DATA_W-1:0] s_axi_rdata;
  wire [                        1:0] s_axi_rresp;
  wire                               s_axi_rlast;
  wire                               s_axi_rvalid;
  wire [            `TRV_M_ID_W-1:0] m_axi0_awid;
  wire [          `TRV_M_ADDR_W-1:0] m_axi0_awaddr;
  wire [                        7:0] m_axi0_awlen;
  wire [                        2:0] m_axi0_awsize;
  wire [                        1:0] m_axi0_awburst;
  wire [                        3:0] m_axi0_awcache;
  wire [                        2:0] m_axi0_awprot;
  wire [          `TRV_M_USER_W-1:0] m_axi0_awuser;
  wire                               m_axi0_awvalid;
  wire [            `TRV_DATA_W-1:0] m_axi0_wdata;
  wire [            `TRV_STRB_W-1:0] m_axi0_wstrb;
  wire                               m_axi0_wlast;
  wire                               m_axi0_wvalid;
  wire                               m_axi0_bready;
  wire [            `TRV_M_ID_W-1:0] m_axi0_arid;
  wire [          `TRV_M_ADDR_W-1:0] m_axi0_araddr;
  wire [                        7:0] m_axi0_arlen;
  wire [                        2:0] m_axi0_arsize;
  wire [                        1:0] m_axi0_arburst;
  wire [                        3:0] m_axi0_arcache;
  wire [                        2:0] m_axi0_arprot;
  wire [          `TRV_M_USER_W-1:0] m_axi0_aruser;
  wire                               m_axi0_arvalid;
  wire                               m_axi0_rready;
  wire [            `TRV_M_ID_W-1:0] m_axi1_awid;
  wire [          `TRV_M_ADDR_W-1:0] m_axi1_awaddr;
  wire [                        7:0] m_axi1_awlen;
  wire [                        2:0] m_axi1_awsize;
  wire [                        1:0] m_axi1_awburst;
  wire [                        3:0] m_axi1_awcache;
  wire [                        2:0] m_axi1_awprot;
  wire [          `TRV_M_USER_W-1:0] m_axi1_awuser;
  wire                               m_axi1_awvalid;
  wire [            `TRV_DATA_W-1:0] m_axi1_wdata;
  wire [            `TRV_STRB_W-1:0] m_axi1_wstrb;
  wire                               m_axi1_wlast;
  wire                               m_axi1_wvalid;
  wire                               m_axi1_bready;
  wire [            `TRV_M_ID_W-1:0] m_axi1_arid;
  wire [          `TRV_M_ADDR_W-1:0] m_axi1_araddr;
  wire [                        7:0] m_axi1_arlen;
  wire [                        2:0] m_axi1_arsize;
  wire [                        1:0] m_axi1_arburst;
  wire [                        3:0] m_axi1_arcache;
  wire [                        2:0] m_axi1_arprot;
  wire [          `TRV_M_USER_W-1:0] m_axi1_aruser;
  wire                               m_axi1_arvalid;
  wire                               m_axi1_rready;
  wire                               s_apb_pready;
  wire [        `TRV_APB_DATA_W-1:0] s_apb_prdata;
  wire                               s_apb_pslverr;
  wire [                  PORTS-1:0] irq_err;
  wire [                PORTS*4-1:0] irq_intx;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  trv_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rx_valid     (s_rx_valid),
      .s_rx_ready     (s_rx_ready),
      .s_rx_sop       (s_rx_sop),
      .s_rx_eop       (s_rx_eop),
      .s_rx_data      (s_rx_data),
      .s_rx_last_dw   (s_rx_last_dw),
      .m_tx_valid     (m_tx_valid),
      .m_tx_ready     (m_tx_ready),
      .m_tx_sop       (m_tx_sop),
      .m_tx_eop       (m_tx_eop),
      .m_tx_data      (m_tx_data),
      .m_tx_last_dw   (m_tx_last_dw),
      .m_tx_nullify   (m_tx_nullify),
      .rxfc_ph_inc    (rxfc_ph_inc),
      .rxfc_pd_inc    (rxfc_pd_inc),
      .rxfc_nph_inc   (rxfc_nph_inc),
      .rxfc_npd_inc   (rxfc_npd_inc),
      .txfc_ph_limit  (txfc_ph_limit),
      .txfc_pd_limit  (txfc_pd_limit),
      .txfc_nph_limit (txfc_nph_limit),
      .txfc_npd_limit (txfc_npd_limit),
      .txfc_cplh_limit(txfc_cplh_limit),
      .txfc_cpld_limit(txfc_cpld_limit),
      .txfc_inf       (txfc_inf),
      .link_up        (link_up),
      .link_disable   (link_disable),
      .s_axi_awid     (s_axi_id),
      .s_axi_awaddr   (s_axi_addr),
      .s_axi_awlen    (s_axi_len),
      .s_axi_awsize   (s_axi_size),
      .s_axi_awburst  (s_axi_burst),
      .s_axi_awlock   (in_low),
      .s_axi_awcache  (s_axi_cache),
      .s_axi_awprot   (s_axi_prot),
      .s_axi_awvalid  (in_low),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (wide_data),
      .s_axi_wstrb    (wide_strb),
      .s_axi_wlast    (in_low),
      .s_axi_wvalid   (in_low),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (in_low),
      .s_axi_arid     (s_axi_id),
      .s_axi_araddr   (s_axi_addr),
      .s_axi_arlen    (s_axi_len),
      .s_axi_arsize   (s_axi_size),
      .s_axi_arburst  (s_axi_burst),
      .s_axi_arlock   (in_low),
      .s_axi_arcache  (s_axi_cache),
      .s_axi_arprot   (s_axi_prot),
      .s_axi_arvalid  (in_low),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (in_low),
      .m_axi0_awid    (m_axi0_awid),
      .m_axi0_awaddr  (m_axi0_awaddr),
      .m_axi0_awlen   (m_axi0_awlen),
      .m_axi0_awsize  (m_axi0_awsize),
      .m_axi0_awburst (m_axi0_awburst),
      .m_axi0_awcache (m_axi0_awcache),
      .m_axi0_awprot  (m_axi0_awprot),
      .m_axi0_awuser  (m_axi0_awuser),
      .m_axi0_awvalid (m_axi0_awvalid),
      .m_axi0_awready (in_low),
      .m_axi0_wdata   (m_axi0_wdata),
      .m_axi0_wstrb   (m_axi0_wstrb),
      .m_axi0_wlast   (m_axi0_wlast),
      .m_axi0_wvalid  (m_axi0_wvalid),
      .m_axi0_wready  (in_low),
      .m_axi0_bid     (m_axi_id),
      .m_axi0_bresp   (m_axi_resp),
      .m_axi0_bvalid  (in_low),
      .m_axi0_bready  (m_axi0_bready),
      .m_axi0_arid    (m_axi0_arid),
      .m_axi0_araddr  (m_axi0_araddr),
      .m_axi0_arlen   (m_axi0_arlen),
      .m_axi0_arsize  (m_axi0_arsize),
      .m_axi0_arburst (m_axi0_arburst),
      .m_axi0_arcache (m_axi0_arcache),
      .m_axi0_arprot  (m_axi0_arprot),
      .m_axi0_aruser  (m_axi0_aruser),
      .m_axi0_arvalid (m_axi0_arvalid),
      .m_axi0_arready (in_low),
      .m_axi0_rid     (m_axi_id),
      .m_axi0_rdata   (wide_data),
      .m_axi0_rresp   (m_axi_resp),
      .m_axi0_rlast   (in_low),
      .m_axi0_rvalid  (in_low),
      .m_axi0_rready  (m_axi0_rready),
      .m_axi1_awid    (m_axi1_awid),
      .m_axi1_awaddr  (m_axi1_awaddr),
      .m_axi1_awlen   (m_axi1_awlen),
      .m_axi1_awsize  (m_axi1_awsize),
      .m_axi1_awburst (m_axi1_awburst),
      .m_axi1_awcache (m_axi1_awcache),
      .m_axi1_awprot  (m_axi1_awprot),
      .m_axi1_awuser  (m_axi1_awuser),
      .m_axi1_awvalid (m_axi1_awvalid),
      .m_axi1_awready (in_low),
      .m_axi1_wdata   (m_axi1_wdata),
      .m_axi1_wstrb   (m_axi1_wstrb),
      .m_axi1_wlast   (m_axi1_wlast),
      .m_axi1_wvalid  (m_axi1_wvalid),
      .m_axi1_wready  (in_low),
      .m_axi1_bid     (m_axi_id),
      .m_axi1_bresp   (m_axi_resp),
      .m_axi1_bvalid  (in_low),
      .m_axi1_bready  (m_axi1_bready),
      .m_axi1_arid    (m_axi1_arid),
      .m_axi1_araddr  (m_axi1_araddr),
      .m_axi1_arlen   (m_axi1_arlen),
      .m_axi1_arsize  (m_axi1_arsize),
      .m_axi1_arburst (m_axi1_arburst),
      .m_axi1_arcache (m_axi1_arcache),
      .m_axi1_arprot  (m_axi1_arprot),
      .m_axi1_aruser  (m_axi1_aruser),
      .m_axi1_arvalid (m_axi1_arvalid),
      .m_axi1_arready (in_low),
      .m_axi1_rid     (m_axi_id),
      .m_axi1_rdata   (wide_data),
      .m_axi1_rresp   (m_axi_resp),
      .m_axi1_rlast   (in_low),
      .m_axi1_rvalid  (in_low),
      .m_axi1_rready  (m_axi1_rready),
      .s_apb_psel     (in_low),
      .s_apb_penable  (in_low),
      .s_apb_pwrite   (in_low),
      .s_apb_paddr    (apb_addr),
      .s_apb_pwdata   (apb_data),
      .s_apb_pstrb    (apb_strb),
      .s_apb_pprot    (apb_prot),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq_err        (irq_err),
      .irq_intx       (irq_intx)
  );

  // --------------------------------------------------------------------------
  // Control outputs and their values in reset
  // --------------------------------------------------------------------------
  reg     [     8*16-1:0] names    [0:SIGNALS-1];
  reg     [         63:0] values   [0:SIGNALS-1];
  reg     [         63:0] in_reset [0:SIGNALS-1];
  reg     [SIGNALS-1:0]   failed;
  integer                 errors;
  integer                 cycle;
  integer                 index;

  always @(*) begin
    values[0]  = s_rx_ready;
    values[1]  = m_tx_valid;
    values[2]  = rxfc_ph_inc;
    values[3]  = rxfc_pd_inc;
    values[4]  = rxfc_nph_inc;
    values[5]  = rxfc_npd_inc;
    values[6]  = link_disable;
    values[7]  = s_axi_awready;
    values[8]  = s_axi_wready;
    values[9]  = s_axi_bvalid;
    values[10] = s_axi_arready;
    values[11] = s_axi_rvalid;
    values[12] = m_axi0_awvalid;
    values[13] = m_axi0_wvalid;
    values[14] = m_axi0_bready;
    values[15] = m_axi0_arvalid;
    values[16] = m_axi0_rready;
    values[17] = m_axi1_awvalid;
    values[18] = m_axi1_wvalid;
    values[19] = m_axi1_bready;
    values[20] = m_axi1_arvalid;
    values[21] = m_axi1_rready;
    values[22] = s_apb_pready;
    values[23] = irq_err;
    values[24] = irq_intx;
  end

  initial begin
    names[0]  = "s_rx_ready";
    names[1]  = "m_tx_valid";
    names[2]  = "rxfc_ph_inc";
    names[3]  = "rxfc_pd_inc";
    names[4]  = "rxfc_nph_inc";
    names[5]  = "rxfc_npd_inc";
    names[6]  = "link_disable";
    names[7]  = "s_axi_awready";
    names[8]  = "s_axi_wready";
    names[9]  = "s_axi_bvalid";
    names[10] = "s_axi_arready";
    names[11] = "s_axi_rvalid";
    names[12] = "m_axi0_awvalid";
    names[13] = "m_axi0_wvalid";
    names[14] = "m_axi0_bready";
    names[15] = "m_axi0_arvalid";
    names[16] = "m_axi0_rready";
    names[17] = "m_axi1_awvalid";
    names[18] = "m_axi1_wvalid";
    names[19] = "m_axi1_bready";
    names[20] = "m_axi1_arvalid";
    names[21] = "m_axi1_rready";
    names[22] = "s_apb_pready";
    names[23] = "irq_err";
    names[24] = "irq_intx";
    for (index = 0; index < SIGNALS; index = index + 1) begin
      in_reset[index] = 64'd0;
    end
    in_reset[6] = {PORTS{1'b1}};
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Each output is reported once, at its first wrong cycle.
  task check_outputs;
    input in_reset_phase;
    begin
      for (index = 0; index < SIGNALS; index = index + 1) begin
        if (!failed[index] && ^values[index] === 1'bx) begin
          failed[index] = 1'b1;
          errors = errors + 1;
          $display("gls-reset: %0s cycle %0d: %0s = %h is not known", in_reset_phase ? "in reset" :
                   "after reset", cycle, names[index], values[index]);
        end else if (!failed[index] && in_reset_phase && values[index] !== in_reset[index]) begin
          failed[index] = 1'b1;
          errors = errors + 1;
          $display("gls-reset: in reset cycle %0d: %0s = %h, expected %h", cycle, names[index],
                   values[index], in_reset[index]);
        end else if (!failed[index] && !in_reset_phase && index == 6 &&
                     values[index] !== in_reset[index]) begin
          failed[index] = 1'b1;
          errors = errors + 1;
          $display("gls-reset: after reset cycle %0d: link_disable = %h with LINK_CTRL.EN clear",
                   cycle, values[index]);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Synchronous reset sets nothing before the first rising edge, so checks in
  // reset start at the falling edge after it.
  initial begin
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("AFTER_CYCLES=%d", after_cycles)) after_cycles = 200;
    failed = 0;
    errors = 0;
    rst_n  = 1'b0;

    for (cycle = 0; cycle < reset_cycles; cycle = cycle + 1) begin
      @(posedge clk);
      @(negedge clk);
      check_outputs(1'b1);
    end

    // The first check after reset falls between the rise of rst_n and the
    // next clock edge.
    rst_n = 1'b1;
    for (cycle = 0; cycle < after_cycles; cycle = cycle + 1) begin
      if (cycle == 0) #(HALF_PERIOD / 2);
      else @(negedge clk);
      check_outputs(1'b0);
    end

    if (errors == 0) begin
      $display("gls-reset: PASSED, %0d control outputs known and at their reset values over %0d cycles in reset and %0d after",
               SIGNALS, reset_cycles, after_cycles);
    end else begin
      $display("gls-reset: FAILED, %0d of %0d control outputs wrong", errors, SIGNALS);
    end
    $finish;
  end

endmodule

// ============================================================================
// trv_tb_top.sv : top-level testbench
// ============================================================================

`timescale 1ps / 1ps
`include "trv_defs.vh"

module trv_tb_top;
  import trv_tb_pkg::*;

  localparam int HALF_PERIOD = 1176;

  logic clk;
  logic rst_n;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  int budget;
  string test_name;

  always @(posedge clk) begin
    trv_tb_pkg::cycle <= trv_tb_pkg::cycle + 1;
    if (budget > 0 && trv_tb_pkg::cycle > longint'(budget)) begin
      tb_error($sformatf("watchdog: test ran past its budget of %0d cycles", budget));
      finish_test();
    end
  end

  // A test holds the block in reset in mid-run through reset_request
  always @(posedge reset_request) rst_n <= 1'b0;
  always @(negedge reset_request) rst_n <= 1'b1;

  // --------------------------------------------------------------------------
  // Interfaces
  // --------------------------------------------------------------------------
  trv_dll_if dll_if[PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  trv_mem_if mem_if[MASTERS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  trv_cpu_if cpu_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  trv_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  virtual trv_dll_if dll_vif[PORTS];
  virtual trv_mem_if mem_vif[MASTERS];

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic [PORTS-1:0]                      s_rx_valid;
  logic [PORTS-1:0]                      s_rx_ready;
  logic [PORTS-1:0]                      s_rx_sop;
  logic [PORTS-1:0]                      s_rx_eop;
  logic [PORTS*`TRV_DATA_W-1:0]          s_rx_data;
  logic [PORTS*`TRV_LAST_DW_W-1:0]       s_rx_last_dw;
  logic [PORTS-1:0]                      m_tx_valid;
  logic [PORTS-1:0]                      m_tx_ready;
  logic [PORTS-1:0]                      m_tx_sop;
  logic [PORTS-1:0]                      m_tx_eop;
  logic [PORTS*`TRV_DATA_W-1:0]          m_tx_data;
  logic [PORTS*`TRV_LAST_DW_W-1:0]       m_tx_last_dw;
  logic [PORTS-1:0]                      m_tx_nullify;
  logic [PORTS*`TRV_FC_HDR_W-1:0]        rxfc_ph_inc;
  logic [PORTS*`TRV_FC_DATA_W-1:0]       rxfc_pd_inc;
  logic [PORTS*`TRV_FC_HDR_W-1:0]        rxfc_nph_inc;
  logic [PORTS*`TRV_FC_DATA_W-1:0]       rxfc_npd_inc;
  logic [PORTS*`TRV_FC_HDR_W-1:0]        txfc_ph_limit;
  logic [PORTS*`TRV_FC_DATA_W-1:0]       txfc_pd_limit;
  logic [PORTS*`TRV_FC_HDR_W-1:0]        txfc_nph_limit;
  logic [PORTS*`TRV_FC_DATA_W-1:0]       txfc_npd_limit;
  logic [PORTS*`TRV_FC_HDR_W-1:0]        txfc_cplh_limit;
  logic [PORTS*`TRV_FC_DATA_W-1:0]       txfc_cpld_limit;
  logic [PORTS*6-1:0]                    txfc_inf;
  logic [PORTS-1:0]                      link_up;
  logic [PORTS-1:0]                      link_disable;
  logic [PORTS-1:0]                      irq_err;
  logic [PORTS*4-1:0]                    irq_intx;

  for (genvar p = 0; p < PORTS; p++) begin : gen_port
    assign s_rx_valid[p]                                  = dll_if[p].rx_valid;
    assign s_rx_sop[p]                                    = dll_if[p].rx_sop;
    assign s_rx_eop[p]                                    = dll_if[p].rx_eop;
    assign s_rx_data[p*`TRV_DATA_W+:`TRV_DATA_W]          = dll_if[p].rx_data;
    assign s_rx_last_dw[p*`TRV_LAST_DW_W+:`TRV_LAST_DW_W] = dll_if[p].rx_last_dw;
    assign dll_if[p].rx_ready                             = s_rx_ready[p];

    assign dll_if[p].tx_valid                             = m_tx_valid[p];
    assign dll_if[p].tx_sop                               = m_tx_sop[p];
    assign dll_if[p].tx_eop                               = m_tx_eop[p];
    assign dll_if[p].tx_data                              = m_tx_data[p*`TRV_DATA_W+:`TRV_DATA_W];
    assign dll_if[p].tx_last_dw = m_tx_last_dw[p*`TRV_LAST_DW_W+:`TRV_LAST_DW_W];
    assign dll_if[p].tx_nullify                           = m_tx_nullify[p];
    assign m_tx_ready[p]                                  = dll_if[p].tx_ready;

    assign dll_if[p].rxfc_ph_inc  = rxfc_ph_inc[p*`TRV_FC_HDR_W+:`TRV_FC_HDR_W];
    assign dll_if[p].rxfc_pd_inc  = rxfc_pd_inc[p*`TRV_FC_DATA_W+:`TRV_FC_DATA_W];
    assign dll_if[p].rxfc_nph_inc = rxfc_nph_inc[p*`TRV_FC_HDR_W+:`TRV_FC_HDR_W];
    assign dll_if[p].rxfc_npd_inc = rxfc_npd_inc[p*`TRV_FC_DATA_W+:`TRV_FC_DATA_W];

    assign txfc_ph_limit[p*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]     = dll_if[p].txfc_ph_limit;
    assign txfc_pd_limit[p*`TRV_FC_DATA_W+:`TRV_FC_DATA_W]   = dll_if[p].txfc_pd_limit;
    assign txfc_nph_limit[p*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]    = dll_if[p].txfc_nph_limit;
    assign txfc_npd_limit[p*`TRV_FC_DATA_W+:`TRV_FC_DATA_W]  = dll_if[p].txfc_npd_limit;
    assign txfc_cplh_limit[p*`TRV_FC_HDR_W+:`TRV_FC_HDR_W]   = dll_if[p].txfc_cplh_limit;
    assign txfc_cpld_limit[p*`TRV_FC_DATA_W+:`TRV_FC_DATA_W] = dll_if[p].txfc_cpld_limit;
    assign txfc_inf[p*6+:6]                                  = dll_if[p].txfc_inf;

    assign link_up[p]             = dll_if[p].link_up;
    assign dll_if[p].link_disable = link_disable[p];
    assign dll_if[p].irq_err      = irq_err[p];
    assign dll_if[p].irq_intx     = irq_intx[4*p+:4];

    initial dll_vif[p] = dll_if[p];
  end

  for (genvar m = 0; m < MASTERS; m++) begin : gen_master
    initial mem_vif[m] = mem_if[m];
  end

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
      .s_axi_awid     (cpu_if.awid),
      .s_axi_awaddr   (cpu_if.awaddr),
      .s_axi_awlen    (cpu_if.awlen),
      .s_axi_awsize   (cpu_if.awsize),
      .s_axi_awburst  (cpu_if.awburst),
      .s_axi_awlock   (cpu_if.awlock),
      .s_axi_awcache  (cpu_if.awcache),
      .s_axi_awprot   (cpu_if.awprot),
      .s_axi_awvalid  (cpu_if.awvalid),
      .s_axi_awready  (cpu_if.awready),
      .s_axi_wdata    (cpu_if.wdata),
      .s_axi_wstrb    (cpu_if.wstrb),
      .s_axi_wlast    (cpu_if.wlast),
      .s_axi_wvalid   (cpu_if.wvalid),
      .s_axi_wready   (cpu_if.wready),
      .s_axi_bid      (cpu_if.bid),
      .s_axi_bresp    (cpu_if.bresp),
      .s_axi_bvalid   (cpu_if.bvalid),
      .s_axi_bready   (cpu_if.bready),
      .s_axi_arid     (cpu_if.arid),
      .s_axi_araddr   (cpu_if.araddr),
      .s_axi_arlen    (cpu_if.arlen),
      .s_axi_arsize   (cpu_if.arsize),
      .s_axi_arburst  (cpu_if.arburst),
      .s_axi_arlock   (cpu_if.arlock),
      .s_axi_arcache  (cpu_if.arcache),
      .s_axi_arprot   (cpu_if.arprot),
      .s_axi_arvalid  (cpu_if.arvalid),
      .s_axi_arready  (cpu_if.arready),
      .s_axi_rid      (cpu_if.rid),
      .s_axi_rdata    (cpu_if.rdata),
      .s_axi_rresp    (cpu_if.rresp),
      .s_axi_rlast    (cpu_if.rlast),
      .s_axi_rvalid   (cpu_if.rvalid),
      .s_axi_rready   (cpu_if.rready),
      .m_axi0_awid    (mem_if[0].awid),
      .m_axi0_awaddr  (mem_if[0].awaddr),
      .m_axi0_awlen   (mem_if[0].awlen),
      .m_axi0_awsize  (mem_if[0].awsize),
      .m_axi0_awburst (mem_if[0].awburst),
      .m_axi0_awcache (mem_if[0].awcache),
      .m_axi0_awprot  (mem_if[0].awprot),
      .m_axi0_awuser  (mem_if[0].awuser),
      .m_axi0_awvalid (mem_if[0].awvalid),
      .m_axi0_awready (mem_if[0].awready),
      .m_axi0_wdata   (mem_if[0].wdata),
      .m_axi0_wstrb   (mem_if[0].wstrb),
      .m_axi0_wlast   (mem_if[0].wlast),
      .m_axi0_wvalid  (mem_if[0].wvalid),
      .m_axi0_wready  (mem_if[0].wready),
      .m_axi0_bid     (mem_if[0].bid),
      .m_axi0_bresp   (mem_if[0].bresp),
      .m_axi0_bvalid  (mem_if[0].bvalid),
      .m_axi0_bready  (mem_if[0].bready),
      .m_axi0_arid    (mem_if[0].arid),
      .m_axi0_araddr  (mem_if[0].araddr),
      .m_axi0_arlen   (mem_if[0].arlen),
      .m_axi0_arsize  (mem_if[0].arsize),
      .m_axi0_arburst (mem_if[0].arburst),
      .m_axi0_arcache (mem_if[0].arcache),
      .m_axi0_arprot  (mem_if[0].arprot),
      .m_axi0_aruser  (mem_if[0].aruser),
      .m_axi0_arvalid (mem_if[0].arvalid),
      .m_axi0_arready (mem_if[0].arready),
      .m_axi0_rid     (mem_if[0].rid),
      .m_axi0_rdata   (mem_if[0].rdata),
      .m_axi0_rresp   (mem_if[0].rresp),
      .m_axi0_rlast   (mem_if[0].rlast),
      .m_axi0_rvalid  (mem_if[0].rvalid),
      .m_axi0_rready  (mem_if[0].rready),
      .m_axi1_awid    (mem_if[1].awid),
      .m_axi1_awaddr  (mem_if[1].awaddr),
      .m_axi1_awlen   (mem_if[1].awlen),
      .m_axi1_awsize  (mem_if[1].awsize),
      .m_axi1_awburst (mem_if[1].awburst),
      .m_axi1_awcache (mem_if[1].awcache),
      .m_axi1_awprot  (mem_if[1].awprot),
      .m_axi1_awuser  (mem_if[1].awuser),
      .m_axi1_awvalid (mem_if[1].awvalid),
      .m_axi1_awready (mem_if[1].awready),
      .m_axi1_wdata   (mem_if[1].wdata),
      .m_axi1_wstrb   (mem_if[1].wstrb),
      .m_axi1_wlast   (mem_if[1].wlast),
      .m_axi1_wvalid  (mem_if[1].wvalid),
      .m_axi1_wready  (mem_if[1].wready),
      .m_axi1_bid     (mem_if[1].bid),
      .m_axi1_bresp   (mem_if[1].bresp),
      .m_axi1_bvalid  (mem_if[1].bvalid),
      .m_axi1_bready  (mem_if[1].bready),
      .m_axi1_arid    (mem_if[1].arid),
      .m_axi1_araddr  (mem_if[1].araddr),
      .m_axi1_arlen   (mem_if[1].arlen),
      .m_axi1_arsize  (mem_if[1].arsize),
      .m_axi1_arburst (mem_if[1].arburst),
      .m_axi1_arcache (mem_if[1].arcache),
      .m_axi1_arprot  (mem_if[1].arprot),
      .m_axi1_aruser  (mem_if[1].aruser),
      .m_axi1_arvalid (mem_if[1].arvalid),
      .m_axi1_arready (mem_if[1].arready),
      .m_axi1_rid     (mem_if[1].rid),
      .m_axi1_rdata   (mem_if[1].rdata),
      .m_axi1_rresp   (mem_if[1].rresp),
      .m_axi1_rlast   (mem_if[1].rlast),
      .m_axi1_rvalid  (mem_if[1].rvalid),
      .m_axi1_rready  (mem_if[1].rready),
      .s_apb_psel     (apb_if.psel),
      .s_apb_penable  (apb_if.penable),
      .s_apb_pwrite   (apb_if.pwrite),
      .s_apb_paddr    (apb_if.paddr),
      .s_apb_pwdata   (apb_if.pwdata),
      .s_apb_pstrb    (apb_if.pstrb),
      .s_apb_pprot    (apb_if.pprot),
      .s_apb_pready   (apb_if.pready),
      .s_apb_prdata   (apb_if.prdata),
      .s_apb_pslverr  (apb_if.pslverr),
      .irq_err        (irq_err),
      .irq_intx       (irq_intx)
  );

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  trv_env   env;
  trv_tests tests;

  task automatic finish_test();
    if (error_count == 0 && check_count == 0) tb_error("the test made no check");
    if (error_count == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %s (%0d errors, %0d checks)", test_name, first_error, error_count,
               check_count);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bringup";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    budget = trv_tests::budget_of(test_name);
    rst_n = 1'b0;

    // Interface handles are set by the generate blocks at time zero
    #1;
    env = new(dll_vif, mem_vif, cpu_if, apb_if);
    tests = new(env);
    env.start();
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    tests.run(test_name);
    finish_test();
  end
endmodule

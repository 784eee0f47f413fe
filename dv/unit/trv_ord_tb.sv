// ============================================================================
// trv_ord_tb.sv : self-checking unit testbench for trv_ord
// ============================================================================

`include "trv_defs.vh"

// Scoreboard state is updated in place inside clocked processes and mixes
// int arithmetic with bus fields, so these rules are off for this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

module trv_ord_tb;

  localparam int P = 4;
  localparam int IBD_W = `TRV_IBD_W;
  localparam int DATA_W = `TRV_DATA_W;
  localparam int SEED = 20261220;
  localparam int TX_TLPS = 400;
  localparam int RX_TLPS = 600;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic [      P*`TRV_CFG_W-1:0] cfg_all = '0;

  logic [                 P-1:0] ibd_valid = '0;
  logic [                 P-1:0] ibd_ready;
  logic [           P*IBD_W-1:0] ibd = '0;
  logic [                 P-1:0] wr0_valid;
  logic [                 P-1:0] wr0_ready = '0;
  logic [           P*IBD_W-1:0] wr0_desc;
  logic [                 P-1:0] wr1_valid;
  logic [                 P-1:0] wr1_ready = '0;
  logic [           P*IBD_W-1:0] wr1_desc;
  logic                          wc0_valid = 1'b0;
  logic [                   1:0] wc0_port = '0;
  logic [      `TRV_EPOCH_W-1:0] wc0_epoch = '0;
  logic [     `TRV_STREAM_W-1:0] wc0_stream = '0;
  logic                          wc1_valid = 1'b0;
  logic [                   1:0] wc1_port = '0;
  logic [      `TRV_EPOCH_W-1:0] wc1_epoch = '0;
  logic [     `TRV_STREAM_W-1:0] wc1_stream = '0;
  logic [                 P-1:0] np_valid;
  logic [                 P-1:0] np_ready = '0;
  logic [           P*IBD_W-1:0] np_desc;
  logic [                 P-1:0] ret_nph;
  logic [               P*6-1:0] ret_npd;
  logic                          rel_valid;
  logic                          rel_ready = 1'b0;
  logic [                   1:0] rel_port;
  logic [             IBD_W-1:0] rel_desc;
  logic [                 P-1:0] intx_valid;
  logic [               P*3-1:0] intx;
  logic [                 P-1:0] pb_peer_rd_en;
  logic [  P*`TRV_PB_LINE_W-1:0] pb_peer_rd_line;
  logic [                 P-1:0] pb_peer_rd_grant;
  logic [  P*`TRV_PB_LINE_W-1:0] pb_peer_rd_next;
  logic [          P*DATA_W-1:0] pb_rd_data = '0;
  logic [                 P-1:0] pc_free_valid;
  logic [  P*`TRV_PB_LINE_W-1:0] pc_free_head;
  logic [  P*`TRV_PB_LINE_W-1:0] pc_free_tail;
  logic [P*`TRV_PB_NLINES_W-1:0] pc_free_nlines;
  logic [               P*6-1:0] pc_free_pd;
  logic                          txr_valid = 1'b0;
  logic                          txr_ready;
  logic [                   1:0] txr_port = '0;
  logic                          txr_np = 1'b0;
  logic                          txr_sop = 1'b0;
  logic                          txr_eop = 1'b0;
  logic [            DATA_W-1:0] txr_data = '0;
  logic [    `TRV_LAST_DW_W-1:0] txr_last_dw = '0;
  logic [                 P-1:0] txc_valid = '0;
  logic [                 P-1:0] txc_ready;
  logic [                 P-1:0] txc_sop = '0;
  logic [                 P-1:0] txc_eop = '0;
  logic [          P*DATA_W-1:0] txc_data = '0;
  logic [  P*`TRV_LAST_DW_W-1:0] txc_last_dw = '0;
  logic [                 P-1:0] txc_ro = '0;
  logic [               P*3-1:0] tx_head_valid;
  logic [               P*6-1:0] tx_need_pd;
  logic [               P*6-1:0] tx_need_npd;
  logic [               P*6-1:0] tx_need_cpld;
  logic [                 P-1:0] tx_ok_p = '0;
  logic [                 P-1:0] tx_ok_np = '0;
  logic [                 P-1:0] tx_ok_cpl = '0;
  logic [                 P-1:0] tx_consume_valid;
  logic [               P*2-1:0] tx_consume_class;
  logic [               P*6-1:0] tx_consume_data;
  logic [                 P-1:0] m_tx_valid;
  logic [                 P-1:0] m_tx_ready = '0;
  logic [                 P-1:0] m_tx_sop;
  logic [                 P-1:0] m_tx_eop;
  logic [          P*DATA_W-1:0] m_tx_data;
  logic [  P*`TRV_LAST_DW_W-1:0] m_tx_last_dw;
  logic [                 P-1:0] m_tx_nullify;
  logic [                 P-1:0] port_running = '0;
  logic [                 P-1:0] tx_stop = '0;
  logic [                 P-1:0] flush = '0;
  logic [                 P-1:0] idle;

  always #1 clk = ~clk;

  trv_ord #(
      .NUM_PORTS(P)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_all         (cfg_all),
      .ibd_valid       (ibd_valid),
      .ibd_ready       (ibd_ready),
      .ibd             (ibd),
      .wr0_valid       (wr0_valid),
      .wr0_ready       (wr0_ready),
      .wr0_desc        (wr0_desc),
      .wr1_valid       (wr1_valid),
      .wr1_ready       (wr1_ready),
      .wr1_desc        (wr1_desc),
      .wc0_valid       (wc0_valid),
      .wc0_port        (wc0_port),
      .wc0_epoch       (wc0_epoch),
      .wc0_stream      (wc0_stream),
      .wc1_valid       (wc1_valid),
      .wc1_port        (wc1_port),
      .wc1_epoch       (wc1_epoch),
      .wc1_stream      (wc1_stream),
      .np_valid        (np_valid),
      .np_ready        (np_ready),
      .np_desc         (np_desc),
      .ret_nph         (ret_nph),
      .ret_npd         (ret_npd),
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel_port        (rel_port),
      .rel_desc        (rel_desc),
      .intx_valid      (intx_valid),
      .intx            (intx),
      .pb_peer_rd_en   (pb_peer_rd_en),
      .pb_peer_rd_line (pb_peer_rd_line),
      .pb_peer_rd_grant(pb_peer_rd_grant),
      .pb_peer_rd_next (pb_peer_rd_next),
      .pb_rd_data      (pb_rd_data),
      .pc_free_valid   (pc_free_valid),
      .pc_free_head    (pc_free_head),
      .pc_free_tail    (pc_free_tail),
      .pc_free_nlines  (pc_free_nlines),
      .pc_free_pd      (pc_free_pd),
      .txr_valid       (txr_valid),
      .txr_ready       (txr_ready),
      .txr_port        (txr_port),
      .txr_np          (txr_np),
      .txr_sop         (txr_sop),
      .txr_eop         (txr_eop),
      .txr_data        (txr_data),
      .txr_last_dw     (txr_last_dw),
      .txc_valid       (txc_valid),
      .txc_ready       (txc_ready),
      .txc_sop         (txc_sop),
      .txc_eop         (txc_eop),
      .txc_data        (txc_data),
      .txc_last_dw     (txc_last_dw),
      .txc_ro          (txc_ro),
      .tx_head_valid   (tx_head_valid),
      .tx_need_pd      (tx_need_pd),
      .tx_need_npd     (tx_need_npd),
      .tx_need_cpld    (tx_need_cpld),
      .tx_ok_p         (tx_ok_p),
      .tx_ok_np        (tx_ok_np),
      .tx_ok_cpl       (tx_ok_cpl),
      .tx_consume_valid(tx_consume_valid),
      .tx_consume_class(tx_consume_class),
      .tx_consume_data (tx_consume_data),
      .m_tx_valid      (m_tx_valid),
      .m_tx_ready      (m_tx_ready),
      .m_tx_sop        (m_tx_sop),
      .m_tx_eop        (m_tx_eop),
      .m_tx_data       (m_tx_data),
      .m_tx_last_dw    (m_tx_last_dw),
      .m_tx_nullify    (m_tx_nullify),
      .port_running    (port_running),
      .tx_stop         (tx_stop),
      .flush           (flush),
      .idle            (idle)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  class tlp_c;
    int unsigned dw            [$];
    int          cls;
    int          source;
    int          posted_before;
    bit          ro;
  endclass

  // Transmit side, per port: waiting per source, started in consume order
  localparam int SRC_TXR = P;
  localparam int SRC_TXC = P + 1;
  localparam int SRC_NP = P + 2;
  localparam int SOURCES = P + 3;

  tlp_c expect_q           [P] [SOURCES] [$];
  int   started_q          [P] [      $];
  int   txr_posted_in      [P];
  int   txr_posted_out     [P];
  int   errors = 0;
  int   tx_checked = 0;
  int   rx_checked_port    [P];
  int   rx_checked_rel = 0;
  int   rx_checked_free    [P];
  int   cycle = 0;
  int   rx_checked = 0;
  int   np_drops_seen = 0;
  int   np_drop_npd[P];
  int   pulled = -1;
  int   pulled_peer_drops = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int credits_of(int unsigned dw0);
    int len;
    len = dw0 & 32'h3ff;
    if (len == 0) len = 1024;
    return ((dw0 >> 30) & 1) ? (len + 3) / 4 : 0;
  endfunction

  function automatic int class_of(int unsigned dw0);
    int fmt_type;
    fmt_type = (dw0 >> 24) & 8'hff;
    if ((fmt_type & 8'h1f) == 5'b01010) return `TRV_CLASS_CPL;
    if (fmt_type == 8'h40 || fmt_type == 8'h60) return `TRV_CLASS_P;
    return `TRV_CLASS_NP;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Transmit stimulus: txr
  // ==========================================================================
  tlp_c txr_list[$];
  tlp_c txr_cur;
  int txr_beat;
  bit txr_busy = 0;
  bit abort = 0;
  bit txr_run_at_sop = 0;
  int txr_made = 0;
  int txr_limit = TX_TLPS;

  function automatic tlp_c make_request(int port, bit np);
    tlp_c t = new();
    int   len;
    t.source = SRC_TXR;
    if (np) begin
      // MRd 3 DW, or CfgWr with one DW of data
      if ($urandom_range(0, 3) == 0) begin
        t.cls = `TRV_CLASS_NP;
        t.dw.push_back({3'b010, 5'b00100, 14'd0, 10'd1});
        t.dw.push_back({16'h0000 | (port << 3), 8'($urandom), 8'h0f});
        t.dw.push_back($urandom);
        t.dw.push_back($urandom);
      end else begin
        len   = $urandom_range(1, 128);
        t.cls = `TRV_CLASS_NP;
        t.dw.push_back({3'b000, 5'b00000, 14'd0, 10'(len)});
        t.dw.push_back({16'h0000 | (port << 3), 8'($urandom), 8'hff});
        t.dw.push_back($urandom & 32'hffff_fffc);
      end
      t.source = SRC_NP;
    end else begin
      len   = $urandom_range(1, 128);
      t.cls = `TRV_CLASS_P;
      t.dw.push_back({3'b010, 5'b00000, 14'd0, 10'(len)});
      t.dw.push_back({16'h0000 | (port << 3), 8'd0, 8'hff});
      t.dw.push_back($urandom & 32'hffff_fffc);
      for (int i = 0; i < len; i++) t.dw.push_back($urandom);
    end
    return t;
  endfunction

  task automatic load_beat(input tlp_c t, input int beat, output logic [DATA_W-1:0] data,
                           output logic sop, output logic eop, output logic [3:0] last_dw);
    int beats;
    beats = (t.dw.size() + 15) / 16;
    data  = '0;
    for (int i = 0; i < 16; i++) begin
      if (beat * 16 + i < t.dw.size()) data[i*32+:32] = t.dw[beat*16+i];
    end
    sop = (beat == 0);
    eop = (beat == beats - 1);
    last_dw = eop ? 4'((t.dw.size() - 1) % 16) : 4'hf;
  endtask

  bit tx_traffic_on = 0;
  int txr_port_pick;

  always @(posedge clk) begin
    logic [DATA_W-1:0] data;
    logic sop, eop;
    logic [3:0] ldw;
    if (abort) txr_busy = 0;
    if (rst_n && txr_valid && txr_ready) begin
      if (txr_sop) txr_run_at_sop = port_running[txr_port];
      if (txr_eop) begin
        if (port_running[txr_port] && (txr_sop || txr_run_at_sop)) begin
          txr_cur.posted_before = txr_posted_in[txr_port];
          if (txr_cur.cls == `TRV_CLASS_P) txr_posted_in[txr_port]++;
          expect_q[txr_port][txr_cur.source].push_back(txr_cur);
        end
        txr_busy = 0;
      end else begin
        txr_beat++;
      end
    end
    if (!txr_busy && tx_traffic_on && txr_made < txr_limit && $urandom_range(0, 2) != 0) begin
      txr_port_pick = $urandom_range(0, P - 1);
      txr_cur = make_request(txr_port_pick, $urandom_range(0, 2) == 0);
      txr_made++;
      txr_busy = 1;
      txr_beat = 0;
      txr_port <= 2'(txr_port_pick);
      txr_np   <= (txr_cur.cls == `TRV_CLASS_NP);
    end
    if (txr_busy) begin
      load_beat(txr_cur, txr_beat, data, sop, eop, ldw);
      txr_valid   <= 1'b1;
      txr_data    <= data;
      txr_sop     <= sop;
      txr_eop     <= eop;
      txr_last_dw <= ldw;
    end else begin
      txr_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Transmit stimulus: txc per port
  // ==========================================================================
  tlp_c txc_cur[P];
  int txc_beat[P];
  bit txc_busy[P];
  bit txc_run_at_sop[P];
  int txc_made[P];

  function automatic tlp_c make_completion(int port);
    tlp_c t = new();
    int   len;
    len = $urandom_range(1, 128);
    t.cls = `TRV_CLASS_CPL;
    t.source = SRC_TXC;
    t.ro = ($urandom_range(0, 3) == 0);
    t.dw.push_back({3'b010, 5'b01010, 14'd0, 10'(len)});
    t.dw.push_back({16'h0000 | (port << 3), 3'b000, 1'b0, 12'(len * 4)});
    t.dw.push_back({16'h0100, 8'($urandom), 8'h00});
    for (int i = 0; i < len; i++) t.dw.push_back($urandom);
    return t;
  endfunction

  for (genvar gp = 0; gp < P; gp++) begin : g_txc
    always @(posedge clk) begin
      logic [DATA_W-1:0] data;
      logic sop, eop;
      logic [3:0] ldw;
      if (abort) txc_busy[gp] = 0;
      if (rst_n && txc_valid[gp] && txc_ready[gp]) begin
        if (txc_sop[gp]) txc_run_at_sop[gp] = port_running[gp];
        if (txc_eop[gp]) begin
          if (port_running[gp] && txc_run_at_sop[gp]) begin
            txc_cur[gp].posted_before = txr_posted_in[gp];
            expect_q[gp][SRC_TXC].push_back(txc_cur[gp]);
          end
          txc_busy[gp] = 0;
        end else begin
          txc_beat[gp]++;
        end
      end
      if (!txc_busy[gp] && tx_traffic_on && txc_made[gp] < txr_limit / 4 && $urandom_range(
              0, 5
          ) == 0) begin
        txc_cur[gp] = make_completion(gp);
        txc_made[gp]++;
        txc_busy[gp] = 1;
        txc_beat[gp] = 0;
      end
      if (txc_busy[gp]) begin
        load_beat(txc_cur[gp], txc_beat[gp], data, sop, eop, ldw);
        txc_valid[gp] <= 1'b1;
        txc_data[gp*DATA_W+:DATA_W] <= data;
        txc_sop[gp] <= sop;
        txc_eop[gp] <= eop;
        txc_last_dw[gp*4+:4] <= ldw;
        txc_ro[gp] <= sop ? txc_cur[gp].ro : 1'b0;
      end else begin
        txc_valid[gp] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Link model and transmit checks
  // ==========================================================================
  int unsigned got_dw             [P] [$];
  bit          in_tlp             [P];
  int          np_block_until = 0;
  int          nullified = 0;
  int          posted_mark = 0;
  int          txr_wait           [P];

  for (genvar gp = 0; gp < P; gp++) begin : g_link
    always @(posedge clk) begin
      int c;
      // Credits: random, with a long non-posted stall now and then
      tx_ok_p[gp] <= ($urandom_range(0, 7) != 0);
      tx_ok_cpl[gp] <= ($urandom_range(0, 7) != 0);
      tx_ok_np[gp] <= (cycle >= np_block_until) && ($urandom_range(0, 3) != 0);
      // Link takes a beat in about 58% of cycles
      m_tx_ready[gp] <= ($urandom_range(0, 99) < 58);

      if (rst_n && tx_consume_valid[gp]) begin
        c = tx_consume_class[gp*2+:2];
        started_q[gp].push_back(c);
        if (c == `TRV_CLASS_P && !tx_ok_p[gp])
          fail($sformatf("port %0d P started without credit", gp));
        if (c == `TRV_CLASS_NP && !tx_ok_np[gp])
          fail($sformatf("port %0d NP started without credit", gp));
        if (c == `TRV_CLASS_CPL && !tx_ok_cpl[gp])
          fail($sformatf("port %0d CPL started without credit", gp));
        if (!tx_head_valid[gp*3+c])
          fail($sformatf("port %0d consume of class %0d without head", gp, c));
      end

      // A started TLP presents a beat in every cycle up to eop
      if (in_tlp[gp] && !m_tx_valid[gp] && port_running[gp] && !tx_stop[gp])
        fail($sformatf("port %0d gap inside a TLP", gp));

      // Containment: once tx_stop is seen only a nullify beat may follow
      if (rst_n && tx_stop[gp] && m_tx_valid[gp] && !(m_tx_nullify[gp] && m_tx_eop[gp] && in_tlp[gp]))
        fail($sformatf("port %0d beat presented after tx_stop", gp));
      if (rst_n && m_tx_valid[gp] && m_tx_ready[gp] && m_tx_nullify[gp]) nullified++;
      if (txr_valid && !txr_ready && txr_port == gp && !port_running[gp]) begin
        txr_wait[gp]++;
        if (txr_wait[gp] == 4) fail($sformatf("port %0d not running but txr held", gp));
      end else if (txr_port == gp) begin
        txr_wait[gp] = 0;
      end

      if (rst_n && m_tx_valid[gp] && m_tx_ready[gp]) begin
        if (m_tx_sop[gp] != !in_tlp[gp]) fail($sformatf("port %0d sop framing", gp));
        for (int i = 0; i < 16; i++) begin
          if (!m_tx_eop[gp] || i <= m_tx_last_dw[gp*4+:4])
            got_dw[gp].push_back(m_tx_data[gp*DATA_W+i*32+:32]);
        end
        in_tlp[gp] = !m_tx_eop[gp];
        if (m_tx_eop[gp] && !m_tx_nullify[gp]) check_tlp(gp);
        if (m_tx_eop[gp]) got_dw[gp].delete();
      end
    end
  end

  function automatic bit same_dw(tlp_c t, int port);
    if (t.dw.size() != got_dw[port].size()) return 0;
    for (int i = 0; i < t.dw.size(); i++) if (t.dw[i] != got_dw[port][i]) return 0;
    return 1;
  endfunction

  task automatic check_tlp(input int port);
    int   c;
    int   hit;
    tlp_c t;
    c = class_of(got_dw[port][0]);
    if (started_q[port].size() == 0) begin
      fail($sformatf("port %0d TLP sent without consume", port));
      return;
    end
    if (started_q[port][0] != c)
      fail($sformatf("port %0d class %0d sent, %0d consumed", port, c, started_q[port][0]));
    void'(started_q[port].pop_front());
    hit = -1;
    if (c == `TRV_CLASS_P) begin
      for (int s = 0; s <= SRC_TXR; s++) begin
        if (expect_q[port][s].size() != 0 && hit < 0)
          if (same_dw(expect_q[port][s][0], port)) hit = s;
      end
    end else if (c == `TRV_CLASS_NP) begin
      if (expect_q[port][SRC_NP].size() != 0)
        if (same_dw(expect_q[port][SRC_NP][0], port)) hit = SRC_NP;
    end else begin
      if (expect_q[port][SRC_TXC].size() != 0)
        if (same_dw(expect_q[port][SRC_TXC][0], port)) hit = SRC_TXC;
    end
    if (hit < 0) begin
      if (c == `TRV_CLASS_CPL && expect_q[port][SRC_TXC].size() != 0)
        $display(
            "  expected head: %0d DW dw0 %08x, queue %0d",
            expect_q[port][SRC_TXC][0].dw.size(),
            expect_q[port][SRC_TXC][0].dw[0],
            expect_q[port][SRC_TXC].size()
        );
      fail($sformatf(
           "port %0d class %0d TLP (%0d DW, dw0 %08x) matches no queue head",
           port,
           c,
           got_dw[port].size(),
           got_dw[port][0]
           ));
      return;
    end
    t = expect_q[port][hit].pop_front();
    if (hit == SRC_TXR) txr_posted_out[port]++;
    if ((hit == SRC_NP || (hit == SRC_TXC && !t.ro)) && txr_posted_out[port] < t.posted_before)
      fail($sformatf(
           "port %0d class %0d passed a posted TLP (%0d of %0d sent)",
           port,
           c,
           txr_posted_out[port],
           t.posted_before
           ));
    tx_checked++;
  endtask


  // ==========================================================================
  // Inbound stimulus
  // ==========================================================================
  typedef struct {
    int id;
    int kind;
    int dest;
    int target;
    bit ro;
    bit ido;
    int stream;
    bit complete;
  } rec_t;

  localparam int K_WR = 0;
  localparam int K_MSI = 1;
  localparam int K_PEER = 2;
  localparam int K_INTX = 3;
  localparam int K_RD = 4;
  localparam int K_CPL = 5;
  localparam logic [2:0] NK_DROP = 3'd2;
  localparam int CPL_BOUND = 96;

  // A build with a smaller epoch ring reports under its own name
  localparam string BENCH = (`TRV_EPOCHS == 32) ? "trv_ord_tb" : $sformatf("trv_ord_tb_e%0d", `TRV_EPOCHS);

  rec_t              rec                 [P] [  $];
  int                wr_epoch            [2] [  P] [int];
  logic [ IBD_W-1:0] exp_wr_q            [P] [  2] [$];
  int                exp_wr_id           [P] [  2] [$];
  logic [ IBD_W-1:0] exp_np_q            [P] [  $];
  int                exp_np_id           [P] [  $];
  logic [ IBD_W-1:0] exp_cpl_q           [P] [  $];
  int                exp_cpl_id          [P] [  $];
  logic [       2:0] exp_intx_q          [P] [  $];
  int                exp_intx_id         [P] [  $];
  logic [ IBD_W-1:0] exp_peer_q          [P] [  $];
  int                exp_free_q          [P] [  $];
  int                inflight_b          [2] [  P] [$];
  int                b_due               [2] [  P] [$];
  int                rx_made             [P];
  int                ibd_held            [P];
  int                cpl_held_max = 0;
  bit                rx_traffic_on = 0;
  int                rx_mix = 0;
  bit                relaxed_mode = 0;
  int                b_latency_min = 20;
  int                b_latency_max = 300;
  bit                ordering_check = 1;
  logic [DATA_W-1:0] pb_mem              [P] [128];
  int                pb_alloc            [P];
  int                peer_open           [P];
  bit                ibd_busy            [P];
  int                ibd_id              [P];

  // Timed read: its port, record, and the cycles it was taken and shown
  bit                probe_req           [P];
  int                probe_port = -1;
  int                probe_id = -1;
  int                probe_take = -1;
  int                probe_show = -1;

  // Credits bound posted and non-posted TLPs, and the tags and reserved pool
  // lines bound completions at 96. The INTx queue holds four. A kind without
  // room is not offered.
  function automatic bit has_room(int port, int kind);
    case (kind)
      K_WR, K_MSI, K_PEER:
      return exp_wr_q[port][0].size() + exp_wr_q[port][1].size() + peer_open[port] < 32
                                  && (kind != K_PEER || peer_open[port] < 4);
      K_INTX: return exp_intx_q[port].size() < 4;
      K_RD: return exp_np_q[port].size() < 32;
      default: return exp_cpl_q[port].size() < CPL_BOUND;
    endcase
  endfunction

  function automatic int pick_kind(int port);
    int pick, kind;
    pick = $urandom_range(0, 99);
    if (rx_mix == 1) pick = (pick < 70) ? 0 : pick;
    if (pick < 45) kind = K_WR;
    else if (pick < 50) kind = K_MSI;
    else if (pick < 55) kind = K_PEER;
    else if (pick < 60) kind = K_INTX;
    else if (pick < 80) kind = K_RD;
    else kind = K_CPL;
    return has_room(port, kind) ? kind : -1;
  endfunction

  function automatic logic [IBD_W-1:0] make_desc(int port, int kind, output rec_t r);
    logic [IBD_W-1:0] d;
    int len, lines, lane, pick;
    logic [63:0] addr;
    d = '0;
    r.complete = 0;
    r.ro = 0;
    r.ido = ($urandom_range(0, 3) == 0);
    r.stream = $urandom_range(0, 3);
    r.dest = 0;
    r.target = 0;
    r.kind = kind;
    if (r.kind == K_WR || r.kind == K_CPL || r.kind == K_MSI) r.ro = ($urandom_range(0, 3) == 0);
    d[`TRV_IBD_RID] = {8'($urandom), 6'($urandom), 2'(r.stream)};
    d[`TRV_IBD_TAG] = 8'($urandom);
    d[`TRV_IBD_TC]  = 3'($urandom);
    d[`TRV_IBD_RO]  = r.ro;
    d[`TRV_IBD_IDO] = r.ido;
    d[`TRV_IBD_NS]  = 1'($urandom);
    case (r.kind)
      K_WR, K_MSI, K_PEER: begin
        len = $urandom_range(1, 128);
        addr = {($urandom_range(0, 1) == 0) ? 32'd0 : 32'($urandom), 32'($urandom & 32'hffff_fffc)};
        lane = addr[5:2];
        lines = (lane + len + 15) / 16;
        d[`TRV_IBD_ADDR] = addr;
        d[`TRV_IBD_LEN] = 10'(len);
        d[`TRV_IBD_FBE] = 4'hf;
        d[`TRV_IBD_LBE] = (len == 1) ? 4'h0 : 4'hf;
        d[`TRV_IBD_CLASS] = `TRV_CLASS_P;
        d[`TRV_IBD_KIND] = (r.kind == K_MSI) ? `TRV_PK_MSI : (r.kind == K_PEER) ? `TRV_PK_PEER : `TRV_PK_MEM;
        d[`TRV_IBD_NLINES] = 4'(lines);
        d[`TRV_IBD_PD] = 6'((len + 3) / 4);
        d[`TRV_IBD_DATA] = 1'b1;
        d[`TRV_IBD_EP] = 1'($urandom_range(0, 7) == 0);
        if (r.kind == K_PEER) begin
          r.target = (port + $urandom_range(1, P - 1)) % P;
          if (pulled >= 0 && $urandom_range(0, 1) == 0) r.target = pulled;
          r.dest = 2 + r.target;
          d[`TRV_IBD_DEST] = {1'b1, 2'(r.target)};
          d[`TRV_IBD_HEAD] = 7'(pb_alloc[port]);
          for (int k = 0; k < lines; k++) begin
            for (int i = 0; i < 16; i++) pb_mem[port][(pb_alloc[port]+k)%128][i*32+:32] = $urandom;
          end
          d[`TRV_IBD_TAIL] = 7'((pb_alloc[port] + lines - 1) % 128);
          pb_alloc[port]   = (pb_alloc[port] + lines) % 128;
        end else begin
          r.dest = addr[12];
          d[`TRV_IBD_DEST] = {2'b00, addr[12]};
          d[`TRV_IBD_HEAD] = 7'($urandom);
          d[`TRV_IBD_TAIL] = 7'($urandom);
        end
      end
      K_INTX: begin
        d[`TRV_IBD_CLASS] = `TRV_CLASS_P;
        d[`TRV_IBD_KIND]  = `TRV_PK_INTX;
        d[`TRV_IBD_INTX]  = 3'($urandom);
      end
      K_RD: begin
        d[`TRV_IBD_CLASS] = `TRV_CLASS_NP;
        d[`TRV_IBD_KIND] = ($urandom_range(0, 9) == 0) ? `TRV_NK_UR : `TRV_NK_MRD;
        d[`TRV_IBD_ADDR] = {32'd0, 32'($urandom & 32'hffff_fffc)};
        d[`TRV_IBD_LEN] = 10'($urandom_range(1, 128));
        d[`TRV_IBD_FBE] = 4'hf;
        d[`TRV_IBD_LBE] = 4'hf;
        d[`TRV_IBD_PD] = 6'($urandom_range(0, 1));
        // A malformed non-posted TLP only passes through to return its
        // credits, which its length field gives, up to 1024 DW
        if ($urandom_range(0, 11) == 0) begin
          d[`TRV_IBD_KIND] = NK_DROP;
          d[`TRV_IBD_DATA] = 1'($urandom_range(0, 3) != 0);
          d[`TRV_IBD_LEN]  = 10'($urandom_range(0, 1023));
          d[`TRV_IBD_PD]   = 6'($urandom);
        end
      end
      default: begin
        d[`TRV_IBD_CLASS] = `TRV_CLASS_CPL;
        d[`TRV_IBD_LEN] = 10'($urandom_range(1, 128));
        d[`TRV_IBD_STATUS] = `TRV_CPL_SC;
        d[`TRV_IBD_BYTECNT] = 13'($urandom_range(4, 512));
        d[`TRV_IBD_LOWADDR] = 7'($urandom);
        d[`TRV_IBD_DATA] = 1'b1;
      end
    endcase
    return d;
  endfunction

  // Peer copy as the target link must see it
  function automatic tlp_c peer_image(int port, logic [IBD_W-1:0] d);
    tlp_c t = new();
    logic [63:0] addr;
    int len, lane, head;
    bit four;
    addr = d[`TRV_IBD_ADDR];
    len = d[`TRV_IBD_LEN];
    four = (addr[63:32] != 0);
    lane = addr[5:2];
    head = d[`TRV_IBD_HEAD];
    t.cls = `TRV_CLASS_P;
    t.source = port;
    t.dw.push_back({
                   four ? 3'b011 : 3'b010,
                   5'b00000,
                   1'b0,
                   d[`TRV_IBD_TC],
                   1'b0,
                   d[`TRV_IBD_IDO],
                   1'b0,
                   1'b0,
                   1'b0,
                   d[`TRV_IBD_EP],
                   d[`TRV_IBD_RO],
                   d[`TRV_IBD_NS],
                   2'b00,
                   d[`TRV_IBD_LEN]
                   });
    t.dw.push_back({d[`TRV_IBD_RID], d[`TRV_IBD_TAG], d[`TRV_IBD_LBE], d[`TRV_IBD_FBE]});
    if (four) t.dw.push_back(addr[63:32]);
    t.dw.push_back({addr[31:2], 2'b00});
    for (int j = 0; j < len; j++)
    t.dw.push_back(pb_mem[port][(head+(lane+j)/16)%128][((lane+j)%16)*32+:32]);
    return t;
  endfunction

  for (genvar gp = 0; gp < P; gp++) begin : g_ibd
    always @(posedge clk) begin
      rec_t r;
      logic [IBD_W-1:0] d;
      int id;
      int kind;
      bit offer;
      if (abort) ibd_busy[gp] = 0;
      if (rst_n && ibd_valid[gp] && !ibd_ready[gp]) ibd_held[gp]++;
      if (rst_n && ibd_valid[gp] && ibd_ready[gp]) begin
        ibd_busy[gp] = 0;
        rx_made[gp]++;
        if (gp == probe_port && ibd_id[gp] == probe_id) probe_take = cycle;
      end
      kind = pick_kind(gp);
      offer = !ibd_busy[gp] && rx_traffic_on && gp != pulled && rx_made[gp] < RX_TLPS
          && $urandom_range(0, 3) == 0 && kind >= 0;
      if (!ibd_busy[gp] && probe_req[gp]) begin
        kind  = K_RD;
        offer = 1;
      end
      if (offer) begin
        d = make_desc(gp, kind, r);
        if (probe_req[gp]) begin
          d[`TRV_IBD_KIND] = `TRV_NK_MRD;
          d[`TRV_IBD_DATA] = 1'b0;
          d[`TRV_IBD_LEN]  = 10'd1;
          d[`TRV_IBD_PD]   = 6'd0;
        end
        id = rec[gp].size();
        r.id = id;
        rec[gp].push_back(r);
        case (r.kind)
          K_WR, K_MSI: begin
            exp_wr_q[gp][r.dest].push_back(d);
            exp_wr_id[gp][r.dest].push_back(id);
          end
          K_PEER: begin
            exp_peer_q[gp].push_back(d);
            exp_free_q[gp].push_back(id);
            peer_open[gp]++;
            // A target that is not running takes the copy and drops it
            if (r.target != pulled) expect_q[r.target][gp].push_back(peer_image(gp, d));
          end
          K_INTX: begin
            exp_intx_q[gp].push_back(d[`TRV_IBD_INTX]);
            exp_intx_id[gp].push_back(id);
          end
          K_RD: begin
            exp_np_q[gp].push_back(d);
            exp_np_id[gp].push_back(id);
          end
          default: begin
            exp_cpl_q[gp].push_back(d);
            exp_cpl_id[gp].push_back(id);
            if (exp_cpl_q[gp].size() > cpl_held_max) cpl_held_max = exp_cpl_q[gp].size();
          end
        endcase
        if (probe_req[gp]) begin
          probe_id = id;
          probe_req[gp] = 0;
        end
        ibd_id[gp]   = id;
        ibd_busy[gp] = 1;
        ibd_valid[gp] <= 1'b1;
        ibd[gp*IBD_W+:IBD_W] <= d;
      end else if (!ibd_busy[gp]) begin
        ibd_valid[gp] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ordering oracle
  // ==========================================================================
  function automatic bit must_wait(int port, int later, int earlier);
    rec_t j, i;
    j = rec[port][later];
    i = rec[port][earlier];
    if (!(i.kind == K_WR || i.kind == K_MSI)) return 0;
    if (j.ro && (j.kind == K_WR || j.kind == K_MSI || j.kind == K_CPL)) return 0;
    if (j.ido && (i.stream != j.stream)) return 0;
    if (j.kind == K_WR || j.kind == K_PEER) begin
      if (relaxed_mode) return 0;
      return (i.dest != j.dest);
    end
    return 1;
  endfunction

  task automatic check_release(input int port, input int id, input string what);
    if (!ordering_check) return;
    for (int i = 0; i < id; i++) begin
      if (must_wait(port, id, i) && !rec[port][i].complete)
        fail($sformatf("port %0d %s #%0d released before write #%0d is complete", port, what, id, i
             ));
    end
  endtask

  // Data credits a TLP claims by its length field
  function automatic int drop_credits(logic [IBD_W-1:0] d);
    int len;
    len = (d[`TRV_IBD_LEN] == 0) ? 1024 : d[`TRV_IBD_LEN];
    return d[`TRV_IBD_DATA] ? (len + 3) / 4 : 0;
  endfunction

  function automatic logic [IBD_W-1:0] no_epoch(logic [IBD_W-1:0] d);
    d[`TRV_IBD_EPOCH] = '0;
    return d;
  endfunction

  // ==========================================================================
  // Consumers: write engine and memory, read engine, completion release
  // ==========================================================================
  for (genvar gp = 0; gp < P; gp++) begin : g_consume
    always @(posedge clk) begin
      logic [IBD_W-1:0] d;
      int id;
      wr0_ready[gp] <= ($urandom_range(0, 3) != 0);
      wr1_ready[gp] <= ($urandom_range(0, 3) != 0);
      np_ready[gp]  <= ($urandom_range(0, 3) != 0);

      // Released heads must respect the ordering table in every cycle they show
      if (rst_n && wr0_valid[gp] && exp_wr_id[gp][0].size() != 0)
        check_release(gp, exp_wr_id[gp][0][0], "write m0");
      if (rst_n && wr1_valid[gp] && exp_wr_id[gp][1].size() != 0)
        check_release(gp, exp_wr_id[gp][1][0], "write m1");
      if (rst_n && np_valid[gp] && exp_np_id[gp].size() != 0) check_release(gp, exp_np_id[gp][0], "read");
      if (rst_n && np_valid[gp] && gp == probe_port && probe_show < 0 && exp_np_id[gp].size() != 0)
        if (exp_np_id[gp][0] == probe_id) probe_show = cycle;
      if (rst_n && intx_valid[gp] && exp_intx_id[gp].size() != 0)
        check_release(gp, exp_intx_id[gp][0], "INTx");

      for (int m = 0; m < 2; m++) begin
        if (rst_n && ((m == 0) ? (wr0_valid[gp] && wr0_ready[gp]) : (wr1_valid[gp] && wr1_ready[gp]))) begin
          d = (m == 0) ? wr0_desc[gp*IBD_W+:IBD_W] : wr1_desc[gp*IBD_W+:IBD_W];
          if (exp_wr_q[gp][m].size() == 0)
            fail($sformatf("port %0d unexpected write on master %0d", gp, m));
          else begin
            if (no_epoch(d) != no_epoch(exp_wr_q[gp][m][0]))
              fail($sformatf("port %0d master %0d descriptor mismatch", gp, m));
            void'(exp_wr_q[gp][m].pop_front());
            id = exp_wr_id[gp][m].pop_front();
            inflight_b[m][gp].push_back(id);
            wr_epoch[m][gp][id] = d[`TRV_IBD_EPOCH];
            b_due[m][gp].push_back(cycle + $urandom_range(b_latency_min, b_latency_max));
            rec[gp][id].stream = d[`TRV_IBD_RID] & 3;
            rx_checked_port[gp]++;
          end
        end
      end

      if (rst_n && np_valid[gp] && np_ready[gp]) begin
        d = np_desc[gp*IBD_W+:IBD_W];
        if (exp_np_q[gp].size() == 0) fail($sformatf("port %0d unexpected read", gp));
        else if (exp_np_q[gp][0][`TRV_IBD_KIND] == NK_DROP)
          fail($sformatf("port %0d dropped non-posted TLP issued", gp));
        else begin
          if (no_epoch(d) != no_epoch(exp_np_q[gp][0]))
            fail($sformatf("port %0d read descriptor mismatch", gp));
          if (!ret_nph[gp] || ret_npd[gp*6+:6] != exp_np_q[gp][0][`TRV_IBD_PD])
            fail($sformatf("port %0d NP credits not returned with the read", gp));
          void'(exp_np_q[gp].pop_front());
          void'(exp_np_id[gp].pop_front());
          rx_checked_port[gp]++;
        end
      end else if (rst_n && (ret_nph[gp] || ret_npd[gp*6+:6] != 0)) begin
        if (exp_np_q[gp].size() == 0 || exp_np_q[gp][0][`TRV_IBD_KIND] != NK_DROP)
          fail($sformatf("port %0d NP credit without a read leaving", gp));
        else if (!ret_nph[gp]) begin
          np_drop_npd[gp] += ret_npd[gp*6+:6];
        end else begin
          if (np_drop_npd[gp] + ret_npd[gp*6+:6] != drop_credits(exp_np_q[gp][0]))
            fail($sformatf("port %0d NP data credits of a dropped TLP: %0d, expected %0d", gp,
                           np_drop_npd[gp] + ret_npd[gp*6+:6], drop_credits(exp_np_q[gp][0])));
          np_drop_npd[gp] = 0;
          void'(exp_np_q[gp].pop_front());
          void'(exp_np_id[gp].pop_front());
          np_drops_seen++;
          rx_checked_port[gp]++;
        end
      end

      if (rst_n && intx_valid[gp]) begin
        if (exp_intx_q[gp].size() == 0) fail($sformatf("port %0d unexpected INTx", gp));
        else begin
          if (intx[gp*3+:3] != exp_intx_q[gp][0]) fail($sformatf("port %0d INTx value", gp));
          void'(exp_intx_q[gp].pop_front());
          void'(exp_intx_id[gp].pop_front());
          rx_checked_port[gp]++;
        end
      end
    end
  end

  // B responses: in order per master and port, any order across them
  always @(posedge clk) begin
    int pick;
    int id;
    wc0_valid <= 1'b0;
    wc1_valid <= 1'b0;
    for (int m = 0; m < 2; m++) begin
      pick = -1;
      for (int k = 0; k < P; k++) begin
        int pp;
        pp = (k + cycle + m) % P;
        if (pick < 0 && b_due[m][pp].size() != 0) if (b_due[m][pp][0] <= cycle) pick = pp;
      end
      if (pick >= 0) begin
        id = inflight_b[m][pick].pop_front();
        void'(b_due[m][pick].pop_front());
        rec[pick][id].complete = 1;
        if (m == 0) begin
          wc0_valid  <= 1'b1;
          wc0_port   <= 2'(pick);
          wc0_epoch  <= wr_epoch[0][pick][id];
          wc0_stream <= 2'(rec[pick][id].stream);
        end else begin
          wc1_valid  <= 1'b1;
          wc1_port   <= 2'(pick);
          wc1_epoch  <= wr_epoch[1][pick][id];
          wc1_stream <= 2'(rec[pick][id].stream);
        end
      end
    end
  end

  // Completion release
  always @(posedge clk) begin
    int pp;
    rel_ready <= ($urandom_range(0, 3) != 0);
    if (rst_n && rel_valid) begin
      pp = rel_port;
      if (exp_cpl_id[pp].size() != 0) check_release(pp, exp_cpl_id[pp][0], "completion");
    end
    if (rst_n && rel_valid && rel_ready) begin
      pp = rel_port;
      if (exp_cpl_q[pp].size() == 0) fail($sformatf("port %0d unexpected completion", pp));
      else begin
        if (no_epoch(rel_desc) != no_epoch(exp_cpl_q[pp][0]))
          fail($sformatf("port %0d completion mismatch", pp));
        void'(exp_cpl_q[pp].pop_front());
        void'(exp_cpl_id[pp].pop_front());
        rx_checked_rel++;
      end
    end
  end

  // ==========================================================================
  // Source posted buffers for the peer copy
  // ==========================================================================
  logic [P-1:0] dmaw_busy = '0;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      pb_peer_rd_grant[p] = pb_peer_rd_en[p] && !dmaw_busy[p];
      pb_peer_rd_next[p*7+:7] = pb_peer_rd_line[p*7+:7] + 7'd1;
    end
  end

  for (genvar gp = 0; gp < P; gp++) begin : g_pb
    always @(posedge clk) begin
      int id;
      dmaw_busy[gp] <= ($urandom_range(0, 9) < 3);
      if (pb_peer_rd_grant[gp])
        pb_rd_data[gp*DATA_W+:DATA_W] <= pb_mem[gp][pb_peer_rd_line[gp*7+:7]];
      else pb_rd_data[gp*DATA_W+:DATA_W] <= {16{32'hdead_beef}};
      if (rst_n && pc_free_valid[gp]) begin
        if (exp_peer_q[gp].size() == 0) fail($sformatf("port %0d unexpected peer chain free", gp));
        else begin
          if (pc_free_head[gp*7+:7] != exp_peer_q[gp][0][`TRV_IBD_HEAD]
              || pc_free_tail[gp*7+:7] != exp_peer_q[gp][0][`TRV_IBD_TAIL]
              || pc_free_nlines[gp*4+:4] != exp_peer_q[gp][0][`TRV_IBD_NLINES]
              || pc_free_pd[gp*6+:6] != exp_peer_q[gp][0][`TRV_IBD_PD])
            fail($sformatf("port %0d peer chain free fields", gp));
          if (exp_peer_q[gp][0][`TRV_IBD_DEST] == {1'b1, 2'(pulled)}) pulled_peer_drops++;
          void'(exp_peer_q[gp].pop_front());
          id = exp_free_q[gp].pop_front();
          peer_open[gp]--;
          rx_checked_free[gp]++;
        end
      end
    end
  end

  // Reset drops everything in flight, in the design and in the model
  task automatic clear_scoreboard();
    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < SOURCES; s++) expect_q[p][s].delete();
      started_q[p].delete();
      got_dw[p].delete();
      in_tlp[p] = 0;
      txr_posted_in[p] = 0;
      txr_posted_out[p] = 0;
      rec[p].delete();
      for (int m = 0; m < 2; m++) begin
        exp_wr_q[p][m].delete();
        exp_wr_id[p][m].delete();
        inflight_b[m][p].delete();
        b_due[m][p].delete();
        wr_epoch[m][p].delete();
      end
      exp_np_q[p].delete();
      exp_np_id[p].delete();
      np_drop_npd[p] = 0;
      exp_cpl_q[p].delete();
      exp_cpl_id[p].delete();
      exp_intx_q[p].delete();
      exp_intx_id[p].delete();
      exp_peer_q[p].delete();
      exp_free_q[p].delete();
      peer_open[p] = 0;
    end
  endtask

  // Every change of master costs a B latency, so a long queue drains slowly.
  // Wait while anything still moves, and call it a hang after 3000 quiet cycles.
  function automatic int inbound_left();
    int n = 0;
    for (int p = 0; p < P; p++) begin
      n += exp_wr_q[p][0].size() + exp_wr_q[p][1].size() + exp_np_q[p].size() + exp_cpl_q[p].size()
           + exp_intx_q[p].size() + exp_peer_q[p].size() + inflight_b[0][p].size() + inflight_b[1][p].size();
    end
    return n;
  endfunction

  task automatic drain_inbound(input int phase);
    int left, quiet;
    left  = inbound_left();
    quiet = 0;
    while (left != 0 && quiet < 3000) begin
      repeat (100) @(posedge clk);
      if (inbound_left() == left) quiet += 100;
      else quiet = 0;
      left = inbound_left();
    end
    repeat (500) @(posedge clk);
    if (left != 0)
      fail($sformatf("phase %0d: inbound traffic stopped moving with %0d left", phase, left));
  endtask

  // Offer one read on a port and wait until it shows on np_valid
  task automatic wait_probe(input string what, output int latency);
    int waited = 0;
    while (probe_show < 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    latency = probe_show - probe_take;
    if (probe_take < 0 || probe_show < 0) begin
      fail($sformatf("%s: timed read never reached np_valid", what));
      latency = -1;
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    if ($test$plusargs("no_order")) ordering_check = 0;
    process::self().srandom(SEED);
    void'($urandom(SEED));
    for (int p = 0; p < P; p++) begin
      txr_posted_in[p] = 0;
      txr_posted_out[p] = 0;
      txc_busy[p] = 0;
      txc_made[p] = 0;
      in_tlp[p] = 0;
      rx_made[p] = 0;
      pb_alloc[p] = p * 32;
      peer_open[p] = 0;
      ibd_busy[p] = 0;
      txr_wait[p] = 0;
      rx_checked_port[p] = 0;
      rx_checked_free[p] = 0;
      ibd_held[p] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    port_running <= '1;
    repeat (2) @(posedge clk);

    // Transmit classes, credits and order
    tx_traffic_on  = 1;
    np_block_until = cycle + 400;
    repeat (100) @(posedge clk);
    posted_mark = txr_posted_out[0] + txr_posted_out[1] + txr_posted_out[2] + txr_posted_out[3];
    repeat (250) @(posedge clk);
    if (txr_posted_out[0] + txr_posted_out[1] + txr_posted_out[2] + txr_posted_out[3] < posted_mark + 10)
      fail("posted TLPs did not pass blocked non-posted ones");
    repeat (11650) @(posedge clk);
    tx_traffic_on = 0;
    repeat (2000) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (expect_q[p][s].size() != 0)
          fail($sformatf("port %0d source %0d: %0d TLPs never sent", p, s, expect_q[p][s].size()));
      end
      if (!idle[p]) fail($sformatf("port %0d not idle after the transmit test", p));
    end
    $display("transmit: %0d TLPs checked", tx_checked);

    // Inbound queues, release order and peer copies: default mode, then a
    // write-heavy mix with slow B to fill the epoch ring, then relaxed mode,
    // then default mode with the last port pulled while it is a peer target
    for (int phase = 0; phase < 4; phase++) begin
      rx_mix = (phase == 1);
      b_latency_min = (phase == 1) ? 600 : 20;
      b_latency_max = (phase == 1) ? 1000 : 300;
      relaxed_mode = (phase == 2);
      pulled = (phase == 3) ? P - 1 : -1;
      for (int p = 0; p < P; p++) begin
        cfg_all[p*`TRV_CFG_W+`TRV_CFG_RELAXED] <= relaxed_mode;
        port_running[p] <= (p != pulled);
        rx_made[p] = 0;
      end
      @(posedge clk);
      rx_traffic_on = 1;
      repeat (20000) @(posedge clk);
      rx_traffic_on = 0;
      drain_inbound(phase);
      for (int p = 0; p < P; p++) begin
        if (exp_wr_q[p][0].size() + exp_wr_q[p][1].size() + exp_np_q[p].size() + exp_cpl_q[p].size()
            + exp_intx_q[p].size() + exp_peer_q[p].size() != 0)
          fail($sformatf(
               "phase %0d port %0d inbound TLPs never released: wr %0d/%0d np %0d cpl %0d intx %0d peer %0d b %0d/%0d",
               phase,
               p,
               exp_wr_q[p][0].size(),
               exp_wr_q[p][1].size(),
               exp_np_q[p].size(),
               exp_cpl_q[p].size(),
               exp_intx_q[p].size(),
               exp_peer_q[p].size(),
               inflight_b[0][p].size(),
               inflight_b[1][p].size()
               ));
        for (int s = 0; s < SOURCES; s++) begin
          if (expect_q[p][s].size() != 0)
            fail($sformatf("port %0d source %0d: %0d TLPs never sent", p, s, expect_q[p][s].size()
                 ));
        end
        if (!idle[p])
          fail($sformatf("phase %0d port %0d not idle after the inbound test", phase, p));
      end
    end
    rx_checked = rx_checked_rel;
    for (int p = 0; p < P; p++) rx_checked += rx_checked_port[p] + rx_checked_free[p];
    $display(
        "inbound: %0d descriptors checked, transmit total %0d, full-ring hold cycles %0d/%0d/%0d/%0d",
        rx_checked, tx_checked, ibd_held[0], ibd_held[1], ibd_held[2], ibd_held[3]);
    if (ibd_held[0] + ibd_held[1] + ibd_held[2] + ibd_held[3] == 0)
      fail("the epoch ring never filled");
    $display("inbound: at most %0d completions held by one port", cpl_held_max);
    // A ring of four epochs holds the link long before completions pile up
    if (`TRV_EPOCHS == 32 && cpl_held_max <= 32) fail("no port held more completions than it has tags");
    $display("inbound: %0d dropped non-posted TLPs returned their credits", np_drops_seen);
    if (np_drops_seen == 0) fail("no dropped non-posted TLP was offered");
    $display("inbound: %0d peer writes to the pulled port taken and dropped", pulled_peer_drops);
    if (pulled_peer_drops == 0) fail("no peer write reached the pulled port");
    pulled = -1;
    port_running <= '1;
    @(posedge clk);

    // Containment of one port at a time under transmit traffic
    for (int k = 0; k < 8; k++) begin
      int cp;
      int waited;
      cp = k % P;
      txr_made = 0;
      txr_limit = 150;
      for (int p = 0; p < P; p++) txc_made[p] = 0;
      tx_traffic_on = 1;
      repeat ($urandom_range(100, 500)) @(posedge clk);
      tx_stop[cp] <= 1'b1;
      flush[cp] <= 1'b1;
      port_running[cp] <= 1'b0;
      @(posedge clk);
      @(posedge clk);
      for (int s = 0; s < SOURCES; s++) expect_q[cp][s].delete();
      started_q[cp].delete();
      txr_posted_in[cp] = 0;
      txr_posted_out[cp] = 0;
      waited = 0;
      while (!idle[cp] && waited < 300) begin
        @(posedge clk);
        waited++;
      end
      if (!idle[cp]) fail($sformatf("port %0d not idle 300 cycles into containment", cp));
      repeat ($urandom_range(50, 200)) @(posedge clk);
      flush[cp] <= 1'b0;
      repeat (20) @(posedge clk);
      port_running[cp] <= 1'b1;
      tx_stop[cp] <= 1'b0;
      repeat ($urandom_range(300, 600)) @(posedge clk);
      tx_traffic_on = 0;
      repeat (1500) @(posedge clk);
      for (int p = 0; p < P; p++) begin
        for (int s = 0; s < SOURCES; s++) begin
          if (expect_q[p][s].size() != 0)
            fail($sformatf(
                 "containment %0d: port %0d source %0d: %0d TLPs never sent",
                 k,
                 p,
                 s,
                 expect_q[p][s].size()
                 ));
        end
        if (!idle[p]) fail($sformatf("containment %0d: port %0d not idle", k, p));
      end
    end
    $display("containment: %0d TLPs cut with nullify, transmit total %0d", nullified, tx_checked);
    if (nullified == 0) fail("no TLP was cut by containment");


    // Reset in mid-traffic, with requests waiting in the first cycle after it
    txr_made  = 0;
    txr_limit = 200;
    for (int p = 0; p < P; p++) begin
      txc_made[p] = 0;
      rx_made[p]  = 0;
    end
    b_latency_min = 20;
    b_latency_max = 300;
    tx_traffic_on = 1;
    rx_traffic_on = 1;
    repeat (400) @(posedge clk);
    tx_traffic_on = 0;
    rx_traffic_on = 0;
    abort = 1;
    rst_n <= 1'b0;
    port_running <= '0;
    repeat (2) @(posedge clk);
    abort = 0;
    clear_scoreboard();
    tx_traffic_on = 1;
    rx_traffic_on = 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    port_running <= '1;
    repeat (2500) @(posedge clk);
    tx_traffic_on = 0;
    rx_traffic_on = 0;
    drain_inbound(3);
    repeat (1500) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      if (inbound_left() != 0) fail($sformatf("reset: port %0d inbound TLPs never released", p));
      for (int s = 0; s < SOURCES; s++) begin
        if (expect_q[p][s].size() != 0)
          fail($sformatf(
               "reset: port %0d source %0d: %0d TLPs never sent", p, s, expect_q[p][s].size()));
      end
      if (!idle[p]) fail($sformatf("reset: port %0d not idle", p));
    end
    $display("reset: transmit total %0d", tx_checked);

    // Release time of a read into an empty unit, first in the cycle after a
    // reset and then with the unit idle. The release condition reads only
    // old, cur and the counts, which hold the same values in both cases.
    begin
      int reset_cycle, first_latency, idle_latency;
      rst_n <= 1'b0;
      port_running <= '0;
      repeat (2) @(posedge clk);
      clear_scoreboard();
      probe_port   = 0;
      probe_take   = -1;
      probe_show   = -1;
      probe_req[0] = 1;
      repeat (3) @(posedge clk);
      reset_cycle = cycle;
      rst_n <= 1'b1;
      port_running <= '1;
      wait_probe("first cycle after reset", first_latency);
      if (probe_take != reset_cycle + 1)
        fail($sformatf(
             "timed read taken in cycle %0d, not in the first cycle after reset (%0d)",
             probe_take,
             reset_cycle + 1
             ));
      repeat (100) @(posedge clk);
      probe_take   = -1;
      probe_show   = -1;
      probe_req[0] = 1;
      wait_probe("idle unit", idle_latency);
      $display(
          "release: read shown %0d cycles after it was taken in the first cycle after reset, %0d when idle",
          first_latency, idle_latency);
      if (first_latency != idle_latency)
        fail("a read taken in the first cycle after reset is released later than in an idle unit");
      repeat (50) @(posedge clk);
      if (inbound_left() != 0) fail("release: timed reads left in the queues");
    end

    if (errors == 0 && tx_checked > 0) $display("PASS %s", BENCH);
    else $display("FAIL %s: %0d errors", BENCH, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL %s: timeout", BENCH);
    $finish;
  end

endmodule

// ============================================================================
// trv_obreq_tb.sv : self-checking unit testbench for trv_obreq
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

// Monitors use blocking updates and the models mix integer widths freely.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
// The two-port build leaves the sizes of the four-port cases unused.
/* verilator lint_off UNUSEDPARAM */
module trv_obreq_tb;

  // A bench built for another port count runs only the cases written for
  // ports 0 and 1
`ifndef TRV_TB_PORTS
`define TRV_TB_PORTS 4
`define TRV_TB_FULL
`endif

  localparam int P = `TRV_TB_PORTS;
`ifdef TRV_TB_EDGE
  localparam string BENCH = "trv_obreq_tb_edge";
`else
  localparam string BENCH = (P == 4) ? "trv_obreq_tb" : $sformatf("trv_obreq_tb_p%0d", P);
`endif
  localparam int TAGS = 1 << `TRV_TAG_IDX_W;
  localparam int SEED = 20261220;
  localparam logic [19:0] ECAM_BASE = 20'h00e00;
  localparam int TIMEOUT = 400;
  localparam int RANDOM_OPS = 300;
  localparam int CPL_QUEUE = 128;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic [         P*`TRV_CFG_W-1:0] cfg_all = '0;
  logic [                     19:0] ecam_base = ECAM_BASE;
  logic [                    P-1:0] port_running = '1;
  logic                             commit_pending = 1'b0;
  logic                             quiesce;

  logic [          `TRV_S_ID_W-1:0] s_axi_awid = '0;
  logic [        `TRV_S_ADDR_W-1:0] s_axi_awaddr = '0;
  logic [                      7:0] s_axi_awlen = '0;
  logic [                      2:0] s_axi_awsize = '0;
  logic [                      1:0] s_axi_awburst = `TRV_AXI_BURST_INCR;
  logic                             s_axi_awlock = 1'b0;
  logic [                      3:0] s_axi_awcache = '0;
  logic [                      2:0] s_axi_awprot = '0;
  logic                             s_axi_awvalid = 1'b0;
  logic                             s_axi_awready;
  logic [          `TRV_DATA_W-1:0] s_axi_wdata = '0;
  logic [          `TRV_STRB_W-1:0] s_axi_wstrb = '0;
  logic                             s_axi_wlast = 1'b0;
  logic                             s_axi_wvalid = 1'b0;
  logic                             s_axi_wready;
  logic [          `TRV_S_ID_W-1:0] s_axi_bid;
  logic [                      1:0] s_axi_bresp;
  logic                             s_axi_bvalid;
  logic                             s_axi_bready = 1'b0;
  logic [          `TRV_S_ID_W-1:0] s_axi_arid = '0;
  logic [        `TRV_S_ADDR_W-1:0] s_axi_araddr = '0;
  logic [                      7:0] s_axi_arlen = '0;
  logic [                      2:0] s_axi_arsize = '0;
  logic [                      1:0] s_axi_arburst = `TRV_AXI_BURST_INCR;
  logic                             s_axi_arlock = 1'b0;
  logic [                      3:0] s_axi_arcache = '0;
  logic [                      2:0] s_axi_arprot = '0;
  logic                             s_axi_arvalid = 1'b0;
  logic                             s_axi_arready;
  logic [          `TRV_S_ID_W-1:0] s_axi_rid;
  logic [          `TRV_DATA_W-1:0] s_axi_rdata;
  logic [                      1:0] s_axi_rresp;
  logic                             s_axi_rlast;
  logic                             s_axi_rvalid;
  logic                             s_axi_rready = 1'b0;

  logic                             txr_valid;
  logic                             txr_ready = 1'b0;
  logic [                      1:0] txr_port;
  logic                             txr_np;
  logic                             txr_sop;
  logic                             txr_eop;
  logic [          `TRV_DATA_W-1:0] txr_data;
  logic [       `TRV_LAST_DW_W-1:0] txr_last_dw;

  logic [                    P-1:0] cpl_wr_valid = '0;
  logic [        P*`TRV_DATA_W-1:0] cpl_wr_data = '0;
  logic [                    P-1:0] cpl_end_valid = '0;
  logic [                    P-1:0] cpl_end_ok = '0;
  logic [                    P-1:0] cpl_arrive_valid = '0;
  logic [         P*`TRV_IBD_W-1:0] cpl_arrive_desc = '0;
  logic [               P*TAGS-1:0] tag_pending;
  logic [P*TAGS*`TRV_TAG_GEN_W-1:0] tag_gen;

  logic                             rel_valid = 1'b0;
  logic                             rel_ready;
  logic [                      1:0] rel_port = '0;
  logic [           `TRV_IBD_W-1:0] rel_desc = '0;

  logic                             cfg_req_valid;
  logic                             cfg_req_ready = 1'b0;
  logic                             cfg_req_write;
  logic [                      1:0] cfg_req_dev;
  logic [                      9:0] cfg_req_reg;
  logic [                      3:0] cfg_req_be;
  logic [                     31:0] cfg_req_data;
  logic                             cfg_rsp_valid = 1'b0;
  logic [                     31:0] cfg_rsp_data = '0;

  logic [                    P-1:0] flush = '0;
  logic [                    P-1:0] idle;
  logic [                    P-1:0] trig_cto;
  logic [                    P-1:0] ev_cpl_err;

  always #5 clk = ~clk;

  trv_obreq #(.NUM_PORTS(P)) dut (.*);

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int errors = 0;
  int cpl_err_events[P];

  always @(posedge clk) for (int p = 0; p < P; p++) if (rst_n && ev_cpl_err[p]) cpl_err_events[p]++;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // ==========================================================================
  // Address map
  // ==========================================================================
  function automatic logic [47:0] mem_base(input int port);
    return 48'h0000_1000_0000 + 48'(port) * 48'h0100_0000;
  endfunction

  function automatic logic [47:0] pref_base(input int port);
    return 48'h0010_0000_0000 + 48'(port) * 48'h0010_0000;
  endfunction

  function automatic logic [7:0] sec_bus(input int port);
    return 8'(8'h10 * (port + 1));
  endfunction

  function automatic logic [47:0] ecam_addr(input logic [7:0] bus, input logic [4:0] dev,
                                            input logic [2:0] fn, input logic [9:0] dw);
    return {ECAM_BASE, bus, dev, fn, dw, 2'b00};
  endfunction

  // Contents of the devices and of the root port headers
  function automatic logic [7:0] mem_byte(input logic [63:0] a);
    return a[7:0] ^ a[15:8] ^ a[23:16] ^ a[39:32] ^ 8'ha5;
  endfunction

  function automatic logic [31:0] device_cfg(input logic [7:0] bus, input logic [4:0] dev,
                                             input logic [2:0] fn, input logic [9:0] dw);
    return {bus, dev, fn, 6'h2a, dw};
  endfunction

  function automatic logic [31:0] header_word(input logic [1:0] dev, input logic [9:0] dw);
    return {8'hb0, 6'd0, dev, 6'd0, dw};
  endfunction

  task automatic program_config(input int mode, input int timeout);
    logic [`TRV_CFG_W-1:0] one;
    for (int p = 0; p < P; p++) begin
      one = '0;
      one[`TRV_CFG_SEC_BUS] = sec_bus(p);
      one[`TRV_CFG_SUB_BUS] = sec_bus(p) + 8'h0f;
      one[`TRV_CFG_MEM_BASE] = 12'(mem_base(p) >> 20);
      one[`TRV_CFG_MEM_LIMIT] = 12'(mem_base(p) >> 20) + 12'h00f;
      one[`TRV_CFG_PREF_BASE] = 44'(pref_base(p) >> 20);
      one[`TRV_CFG_PREF_LIMIT] = 44'(pref_base(p) >> 20);
      one[`TRV_CFG_CPL_TIMEOUT] = 32'(timeout);
      one[`TRV_CFG_MPS] = `TRV_MPS_256;
      one[`TRV_CFG_ERR_MODE] = 1'(mode);
      one[`TRV_CFG_MEM_EN] = 1'b1;
      cfg_all[p*`TRV_CFG_W+:`TRV_CFG_W] = one;
    end
  endtask

  // ==========================================================================
  // Expected outbound writes, computed from the byte enables
  // ==========================================================================
  typedef struct {
    int          port;
    logic [63:0] addr;
    int          len;
    logic [3:0]  fbe;
    logic [3:0]  lbe;
    logic [31:0] payload[$];
  } write_tlp_t;

  function automatic bit be_upper(input logic [3:0] be);
    return (be == 4'h8) || (be == 4'hc) || (be == 4'he) || (be == 4'hf);
  endfunction

  function automatic bit be_lower(input logic [3:0] be);
    return (be == 4'h1) || (be == 4'h3) || (be == 4'h7) || (be == 4'hf);
  endfunction

  // Walks the DWs of every beat in address order and cuts a TLP at every
  // disabled DW, every partial DW that cannot sit inside a TLP, and every
  // maximum payload boundary. Narrow beats are never joined.
  function automatic void expect_writes(input int port, input logic [47:0] addr, input int size,
                                        input logic [511:0] data[$], input logic [63:0] strb[$],
                                        input int mps_bytes, ref write_tlp_t out[$]);
    logic [63:0] dw_addr[$];
    logic [3:0] dw_be[$];
    logic [31:0] dw_data[$];
    bit dw_break[$];
    logic [47:0] beat_addr;
    int i;
    beat_addr = addr;
    for (int b = 0; b < data.size(); b++) begin
      logic [47:0] block;
      block = {beat_addr[47:6], 6'd0};
      for (int d = 0; d < 16; d++) begin
        dw_addr.push_back(64'(block) + 64'(4 * d));
        dw_be.push_back(strb[b][4*d+:4]);
        dw_data.push_back(data[b][32*d+:32]);
        dw_break.push_back((d == 0) && ((size < 6) || ((block % mps_bytes) == 0)));
      end
      beat_addr = (beat_addr & ~((48'd1 << size) - 48'd1)) + (48'd1 << size);
    end
    i = 0;
    while (i < dw_addr.size()) begin
      write_tlp_t t;
      int j;
      if (dw_be[i] == 4'h0) begin
        i++;
        continue;
      end
      t.port = port;
      t.addr = dw_addr[i];
      t.fbe = dw_be[i];
      t.payload = {};
      t.payload.push_back(dw_data[i]);
      j = i + 1;
      if (be_upper(dw_be[i])) begin
        while ((j < dw_addr.size()) && !dw_break[j] && (dw_be[j] == 4'hf)) begin
          t.payload.push_back(dw_data[j]);
          j++;
        end
        if ((j < dw_addr.size()) && !dw_break[j] && (dw_be[j] != 4'h0) && be_lower(dw_be[j])) begin
          t.payload.push_back(dw_data[j]);
          j++;
        end
      end
      t.len = t.payload.size();
      t.lbe = (t.len == 1) ? 4'h0 : dw_be[j-1];
      out.push_back(t);
      i = j;
    end
  endfunction

  // ==========================================================================
  // Request stream capture
  // ==========================================================================
  typedef struct {
    int          port;
    bit          np;
    logic [31:0] dw[$];
    longint      first_cycle;
  } tlp_t;

  tlp_t   posted_tlps         [$];
  longint np_first_cycle      [P];
  tlp_t   np_tlps             [P] [$];
  int     np_count            [P];
  tlp_t   building;
  longint cfgwr_cycle         [P];
  bit     in_tlp = 0;
  int     txr_ready_pct = 100;

  always @(posedge clk) begin
    if (rst_n && txr_valid && txr_ready) begin
      int last;
      if (txr_sop) begin
        check(!in_tlp, "txr sop inside a TLP");
        building.port = int'(txr_port);
        building.np = txr_np;
        building.dw = {};
        building.first_cycle = cycle;
        in_tlp = 1;
      end else begin
        check(in_tlp, "txr beat outside a TLP");
        check(int'(txr_port) == building.port, "txr_port changed inside a TLP");
        check(txr_np == building.np, "txr_np changed inside a TLP");
      end
      last = txr_eop ? int'(txr_last_dw) : 15;
      for (int d = 0; d <= last; d++) building.dw.push_back(txr_data[32*d+:32]);
      if (txr_eop) begin
        in_tlp = 0;
        if (building.np && (building.dw[0][31:24] == {`TRV_FMT_3DW_DATA, `TRV_TYPE_CFG0}))
          cfgwr_cycle[building.port] = cycle;
        if (building.np) begin
          np_tlps[building.port].push_back(building);
          np_count[building.port]++;
          np_first_cycle[building.port] = building.first_cycle;
        end else posted_tlps.push_back(building);
      end
    end
  end

  always @(negedge clk) txr_ready <= ($urandom_range(99) < txr_ready_pct);

  // ==========================================================================
  // Root port header model
  // ==========================================================================
  int cfg_writes = 0;
  logic [31:0] cfg_last_write;
  logic [3:0] cfg_last_be;
  logic [9:0] cfg_last_reg;
  logic [1:0] cfg_last_dev;

  always @(negedge clk) cfg_req_ready <= ($urandom_range(3) != 0);

  always @(posedge clk) begin
    cfg_rsp_valid <= 1'b0;
    if (rst_n && cfg_req_valid && cfg_req_ready) begin
      cfg_rsp_valid <= 1'b1;
      cfg_rsp_data  <= header_word(cfg_req_dev, cfg_req_reg);
      if (cfg_req_write) begin
        cfg_writes++;
        cfg_last_write = cfg_req_data;
        cfg_last_be = cfg_req_be;
        cfg_last_reg = cfg_req_reg;
        cfg_last_dev = cfg_req_dev;
      end
    end
  end

  // ==========================================================================
  // Completer model: one process per port answers its non-posted TLPs
  // ==========================================================================
  typedef enum int {
    CPL_NORMAL,
    CPL_UR,
    CPL_CA,
    CPL_POISON,
    CPL_POISON_SECOND,
    CPL_BAD_COUNT,
    CPL_DROP,
    CPL_LATE_FAIL
  } cpl_kind_t;

  typedef struct {
    logic [`TRV_IBD_W-1:0] desc;
    longint                ready_cycle;
  } rel_item_t;

  rel_item_t rel_queue           [P] [$];
  int        reset_epoch = 0;
  int        unexpected_cpls = 0;
  int        extra_delay         [P];
  cpl_kind_t next_kind           [P];
  int        rel_delay_max = 6;
  int        hung_port = -1;
  bit        hold_new          [P];
  int        answered_tlps = 0;

  function automatic int lead_bytes(input logic [3:0] be);
    if (be[0]) return 0;
    if (be[1]) return 1;
    if (be[2]) return 2;
    return 3;
  endfunction

  function automatic int trail_bytes(input logic [3:0] be);
    if (be[3]) return 0;
    if (be[2]) return 1;
    if (be[1]) return 2;
    return 3;
  endfunction

  // FINAL of a completion descriptor: the byte count does not exceed the
  // payload bytes from the lower address, a length of zero being 1024 DW
  function automatic bit final_bytes(input logic [`TRV_IBD_W-1:0] d);
    int dwords;
    dwords = (d[`TRV_IBD_LEN] == 10'd0) ? 1024 : int'(d[`TRV_IBD_LEN]);
    return int'(d[`TRV_IBD_BYTECNT]) <= 4 * dwords - int'(d[`TRV_IBD_LOWADDR] & 7'h03);
  endfunction

  task automatic drive_completion(input int p, input logic [7:0] tag, input logic [2:0] status,
                                  input bit poisoned, input bit with_data, input bit ok,
                                  input logic [63:0] lo_addr, input int bytes, input int bytecnt,
                                  input logic [31:0] cfg_word, input bit is_cfg);
    logic [`TRV_IBD_W-1:0] d;
    int first_block;
    int last_block;
    int len_dw;
    int epoch;
    d = '0;
    epoch = reset_epoch;

    // The receive side drops a completion that is not expected
    if (!tag_pending[p*TAGS+int'(tag[`TRV_TAG_IDX_W-1:0])] ||
        (tag_gen[(p*TAGS+int'(tag[`TRV_TAG_IDX_W-1:0]))*`TRV_TAG_GEN_W+:`TRV_TAG_GEN_W] !=
         tag[`TRV_TAG_W-1:`TRV_TAG_IDX_W])) begin
      unexpected_cpls++;
      return;
    end
    if (with_data) begin
      if (is_cfg) begin
        first_block = 0;
        last_block  = 0;
      end else begin
        first_block = int'(lo_addr >> 6);
        last_block  = int'((lo_addr + 64'(bytes) - 1) >> 6);
      end
      for (int b = first_block; b <= last_block; b++) begin
        logic [511:0] line;
        line = '0;
        if (is_cfg) line[31:0] = cfg_word;
        else
          for (int k = 0; k < 64; k++) begin
            logic [63:0] a;
            a = 64'(b) * 64 + 64'(k);
            if ((a >= lo_addr) && (a < lo_addr + 64'(bytes))) line[8*k+:8] = mem_byte(a);
          end
        @(negedge clk);
        if (epoch != reset_epoch) return;
        cpl_wr_valid[p] = 1'b1;
        cpl_wr_data[p*512+:512] = line;
        @(negedge clk);
        cpl_wr_valid[p] = 1'b0;
        if ($urandom_range(3) == 0) @(negedge clk);
      end
    end
    len_dw = with_data ? (int'(lo_addr[1:0]) + bytes + 3) / 4 : 0;
    d[`TRV_IBD_CLASS] = `TRV_CLASS_CPL;
    d[`TRV_IBD_TAG] = tag;
    d[`TRV_IBD_STATUS] = status;
    d[`TRV_IBD_EP] = poisoned;
    d[`TRV_IBD_LEN] = 10'(len_dw);
    d[`TRV_IBD_BYTECNT] = 13'(bytecnt);
    d[`TRV_IBD_LOWADDR] = is_cfg ? 7'd0 : lo_addr[6:0];
    d[`TRV_IBD_DATA] = with_data;
    d[`TRV_IBD_FINAL] = final_bytes(d);

    // Arrival at eop, with the tag checked again
    @(negedge clk);
    if (epoch != reset_epoch) return;
    if (ok && !tag_pending[p*TAGS+int'(tag[`TRV_TAG_IDX_W-1:0])]) begin
      unexpected_cpls++;
      ok = 0;
    end
    cpl_arrive_valid[p] = ok;
    cpl_arrive_desc[p*`TRV_IBD_W+:`TRV_IBD_W] = d;
    @(negedge clk);
    cpl_arrive_valid[p] = 1'b0;

    // The ordering engine takes a completion only with room in its queue
    while (ok && (rel_queue[p].size() >= CPL_QUEUE) && (epoch == reset_epoch)) @(negedge clk);
    if (epoch != reset_epoch) return;
    cpl_end_valid[p] = 1'b1;
    cpl_end_ok[p] = ok;
    @(negedge clk);
    cpl_end_valid[p] = 1'b0;
    cpl_end_ok[p] = 1'b0;
    if (!ok) return;
    rel_queue[p].push_back('{desc: d, ready_cycle: cycle + $urandom_range(rel_delay_max)});
  endtask

  task automatic completer(input int p);
    forever begin
      tlp_t t;
      logic [7:0] fmt_type;
      logic [7:0] tag;
      cpl_kind_t kind;
      bit held;
      while (np_tlps[p].size() == 0) @(posedge clk);
      t = np_tlps[p].pop_front();
      held = hold_new[p];
      repeat ($urandom_range(8, 2) + ((p == slow_port) ? 60 : 0) + extra_delay[p]) @(posedge clk);
      fmt_type = t.dw[0][31:24];
      tag = t.dw[1][15:8];
      kind = next_kind[p];
      next_kind[p] = CPL_NORMAL;
      answered_tlps++;
      if ((kind == CPL_DROP) || (p == hung_port) || held) continue;
      if (fmt_type[4:0] == `TRV_TYPE_MEM) begin
        logic [63:0] a;
        int len;
        int bytes;
        logic [63:0] cursor;
        int remaining;
        int chunks;
        len = (t.dw[0][9:0] == 0) ? 1024 : int'(t.dw[0][9:0]);
        a = (fmt_type[7:5] == `TRV_FMT_4DW) ? {t.dw[2], t.dw[3][31:2], 2'b00} :
            {32'd0, t.dw[2][31:2], 2'b00};
        if (len == 1) bytes = 4 - lead_bytes(t.dw[1][3:0]) - trail_bytes(t.dw[1][3:0]);
        else bytes = 4 * len - lead_bytes(t.dw[1][3:0]) - trail_bytes(t.dw[1][7:4]);
        cursor = a + 64'(lead_bytes(t.dw[1][3:0]));
        remaining = bytes;
        if (kind == CPL_UR || kind == CPL_CA) begin
          drive_completion(p, tag, (kind == CPL_UR) ? `TRV_CPL_UR : `TRV_CPL_CA, 0, 0, 1, cursor, 0,
                           remaining, 0, 0);
          continue;
        end
        // Split on 128-byte boundaries
        chunks = 0;
        while (remaining > 0) begin
          int chunk;
          chunk = int'(64'd128 - (cursor % 64'd128));
          if (chunk > remaining) chunk = remaining;
          drive_completion(p, tag, `TRV_CPL_SC,
                           (kind == CPL_POISON) || ((kind == CPL_POISON_SECOND) && (chunks == 1)),
                           1, !(kind == CPL_LATE_FAIL), cursor, chunk,
                           remaining + (((kind == CPL_BAD_COUNT) && (chunks == 1)) ? 4 : 0), 0, 0);
          chunks++;
          if (kind == CPL_LATE_FAIL) break;
          cursor += 64'(chunk);
          remaining -= chunk;
        end
      end else if (fmt_type[7:5] == `TRV_FMT_3DW) begin
        logic [31:0] word;
        word = device_cfg(t.dw[2][31:24], t.dw[2][23:19], t.dw[2][18:16], t.dw[2][11:2]);
        if (kind == CPL_UR) drive_completion(p, tag, `TRV_CPL_UR, 0, 0, 1, 0, 0, 4, 0, 1);
        else drive_completion(p, tag, `TRV_CPL_SC, 0, 1, 1, 0, 4, 4, word, 1);
      end else begin
        drive_completion(p, tag, (kind == CPL_UR) ? `TRV_CPL_UR : `TRV_CPL_SC, 0, 0, 1, 0, 0, 4, 0,
                         1);
      end
    end
  endtask

  // Release in per-port arrival order, ports interleaved at random
  longint rel_fire_cycle;

  initial begin
    forever begin
      int candidates[$];
      @(posedge clk);
      candidates = {};
      for (int p = 0; p < P; p++)
      if ((rel_queue[p].size() != 0) && (rel_queue[p][0].ready_cycle <= cycle))
        candidates.push_back(p);
      if (candidates.size() != 0) begin
        int p;
        p = candidates[$urandom_range(candidates.size()-1)];
        @(negedge clk);
        rel_valid = 1'b1;
        rel_port  = 2'(p);
        rel_desc  = rel_queue[p][0].desc;
        #1;
        while (!rel_ready && rst_n) begin
          @(negedge clk);
          #1;
        end
        rel_fire_cycle = cycle;
        @(negedge clk);
        rel_valid = 1'b0;
        if (rel_queue[p].size() != 0) void'(rel_queue[p].pop_front());
      end
    end
  end

  // ==========================================================================
  // s_axi master
  // ==========================================================================
  typedef struct {
    logic [1:0]   resp;
    logic [511:0] data[$];
    logic [1:0]   beat_resp[$];
    longint       last_cycle;
    longint       first_cycle;
  } read_result_t;

  read_result_t       read_results     [256] [$];
  logic         [1:0] write_results    [256] [$];
  longint             ar_cycle;
  longint             aw_cycle;
  int                 rready_pct = 100;
  int                 bready_pct = 100;
  read_result_t       collecting       [256];

  always @(negedge clk) begin
    s_axi_rready <= ($urandom_range(99) < rready_pct);
    s_axi_bready <= ($urandom_range(99) < bready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && s_axi_rvalid && s_axi_rready) begin
      if (collecting[s_axi_rid].data.size() == 0) collecting[s_axi_rid].first_cycle = cycle;
      collecting[s_axi_rid].data.push_back(s_axi_rdata);
      collecting[s_axi_rid].beat_resp.push_back(s_axi_rresp);
      if (s_axi_rlast) begin
        collecting[s_axi_rid].resp = s_axi_rresp;
        collecting[s_axi_rid].last_cycle = cycle;
        read_results[s_axi_rid].push_back(collecting[s_axi_rid]);
        collecting[s_axi_rid].data = {};
        collecting[s_axi_rid].beat_resp = {};
      end
    end
    if (rst_n && s_axi_bvalid && s_axi_bready) write_results[s_axi_bid].push_back(s_axi_bresp);
  end

  task automatic send_ar(input logic [7:0] id, input logic [47:0] addr, input int size,
                         input int len, input logic [1:0] burst = `TRV_AXI_BURST_INCR);
    @(negedge clk);
    s_axi_arid = id;
    s_axi_araddr = addr;
    s_axi_arsize = 3'(size);
    s_axi_arlen = 8'(len);
    s_axi_arburst = burst;
    s_axi_arvalid = 1'b1;
    #1;
    while (!s_axi_arready) begin
      @(negedge clk);
      #1;
    end
    ar_cycle = cycle;
    @(negedge clk);
    s_axi_arvalid = 1'b0;
  endtask

  task automatic send_aw(input logic [7:0] id, input logic [47:0] addr, input int size,
                         input int len, input logic [1:0] burst = `TRV_AXI_BURST_INCR);
    @(negedge clk);
    s_axi_awid = id;
    s_axi_awaddr = addr;
    s_axi_awsize = 3'(size);
    s_axi_awlen = 8'(len);
    s_axi_awburst = burst;
    s_axi_awvalid = 1'b1;
    #1;
    while (!s_axi_awready) begin
      @(negedge clk);
      #1;
    end
    aw_cycle = cycle;
    @(negedge clk);
    s_axi_awvalid = 1'b0;
  endtask

  task automatic send_w(input logic [511:0] data[$], input logic [63:0] strb[$]);
    @(negedge clk);
    for (int b = 0; b < data.size(); b++) begin
      s_axi_wdata  = data[b];
      s_axi_wstrb  = strb[b];
      s_axi_wlast  = (b == data.size() - 1);
      s_axi_wvalid = 1'b1;
      #1;
      while (!s_axi_wready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      s_axi_wvalid = 1'b0;
      if ($urandom_range(4) == 0) @(negedge clk);
    end
  endtask

  task automatic wait_read(input logic [7:0] id, output read_result_t r, input int limit = 5000);
    int n;
    n = 0;
    while ((read_results[id].size() == 0) && (n < limit)) begin
      @(posedge clk);
      n++;
    end
    if (read_results[id].size() == 0) begin
      fail($sformatf("no R for id %0d", id));
      r.resp = 2'bxx;
      r.data = {};
      return;
    end
    r = read_results[id].pop_front();
  endtask

  task automatic wait_write(input logic [7:0] id, output logic [1:0] resp, input int limit = 5000);
    int n;
    n = 0;
    while ((write_results[id].size() == 0) && (n < limit)) begin
      @(posedge clk);
      n++;
    end
    if (write_results[id].size() == 0) begin
      fail($sformatf("no B for id %0d", id));
      resp = 2'bxx;
      return;
    end
    resp = write_results[id].pop_front();
  endtask

  // ==========================================================================
  // Checks of one transaction
  // ==========================================================================
  // Beats of one read in consecutive cycles while RREADY stays high
  task automatic check_beat_rate(input read_result_t r, input int len, input string what);
    if (rready_pct == 100)
      check(r.last_cycle - r.first_cycle == longint'(len), $sformatf(
            "%s: %0d R beats over %0d cycles", what, len + 1, r.last_cycle - r.first_cycle + 1));
  endtask

  // Expected R data bytes for a memory read, checked only inside the range
  task automatic check_mem_read(input read_result_t r, input logic [47:0] addr, input int size,
                                input int len, input string what);
    logic [47:0] beat_addr;
    check(r.data.size() == len + 1, $sformatf(
          "%s: %0d R beats, expected %0d", what, r.data.size(), len + 1));
    beat_addr = addr;
    for (int b = 0; b < r.data.size(); b++) begin
      logic [47:0] lo;
      logic [47:0] hi;
      lo = beat_addr;
      hi = (beat_addr & ~((48'd1 << size) - 48'd1)) + (48'd1 << size);
      for (logic [47:0] a = lo; a < hi; a++) begin
        if (r.data[b][8*a[5:0]+:8] !== mem_byte(64'(a))) begin
          fail($sformatf(
               "%s: beat %0d byte %h is %h, expected %h",
               what,
               b,
               a,
               r.data[b][8*a[5:0]+:8],
               mem_byte(
                   64'(a)
               )
               ));
          return;
        end
      end
      check(r.beat_resp[b] == `TRV_AXI_RESP_OKAY, {what, ": RRESP"});
      beat_addr = hi;
    end
  endtask

  task automatic check_fill(input read_result_t r, input int beats, input logic [1:0] resp,
                            input logic [31:0] word, input string what);
    check(r.data.size() == beats, $sformatf(
          "%s: %0d beats, expected %0d", what, r.data.size(), beats));
    for (int b = 0; b < r.data.size(); b++) begin
      check(r.beat_resp[b] == resp, $sformatf(
            "%s: beat %0d RRESP %0d, expected %0d", what, b, r.beat_resp[b], resp));
      if (resp == `TRV_AXI_RESP_OKAY)
        check(r.data[b] == {16{word}}, $sformatf("%s: beat %0d data %h", what, b, r.data[b][31:0]));
    end
  endtask

  // Header of a memory read TLP
  task automatic check_mrd(input tlp_t t, input int port, input logic [47:0] addr, input int bytes,
                           input string what);
    bit is64;
    int len;
    logic [3:0] fbe;
    logic [3:0] lbe;
    int last;
    logic [63:0] a;
    is64 = (addr[47:32] != 0);
    last = int'(addr[1:0]) + bytes - 1;
    len  = last / 4 + 1;
    fbe  = 4'hf << addr[1:0];
    lbe  = 4'hf >> (3 - (last % 4));
    if (len == 1) begin
      fbe = fbe & lbe;
      lbe = 4'h0;
    end
    check(t.port == port, {what, ": port"});
    check(t.np, {what, ": np"});
    check(t.dw.size() == (is64 ? 4 : 3), $sformatf("%s: %0d DWs", what, t.dw.size()));
    check(t.dw[0][31:29] == (is64 ? `TRV_FMT_4DW : `TRV_FMT_3DW), {what, ": fmt"});
    check(t.dw[0][28:24] == `TRV_TYPE_MEM, {what, ": type"});
    check(t.dw[0][23:10] == 0, {what, ": TC, attributes"});
    check(int'(t.dw[0][9:0]) == len, $sformatf(
          "%s: length %0d, expected %0d", what, t.dw[0][9:0], len));
    check(t.dw[1][31:16] == {8'h00, 5'(port), 3'b000}, {what, ": requester ID"});
    check(t.dw[1][3:0] == fbe && t.dw[1][7:4] == lbe, $sformatf(
          "%s: BE %h/%h, expected %h/%h", what, t.dw[1][3:0], t.dw[1][7:4], fbe, lbe));
    a = is64 ? {t.dw[2], t.dw[3]} : {32'd0, t.dw[2]};
    check(a == {16'd0, addr[47:2], 2'b00}, $sformatf("%s: address %h", what, a));
  endtask

  task automatic check_writes(input write_tlp_t exp[$], input string what);
    int n;
    n = 0;
    while ((posted_tlps.size() < exp.size()) && (n < 2000)) begin
      @(posedge clk);
      n++;
    end
    check(posted_tlps.size() == exp.size(), $sformatf(
          "%s: %0d MWr TLPs, expected %0d", what, posted_tlps.size(), exp.size()));
    foreach (exp[i]) begin
      tlp_t t;
      bit   is64;
      int   hdr;
      if (posted_tlps.size() == 0) return;
      t = posted_tlps.pop_front();
      is64 = (exp[i].addr[63:32] != 0);
      hdr = is64 ? 4 : 3;
      check(t.port == exp[i].port, $sformatf(
            "%s: TLP %0d port %0d, expected %0d, address %h",
            what,
            i,
            t.port,
            exp[i].port,
            exp[i].addr
            ));
      check(t.dw[0][31:29] == (is64 ? `TRV_FMT_4DW_DATA : `TRV_FMT_3DW_DATA), $sformatf(
            "%s: TLP %0d fmt", what, i));
      check(t.dw[0][28:24] == `TRV_TYPE_MEM, {what, ": type"});
      check(int'(t.dw[0][9:0]) == exp[i].len, $sformatf(
            "%s: TLP %0d length %0d, expected %0d", what, i, t.dw[0][9:0], exp[i].len));
      check(t.dw[1] == {8'h00, 5'(exp[i].port), 3'b000, 8'h00, exp[i].lbe, exp[i].fbe}, $sformatf(
            "%s: TLP %0d DW1 %h", what, i, t.dw[1]));
      if (is64) check({t.dw[2], t.dw[3]} == exp[i].addr, $sformatf("%s: TLP %0d address", what, i));
      else
        check(t.dw[2] == exp[i].addr[31:0], $sformatf(
              "%s: TLP %0d address %h, expected %h", what, i, t.dw[2], exp[i].addr[31:0]));
      check(t.dw.size() == hdr + exp[i].len, $sformatf("%s: TLP %0d size %0d", what, i, t.dw.size()
            ));
      for (int d = 0; d < exp[i].len && hdr + d < t.dw.size(); d++)
      check(t.dw[hdr+d] == exp[i].payload[d], $sformatf("%s: TLP %0d payload DW %0d", what, i, d));
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  function automatic logic [511:0] random_line();
    logic [511:0] v;
    for (int k = 0; k < 16; k++) v[32*k+:32] = $urandom();
    return v;
  endfunction

  task automatic write_case(input string what, input int port, input logic [47:0] addr,
                            input int size, input int len, input logic [63:0] strb_in[$] = {});
    logic [511:0] data[$];
    logic [63:0] strb[$];
    write_tlp_t exp[$];
    logic [1:0] resp;
    logic [47:0] beat_addr;
    logic [7:0] id;
    id = 8'($urandom_range(255));
    beat_addr = addr;
    for (int b = 0; b <= len; b++) begin
      logic [63:0] s;
      logic [47:0] hi;
      data.push_back(random_line());
      hi = (beat_addr & ~((48'd1 << size) - 48'd1)) + (48'd1 << size);
      s  = '0;
      for (logic [47:0] a = beat_addr; a < hi; a++) s[a[5:0]] = 1'b1;
      if (strb_in.size() > b) s = s & strb_in[b];
      strb.push_back(s);
      beat_addr = hi;
    end
    expect_writes(port, addr, size, data, strb, 256, exp);
    fork
      send_aw(id, addr, size, len);
      send_w(data, strb);
    join
    wait_write(id, resp);
    check(resp == `TRV_AXI_RESP_OKAY, {what, ": BRESP"});
    check_writes(exp, what);
  endtask

  task automatic read_case(input string what, input int port, input logic [47:0] addr,
                           input int size, input int len, input bit report = 1);
    read_result_t r;
    logic [7:0] id;
    longint ar_at;
    id = 8'($urandom_range(255));
    send_ar(id, addr, size, len);
    ar_at = ar_cycle;
    wait_read(id, r);
    check_mem_read(r, addr, size, len, what);
    check_beat_rate(r, len, what);
    if (report)
      $display(
          "  %s: AR to R last %0d cycles, last release to first R %0d cycles",
          what,
          r.last_cycle - ar_at,
          r.first_cycle - rel_fire_cycle
      );
  endtask

  // Waits for the request TLP answered_at_start the completer takes it
  task automatic mmio_latency(input int port, input logic [47:0] addr);
    read_result_t r;
    longint ar_at;
    longint tlp_at;
    int n;
    int answered_at_start;
    answered_at_start = answered_tlps;
    send_ar(8'h42, addr, 2, 0);
    ar_at = ar_cycle;
    n = 0;
    while ((np_tlps[port].size() == 0) && (answered_tlps == answered_at_start) && (n < 100)) begin
      @(posedge clk);
      n++;
    end
    if (np_tlps[port].size() != 0) check_mrd(np_tlps[port][0], port, addr, 4, "mmio read TLP");
    tlp_at = np_first_cycle[port];
    wait_read(8'h42, r);
    check_mem_read(r, addr, 2, 0, "mmio read");
    $display(
        "  mmio read port %0d: AR handshake to txr first beat %0d cycles, release to R valid %0d cycles",
        port, tlp_at - ar_at, r.first_cycle - rel_fire_cycle);
    check(tlp_at - ar_at <= 6, "AR to txr over 6 cycles");
    check(r.first_cycle - rel_fire_cycle <= 4, "release to R over 4 cycles");
  endtask

  task automatic local_read_case(input string what, input logic [47:0] addr, input int size,
                                 input int len, input logic [1:0] resp, input logic [31:0] word,
                                 input logic [1:0] burst = `TRV_AXI_BURST_INCR);
    read_result_t r;
    send_ar(8'h11, addr, size, len, burst);
    wait_read(8'h11, r);
    check_fill(r, len + 1, resp, word, what);
    check_beat_rate(r, len, what);
  endtask

  task automatic local_write_case(input string what, input logic [47:0] addr, input int len,
                                  input logic [1:0] expect_resp);
    logic [511:0] data [$];
    logic [ 63:0] strb [$];
    logic [  1:0] resp;
    for (int b = 0; b <= len; b++) begin
      data.push_back(random_line());
      strb.push_back('1);
    end
    fork
      send_aw(8'h21, addr, 6, len);
      send_w(data, strb);
    join
    wait_write(8'h21, resp);
    check(resp == expect_resp, $sformatf("%s: BRESP %0d, expected %0d", what, resp, expect_resp));
  endtask

  task automatic config_read_case(input string what, input int port, input logic [7:0] bus,
                                  input logic [4:0] dev, input logic [9:0] dw, input bit type1,
                                  input cpl_kind_t kind = CPL_NORMAL);
    read_result_t r;
    tlp_t t;
    int n;
    next_kind[port] = kind;
    send_ar(8'h33, ecam_addr(bus, dev, 3'd0, dw), 2, 0);
    n = 0;
    while ((np_tlps[port].size() == 0) && (n < 50)) begin
      @(posedge clk);
      n++;
    end
    if (np_tlps[port].size() != 0) begin
      t = np_tlps[port][0];
      check(t.dw.size() == 3, {what, ": CfgRd size"});
      check(
          t.dw[0][31:24] == {`TRV_FMT_3DW, type1 ? `TRV_TYPE_CFG1 : `TRV_TYPE_CFG0} &&
            t.dw[0][9:0] == 1,
          $sformatf("%s: CfgRd DW0 %h", what, t.dw[0]));
      check(t.dw[1][31:16] == {8'h00, 5'(port), 3'b000} && t.dw[1][7:0] == 8'h0f, $sformatf(
            "%s: CfgRd DW1 %h", what, t.dw[1]));
      check(t.dw[2] == {bus, dev, 3'd0, 4'd0, dw, 2'b00}, $sformatf(
            "%s: CfgRd DW2 %h", what, t.dw[2]));
    end
    wait_read(8'h33, r);
    check_fill(r, 1, `TRV_AXI_RESP_OKAY, (kind == CPL_NORMAL) ? device_cfg(bus, dev, 3'd0, dw
               ) : 32'hffff_ffff, what);
  endtask

  task automatic config_write_case(input string what, input int port, input logic [7:0] bus,
                                   input logic [4:0] dev, input logic [9:0] dw, input bit type1);
    logic [511:0] data[$];
    logic [63:0] strb[$];
    logic [1:0] resp;
    tlp_t t;
    int n;
    logic [47:0] addr;
    addr = ecam_addr(bus, dev, 3'd0, dw);
    data.push_back(random_line());
    strb.push_back(64'h0000_0000_0000_000c << (4 * addr[5:2]));
    fork
      send_aw(8'h44, addr, 2, 0);
      send_w(data, strb);
    join
    n = 0;
    while ((np_tlps[port].size() == 0) && (n < 50)) begin
      @(posedge clk);
      n++;
    end
    if (np_tlps[port].size() != 0) begin
      t = np_tlps[port][0];
      check(t.dw.size() == 4, {what, ": CfgWr size"});
      check(t.dw[0][31:24] == {`TRV_FMT_3DW_DATA, type1 ? `TRV_TYPE_CFG1 : `TRV_TYPE_CFG0},
            $sformatf("%s: CfgWr DW0 %h", what, t.dw[0]));
      check(t.dw[1][3:0] == 4'hc && t.dw[1][7:4] == 4'h0, {what, ": CfgWr BE"});
      check(t.dw[2] == {bus, dev, 3'd0, 4'd0, dw, 2'b00}, {what, ": CfgWr DW2"});
      check(t.dw[3] == data[0][32*addr[5:2]+:32], {what, ": CfgWr data"});
    end
    wait_write(8'h44, resp);
    check(resp == `TRV_AXI_RESP_OKAY, {what, ": BRESP"});
  endtask


  // ==========================================================================
  // Concurrent traffic with shared IDs
  // ==========================================================================
  typedef struct {
    logic [47:0] addr;
    int          size;
    int          len;
  } read_expect_t;

  semaphore     ar_lock = new(1);
  semaphore     aw_lock = new(1);
  read_expect_t read_expect      [256] [$];
  int           write_expect     [256];
  write_tlp_t   posted_expect    [  $];
  int           slow_port = -1;
  int           threads_done;

  // Everything happens under the channel lock, so concurrent callers never
  // share a half-built request
  task automatic concurrent_read();
    read_expect_t e;
    logic [7:0] id;
    int port;
    ar_lock.get(1);
    id = 8'($urandom_range(5));
    port = $urandom_range(P - 1);
    e.size = ($urandom_range(3) == 0) ? 2 : 6;
    e.len = (e.size == 6) ? $urandom_range(7) : $urandom_range(3);
    e.addr = mem_base(port) + 48'($urandom_range(255)) * 4096 + 48'($urandom_range(56)) * 64;
    if (e.size == 2) e.addr = e.addr + 48'(4 * $urandom_range(15));
    read_expect[id].push_back(e);
    send_ar(id, e.addr, e.size, e.len);
    ar_lock.put(1);
  endtask

  task automatic concurrent_write();
    logic [511:0] data[$];
    logic [63:0] strb[$];
    logic [47:0] addr;
    logic [7:0] id;
    int port;
    int len;
    aw_lock.get(1);
    data = {};
    strb = {};
    id   = 8'($urandom_range(5));
    port = $urandom_range(P - 1);
    len  = $urandom_range(5);
    addr = mem_base(port) + 48'($urandom_range(255)) * 4096 + 48'($urandom_range(56)) * 64;
    for (int b = 0; b <= len; b++) begin
      data.push_back(random_line());
      strb.push_back(($urandom_range(3) == 0) ? {$urandom(), $urandom()} : 64'hffff_ffff_ffff_ffff);
    end
    expect_writes(port, addr, 6, data, strb, 256, posted_expect);
    write_expect[id]++;
    fork
      send_aw(id, addr, 6, len);
      send_w(data, strb);
    join
    aw_lock.put(1);
  endtask

  // R results of one ID must come back in AR order
  task automatic drain_concurrent(input int limit);
    int n;
    int pending;
    n = 0;
    do begin
      pending = 0;
      for (int id = 0; id < 256; id++) begin
        while ((read_results[id].size() != 0) && (read_expect[id].size() != 0)) begin
          read_result_t r;
          read_expect_t e;
          r = read_results[id].pop_front();
          e = read_expect[id].pop_front();
          check_mem_read(r, e.addr, e.size, e.len, $sformatf("concurrent read id %0d", id));
        end
        while ((write_results[id].size() != 0) && (write_expect[id] != 0)) begin
          logic [1:0] resp;
          resp = write_results[id].pop_front();
          write_expect[id]--;
          check(resp == `TRV_AXI_RESP_OKAY, $sformatf("concurrent write id %0d BRESP", id));
        end
        pending += read_expect[id].size() + write_expect[id];
      end
      @(posedge clk);
      n++;
    end while ((pending != 0) && (n < limit));
    check(pending == 0, $sformatf("%0d concurrent answers missing", pending));
    check_writes(posted_expect, "concurrent writes");
    posted_expect = {};
  endtask


  // ==========================================================================
  // Requests held behind a port that never answers
  // ==========================================================================
  longint cto_cycle[P];

  always @(posedge clk) for (int p = 0; p < P; p++) if (rst_n && trig_cto[p]) cto_cycle[p] = cycle;

  // Last W handshake
  longint w_cycle;

  always @(posedge clk) if (rst_n && s_axi_wvalid && s_axi_wready) w_cycle = cycle;

  // A 4-byte write whose TLP is expected in posted_expect; returns the AW cycle
  task automatic doorbell(input logic [7:0] id, input int port, input int slot,
                          output longint at);
    logic [511:0] data[$];
    logic [63:0] strb[$];
    logic [47:0] addr;
    addr = mem_base(port) + 48'h8000 + 48'(4 * slot);
    data = {random_line()};
    strb = {64'hf << (4 * addr[5:2])};
    expect_writes(port, addr, 6, data, strb, 256, posted_expect);
    fork
      send_aw(id, addr, 2, 0);
      send_w(data, strb);
    join
    at = aw_cycle;
  endtask

  task automatic config_write_start(input logic [7:0] id, input int port);
    logic [511:0] data[$];
    logic [63:0] strb[$];
    data = {random_line()};
    strb = {64'hf};
    fork
      send_aw(id, ecam_addr(sec_bus(port), 5'd0, 3'd0, 10'd0), 2, 0);
      send_w(data, strb);
    join
  endtask

  // Reads that can wait on one port in a side queue: the 2 own entries of
  // its wait class and the 6 shared ones
  localparam int CLASS_READS = 2 + 6;

  // Port 1 hangs on a read of ID 5, and reads of ID 5 to ports 2 and 3
  // follow it. Port 1 owes their ID's response, so all count against port 1
  // alone.
  task automatic park_behind_hung_port(input int count);
    hung_port = 1;
    cto_cycle[1] = 0;
    send_ar(8'h05, mem_base(1) + 48'h40, 6, 0);
    for (int k = 0; k < count; k++) begin
      read_expect_t e;
      e.addr = mem_base(2 + k % 2) + 48'h200 + 48'(64 * k);
      e.size = 6;
      e.len  = 0;
      read_expect[8'h05].push_back(e);
      send_ar(8'h05, e.addr, 6, 0);
    end
  endtask

  // Port 2 hangs with all its tags held by 4-byte reads of IDs 0 to 31. The
  // link of port 2 goes down one cycle after the first R beat of a long
  // answer of another ID (cycle 0), and the flush follows in cycle 1. Every
  // held read must be answered with the port's error response by cycle 100,
  // ahead of the rest of the long answer, which must then end whole.
  localparam int FLUSH_PORT = (P > 2) ? 2 : 1;
  localparam int FLUSH_BOUND = 100;

  task automatic flush_behind_answer(input string what, input logic [7:0] long_id,
                                     input logic [47:0] long_addr, input int long_size,
                                     input int long_len, input bit long_local, input int mode);
    read_result_t r;
    read_result_t long_r;
    longint start;
    longint trigger;
    longint first_flush;
    longint last_flush;
    program_config(mode, 8 * TIMEOUT);
    rready_pct = 100;
    hung_port = FLUSH_PORT;
    for (int id = 0; id < TAGS; id++)
    send_ar(8'(id), mem_base(FLUSH_PORT) + 48'h3000 + 48'(4 * id), 2, 0);
    start = cycle;
    while ((tag_pending[FLUSH_PORT*TAGS+:TAGS] != '1) && (cycle - start < 200)) @(posedge clk);
    check(tag_pending[FLUSH_PORT*TAGS+:TAGS] == '1, {what, ": tags of the hung port not all held"});

    // Trigger one cycle after the first beat of the long answer
    send_ar(long_id, long_addr, long_size, long_len);
    start = cycle;
    do begin
      @(negedge clk);
      #1;
    end while (!(s_axi_rvalid && s_axi_rready && (s_axi_rid == long_id)) && (cycle - start < 2000));
    @(negedge clk);
    trigger = cycle;
    @(negedge clk);
    flush[FLUSH_PORT] = 1'b1;
    port_running[FLUSH_PORT] = 1'b0;

    // Flush answers
    first_flush = 0;
    last_flush = 0;
    for (int id = 0; id < TAGS; id++) begin
      wait_read(8'(id), r, 2000);
      if (mode == 0) check_fill(r, 1, `TRV_AXI_RESP_SLVERR, 0, {what, ": flush answer"});
      else check_fill(r, 1, `TRV_AXI_RESP_OKAY, 32'hffff_ffff, {what, ": flush answer"});
      if ((first_flush == 0) || (r.last_cycle < first_flush)) first_flush = r.last_cycle;
      if (r.last_cycle > last_flush) last_flush = r.last_cycle;
    end
    $display("  %s: flush answers from cycle %0d to cycle %0d after the trigger", what,
             first_flush - trigger, last_flush - trigger);
    check(last_flush - trigger <= FLUSH_BOUND, $sformatf(
          "%s: last flush answer %0d cycles after the trigger", what, last_flush - trigger));

    // The long answer resumes after the flush answers and ends whole
    wait_read(long_id, long_r, 4000);
    if (long_local)
      check_fill(long_r, long_len + 1, `TRV_AXI_RESP_SLVERR, 0, {what, ": interrupted answer"});
    else check_mem_read(long_r, long_addr, long_size, long_len, {what, ": interrupted answer"});
    check(long_r.first_cycle < first_flush, {what, ": long answer began after the flush answers"});
    check(long_r.last_cycle > last_flush, {what, ": long answer ended before the flush answers"});

    // Clean up once the hung port has nothing left
    release_flush_port(what);
    check(read_results[long_id].size() == 0, {what, ": long answer given twice"});
  endtask

  // Port 1 answers a long read of ID 0x29 while it holds own_reads more
  // 4-byte reads of IDs 0x40 up unanswered, and port 2 hangs with all its
  // tags. Port 2 is contained after ten beats of the long answer, which is
  // paused for its flush answers, and port 1 is contained offset cycles after
  // port 2, so its flush finds the paused answer at the head of its own
  // queue. RREADY falls for hold cycles at the second trigger. The long
  // answer was decided at its last completion, before both triggers, so it
  // must end whole with its data, exactly once. Each held read gets exactly
  // one error answer, within the bound of its own port's trigger when RREADY
  // stays high.
  localparam int OWN_PORT = 1;
  localparam logic [7:0] PAUSED_ID = 8'h29;
  localparam logic [7:0] OWN_ID = 8'h40;
  localparam int PAUSE_BEATS = 10;

  // Second trigger before, during and after the flush answers of port 2,
  // and the offsets at which port 1 misses its bound behind the paused answer
  int own_offsets[7] = '{-6, 0, 3, 12, 20, 40, 75};
  int edge_offsets[2] = '{-6, 0};

  task automatic paused_port_flush(input string what, input int long_size, input int long_len,
                                   input int own_reads, input int offset, input int hold);
    read_result_t r;
    read_result_t long_r;
    logic [47:0] long_addr;
    longint start;
    longint first_beat;
    longint trigger;
    longint own_trigger;
    longint last_flush;
    longint last_own;
    int sent_before;
    program_config(0, 8 * TIMEOUT);
    rready_pct = 100;
    hung_port = FLUSH_PORT;
    for (int id = 0; id < TAGS; id++)
    send_ar(8'(id), mem_base(FLUSH_PORT) + 48'h3000 + 48'(4 * id), 2, 0);
    start = cycle;
    while ((tag_pending[FLUSH_PORT*TAGS+:TAGS] != '1) && (cycle - start < 200)) @(posedge clk);
    check(tag_pending[FLUSH_PORT*TAGS+:TAGS] == '1, {what, ": tags of the hung port not all held"});

    // Long read first in the answer queue of port 1, its completions held
    // back until the reads behind it are sent
    long_addr = mem_base(OWN_PORT) + 48'h1000 + 48'(1 << long_size);
    sent_before = np_count[OWN_PORT];
    extra_delay[OWN_PORT] = 60 + 4 * own_reads;
    send_ar(PAUSED_ID, long_addr, long_size, long_len);
    start = cycle;
    while (((np_count[OWN_PORT] == sent_before) || (np_tlps[OWN_PORT].size() != 0)) &&
           (cycle - start < 200))
      @(posedge clk);
    hold_new[OWN_PORT] = 1'b1;
    extra_delay[OWN_PORT] = 0;
    for (int k = 0; k < own_reads; k++)
    send_ar(8'(OWN_ID + k), mem_base(OWN_PORT) + 48'h6000 + 48'(64 * k), 2, 0);

    // Both triggers, counted from the first beat of the long answer
    start = cycle;
    do begin
      @(negedge clk);
      #1;
    end while (!(s_axi_rvalid && s_axi_rready && (s_axi_rid == PAUSED_ID)) && (cycle - start < 2000));
    first_beat = cycle;
    check($countones(tag_pending[OWN_PORT*TAGS+:TAGS]) == own_reads, $sformatf(
          "%s: %0d reads of port 1 held at the long answer, expected %0d", what,
          $countones(tag_pending[OWN_PORT*TAGS+:TAGS]), own_reads));
    trigger = first_beat + PAUSE_BEATS;
    own_trigger = trigger + offset;
    while ((cycle <= trigger) || (cycle <= own_trigger)) begin
      @(negedge clk);
      if (cycle == trigger + 1) begin
        flush[FLUSH_PORT] = 1'b1;
        port_running[FLUSH_PORT] = 1'b0;
      end
      if (cycle == own_trigger + 1) begin
        flush[OWN_PORT] = 1'b1;
        port_running[OWN_PORT] = 1'b0;
        if (hold != 0) rready_pct = 0;
      end
    end
    if (hold != 0) begin
      repeat (hold) @(negedge clk);
      rready_pct = 100;
    end

    // Error answers of both ports
    last_flush = 0;
    for (int id = 0; id < TAGS; id++) begin
      wait_read(8'(id), r, 2000);
      check_fill(r, 1, `TRV_AXI_RESP_SLVERR, 0, {what, ": flush answer of port 2"});
      if (r.last_cycle > last_flush) last_flush = r.last_cycle;
    end
    last_own = 0;
    for (int k = 0; k < own_reads; k++) begin
      wait_read(8'(OWN_ID + k), r, 2000);
      check_fill(r, 1, `TRV_AXI_RESP_SLVERR, 0, {what, ": flush answer of port 1"});
      if (r.last_cycle > last_own) last_own = r.last_cycle;
    end

    // The paused answer ends whole
    wait_read(PAUSED_ID, long_r, 2000);
    check_mem_read(long_r, long_addr, long_size, long_len, {what, ": paused answer"});
    if (own_reads != 0)
      $display("  %s: last answers %0d cycles after the trigger of port 2, %0d after port 1", what,
               last_flush - trigger, last_own - own_trigger);
    else
      $display("  %s: last answer %0d cycles after the trigger of port 2, paused answer ends at %0d",
               what, last_flush - trigger, long_r.last_cycle - trigger);
    if (hold == 0) begin
      check(last_flush - trigger <= FLUSH_BOUND, $sformatf(
            "%s: last flush answer of port 2 %0d cycles after its trigger", what,
            last_flush - trigger));
      if (own_reads != 0)
        check(last_own - own_trigger <= FLUSH_BOUND, $sformatf(
              "%s: last flush answer of port 1 %0d cycles after its trigger", what,
              last_own - own_trigger));
    end

    // Both ports empty, and nothing answered twice
    start = cycle;
    while ((!idle[FLUSH_PORT] || !idle[OWN_PORT]) && (cycle - start < 500)) @(posedge clk);
    check(idle[FLUSH_PORT] && idle[OWN_PORT], {what, ": contained ports not idle"});
    while ((np_tlps[FLUSH_PORT].size() != 0) || (np_tlps[OWN_PORT].size() != 0)) @(posedge clk);
    repeat (100) @(posedge clk);
    flush[FLUSH_PORT] = 1'b0;
    flush[OWN_PORT] = 1'b0;
    port_running[FLUSH_PORT] = 1'b1;
    port_running[OWN_PORT] = 1'b1;
    hold_new[OWN_PORT] = 1'b0;
    hung_port = -1;
    program_config(0, TIMEOUT);
    repeat (20) @(posedge clk);
    check(idle == '1, {what, ": idle at the end"});
    for (int id = 0; id < TAGS; id++)
    check(read_results[id].size() == 0, $sformatf("%s: id %0d answered twice", what, id));
    for (int k = 0; k < own_reads; k++)
    check(read_results[OWN_ID+k].size() == 0, $sformatf(
          "%s: id %0d answered twice", what, OWN_ID + k));
    check(read_results[PAUSED_ID].size() == 0, {what, ": paused answer given twice"});
  endtask

  // One port holds 31 reads of one beat and one of 33 beats, the most R
  // beats its budget allows, and is contained with RREADY high. The flush
  // rises flush_delay cycles after the trigger, 1 for a link-down and 3 for
  // an error message or a malformed TLP.
  task automatic flush_full_budget(input string what, input bit long_first, input int flush_delay);
    read_result_t r;
    logic [47:0] long_addr;
    longint start;
    longint trigger;
    longint last_answer;
    int long_index;
    program_config(0, 8 * TIMEOUT);
    rready_pct = 100;
    hung_port = FLUSH_PORT;
    long_addr = mem_base(FLUSH_PORT) + 48'h5000;
    long_index = long_first ? 0 : TAGS - 1;
    for (int k = 0; k < TAGS; k++) begin
      if (k == long_index) send_ar(8'(k), long_addr, 3, 32);
      else send_ar(8'(k), mem_base(FLUSH_PORT) + 48'h3000 + 48'(4 * k), 2, 0);
    end
    start = cycle;
    while ((tag_pending[FLUSH_PORT*TAGS+:TAGS] != '1) && (cycle - start < 200)) @(posedge clk);
    check(tag_pending[FLUSH_PORT*TAGS+:TAGS] == '1, {what, ": tags of the hung port not all held"});

    @(negedge clk);
    trigger = cycle;
    repeat (flush_delay) @(negedge clk);
    flush[FLUSH_PORT] = 1'b1;
    port_running[FLUSH_PORT] = 1'b0;
    last_answer = 0;
    for (int k = 0; k < TAGS; k++) begin
      wait_read(8'(k), r, 2000);
      check_fill(r, (k == long_index) ? 33 : 1, `TRV_AXI_RESP_SLVERR, 0, {what, ": flush answer"});
      if (r.last_cycle > last_answer) last_answer = r.last_cycle;
    end
    $display("  %s: last RLAST %0d cycles after the trigger", what, last_answer - trigger);
    check(last_answer - trigger <= FLUSH_BOUND, $sformatf(
          "%s: last flush answer %0d cycles after the trigger", what, last_answer - trigger));

    release_flush_port(what);
  endtask

  // Contained port back to running once it has nothing left
  task automatic release_flush_port(input string what);
    longint start;
    start = cycle;
    while (!idle[FLUSH_PORT] && (cycle - start < 500)) @(posedge clk);
    check(idle[FLUSH_PORT], {what, ": contained port not idle after the flush"});
    while (np_tlps[FLUSH_PORT].size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    flush[FLUSH_PORT] = 1'b0;
    port_running[FLUSH_PORT] = 1'b1;
    hung_port = -1;
    program_config(0, TIMEOUT);
    repeat (20) @(posedge clk);
    check(idle == '1, {what, ": idle at the end"});
    for (int id = 0; id < TAGS; id++)
    check(read_results[id].size() == 0, $sformatf("%s: id %0d answered twice", what, id));
  endtask

  // B results of one ID counted, and the cycle of the first one
  function automatic int b_count(input logic [7:0] id);
    return write_results[id].size();
  endfunction

  // ==========================================================================
  // Requests of one ID owed by a hung port and sent to a healthy one
  // ==========================================================================
  localparam int OWED_IDS = 8;
  localparam int OWED_TIMEOUT = 4 * TIMEOUT;
  localparam int ADDRESS_PROMPT = 20;
  localparam int NORMAL_LATENCY = 100;

  // Port 0 hangs on a read or configuration write of each of IDs 0 to 7, and
  // the same IDs then go to port 1. Each counts against the class of port 0
  // alone, so all eight park, and requests of other IDs to port 1, a root
  // port header read and doorbells keep their normal latency. The timeout
  // then answers port 0, and the parked requests go to port 1.
  task automatic owed_port_case(input bit writes);
    localparam int HUNG = 0;
    localparam int HEALTHY = 1;
    string       what;
    logic [47:0] owed_addr[OWED_IDS];
    logic [ 1:0] resp;
    longint      offered;
    longint      accept_max;
    longint      latency_max;
    int          hung_before;
    int          healthy_before;
    int          n;

    what = writes ? "configuration writes" : "reads";
    program_config(0, OWED_TIMEOUT);
    hung_port = HUNG;
    cto_cycle[HUNG] = 0;
    hung_before = np_count[HUNG];

    // IDs 0 to 7 owe a response of the hung port
    for (int k = 0; k < OWED_IDS; k++) begin
      if (writes) config_write_start(8'(k), HUNG);
      else send_ar(8'(k), mem_base(HUNG) + 48'h100 + 48'(4 * k), 2, 0);
    end
    n = 0;
    while ((np_count[HUNG] - hung_before < OWED_IDS) && (n < 100)) begin
      @(posedge clk);
      n++;
    end
    check(np_count[HUNG] - hung_before == OWED_IDS, $sformatf(
          "owed %s: %0d TLPs to the hung port, expected %0d", what, np_count[HUNG] - hung_before,
          OWED_IDS));

    // The same IDs to the healthy port park without holding AR or AW
    healthy_before = np_count[HEALTHY];
    accept_max = 0;
    for (int k = 0; k < OWED_IDS; k++) begin
      offered = cycle;
      if (writes) begin
        config_write_start(8'(k), HEALTHY);
      end else begin
        owed_addr[k] = mem_base(HEALTHY) + 48'h2000 + 48'(64 * k);
        send_ar(8'(k), owed_addr[k], 6, 0);
      end
      if (cycle - offered > accept_max) accept_max = cycle - offered;
    end
    $display("  owed %s to the healthy port: offered to taken at most %0d cycles", what,
             accept_max);
    check(accept_max <= ADDRESS_PROMPT, $sformatf(
          "owed %s: a request to the healthy port took %0d cycles to be taken", what, accept_max));

    // Other IDs to the healthy port and a header read pass them
    latency_max = 0;
    for (int k = 0; k < 4; k++) begin
      read_result_t r;
      logic [47:0] addr;
      addr = mem_base(HEALTHY) + 48'h3000 + 48'(64 * k);
      offered = cycle;
      send_ar(8'(50 + k), addr, 6, 0);
      wait_read(8'(50 + k), r, NORMAL_LATENCY);
      check_mem_read(r, addr, 6, 0, $sformatf("owed %s: read of id %0d", what, 50 + k));
      if (r.last_cycle - offered > latency_max) latency_max = r.last_cycle - offered;
    end
    begin
      read_result_t h;
      offered = cycle;
      send_ar(8'd60, ecam_addr(8'd0, 5'(HEALTHY), 3'd0, 10'd1), 2, 0);
      wait_read(8'd60, h, NORMAL_LATENCY);
      check_fill(h, 1, `TRV_AXI_RESP_OKAY, header_word(2'(HEALTHY), 10'd1),
                 $sformatf("owed %s: header read of id 60", what));
      if (h.last_cycle - offered > latency_max) latency_max = h.last_cycle - offered;
    end
    for (int k = 0; k < 4; k++) begin
      longint at;
      offered = cycle;
      doorbell(8'(70 + k), HEALTHY, k, at);
      wait_write(8'(70 + k), resp, NORMAL_LATENCY);
      check(resp == `TRV_AXI_RESP_OKAY, $sformatf("owed %s: doorbell of id %0d BRESP", what,
                                                   70 + k));
      if (cycle - offered > latency_max) latency_max = cycle - offered;
    end
    $display("  owed %s: other IDs offered to answered at most %0d cycles", what, latency_max);
    check(latency_max <= NORMAL_LATENCY, $sformatf(
          "owed %s: request of another ID answered after %0d cycles", what, latency_max));
    check_writes(posted_expect, $sformatf("owed %s: doorbells", what));
    posted_expect = {};
    check(cto_cycle[HUNG] == 0, $sformatf("owed %s: timeout before the checks", what));
    check(np_count[HEALTHY] - healthy_before == 4, $sformatf(
          "owed %s: %0d TLPs to the healthy port before the timeout, expected 4", what,
          np_count[HEALTHY] - healthy_before));
    for (int k = 0; k < OWED_IDS; k++)
    check(read_results[k].size() == 0 && write_results[k].size() == 0, $sformatf(
          "owed %s: id %0d answered before the hung port", what, k));

    // The timeout answers the hung port first, then each parked request
    for (int k = 0; k < OWED_IDS; k++) begin
      if (writes) begin
        wait_write(8'(k), resp, 3 * OWED_TIMEOUT);
        check(resp == `TRV_AXI_RESP_OKAY, "timed-out configuration write BRESP");
        wait_write(8'(k), resp, 2000);
        check(resp == `TRV_AXI_RESP_OKAY, "parked configuration write BRESP");
      end else begin
        read_result_t r;
        wait_read(8'(k), r, 3 * OWED_TIMEOUT);
        check_fill(r, 1, `TRV_AXI_RESP_SLVERR, 0, "timed-out read");
        wait_read(8'(k), r, 2000);
        check_mem_read(r, owed_addr[k], 6, 0, "parked read to the healthy port");
      end
    end
    check(cto_cycle[HUNG] != 0, $sformatf("owed %s: no timeout on the hung port", what));
    check(np_count[HEALTHY] - healthy_before == 4 + OWED_IDS, $sformatf(
          "owed %s: %0d TLPs to the healthy port, expected %0d", what,
          np_count[HEALTHY] - healthy_before, 4 + OWED_IDS));
    if (writes)
      check(cfgwr_cycle[HEALTHY] > cto_cycle[HUNG],
            "parked configuration write sent before the timeout");
    hung_port = -1;
    program_config(0, TIMEOUT);
    repeat (600) @(posedge clk);
    check(idle == '1, $sformatf("idle after the owed %s", what));
    for (int id = 0; id < 80; id++)
    check(read_results[id].size() == 0 && write_results[id].size() == 0, $sformatf(
          "owed %s: id %0d answered more than once", what, id));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    read_result_t r;
    logic [1:0] resp;
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    for (int p = 0; p < P; p++) begin
      next_kind[p] = CPL_NORMAL;
      extra_delay[p] = 0;
      hold_new[p] = 1'b0;
    end
    program_config(0, TIMEOUT);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int p = 0; p < P; p++)
    fork
      automatic int port = p;
      completer(port);
    join_none
    repeat (5) @(posedge clk);
    check(quiesce && (idle == '1), "quiet after reset");

`ifdef TRV_TB_EDGE
    $display("flush bounds at the edge of the R channel");
    foreach (edge_offsets[k])
    paused_port_flush($sformatf("33-beat answer and 31 reads, port 1 at %0d", edge_offsets[k]), 3,
                      32, 31, edge_offsets[k], 0);
    flush_full_budget("33-beat read first, error message", 1, 3);
    flush_full_budget("33-beat read last, error message", 0, 3);
`else
    $display("requests owed by a hung port, sent to a healthy one");
    owed_port_case(0);
    owed_port_case(1);

`ifdef TRV_TB_FULL

    $display("main path: posted writes");
    write_case("MWr 256 aligned port 0", 0, mem_base(0) + 48'h1000, 6, 3);
    write_case("MWr 4 bytes port 1", 1, mem_base(1) + 48'h24, 2, 0);
    write_case("MWr 128 unaligned 64-bit port 2", 2, pref_base(2) + 48'h48, 6, 2);
    write_case("MWr 512 at MPS 256 port 3", 3, mem_base(3) + 48'h200, 6, 7);
    write_case("MWr strobe holes port 0", 0, mem_base(0) + 48'h2000, 6, 1,
               '{64'hffff_0fff_ffff_fff0, 64'h0000_ffff_00ff_ff0f});
    write_case("MWr narrow port 1", 1, mem_base(1) + 48'h300, 3, 5);

    $display("main path: reads");
    for (int p = 0; p < P; p++) mmio_latency(p, mem_base(p) + 48'h40 + 48'(4 * p));
    read_case("MRd 512 aligned port 0", 0, mem_base(0) + 48'h400, 6, 7);
    read_case("MRd 288 unaligned port 1", 1, mem_base(1) + 48'h820, 6, 4);
    read_case("MRd 64-bit port 2", 2, pref_base(2) + 48'h1c4, 6, 0);
    read_case("MRd narrow port 3", 3, mem_base(3) + 48'h10, 2, 9);

    $display("main path: configuration");
    begin
      read_result_t h;
      send_ar(8'h55, ecam_addr(8'd0, 5'd1, 3'd0, 10'd2), 2, 0);
      wait_read(8'h55, h);
      check_fill(h, 1, `TRV_AXI_RESP_OKAY, header_word(2'd1, 10'd2), "ECAM root port header");
    end
    local_read_case("ECAM absent device", ecam_addr(8'd0, 5'd9, 3'd0, 10'd0), 2, 0,
                    `TRV_AXI_RESP_OKAY, 32'hffff_ffff);
    local_read_case("ECAM secondary device 1", ecam_addr(sec_bus(1), 5'd1, 3'd0, 10'd0), 2, 0,
                    `TRV_AXI_RESP_OKAY, 32'hffff_ffff);
    local_read_case("ECAM unclaimed bus", ecam_addr(8'hf0, 5'd0, 3'd0, 10'd0), 2, 0,
                    `TRV_AXI_RESP_OKAY, 32'hffff_ffff);
    config_read_case("CfgRd type 0 port 2", 2, sec_bus(2), 5'd0, 10'h010, 0);
    config_read_case("CfgRd type 1 port 3", 3, sec_bus(3) + 8'd2, 5'd7, 10'h041, 1);
    config_write_case("CfgWr type 0 port 1", 1, sec_bus(1), 5'd0, 10'h004, 0);
    config_write_case("CfgWr type 1 port 0", 0, sec_bus(0) + 8'd1, 5'd3, 10'h100, 1);

    // Port 0 spans buses 0x10 to 0x2F and so claims port 1's secondary bus
    begin
      logic [`TRV_CFG_W-1:0] saved;
      logic [`TRV_CFG_W-1:0] widened;
      int np_before[P];
      saved = cfg_all[0+:`TRV_CFG_W];
      widened = saved;
      widened[`TRV_CFG_SUB_BUS] = sec_bus(1) + 8'h0f;
      cfg_all[0+:`TRV_CFG_W] = widened;
      np_before = np_count;
      config_read_case("overlap, port 1 secondary bus, device 0", 0, sec_bus(1), 5'd0, 10'h003, 1);
      config_read_case("overlap, port 1 secondary bus, device 3", 0, sec_bus(1), 5'd3, 10'h003, 1);
      config_read_case("overlap, port 1 subordinate bus", 0, sec_bus(1) + 8'd1, 5'd0, 10'h003, 1);
      check(np_count[0] == np_before[0] + 3 && np_count[1] == np_before[1], $sformatf(
            "overlap: %0d TLPs to port 0 and %0d to port 1, expected 3 and 0",
            np_count[0] - np_before[0], np_count[1] - np_before[1]));
      cfg_all[0+:`TRV_CFG_W] = saved;
    end
    begin
      logic [511:0] data [$];
      logic [ 63:0] strb [$];
      logic [ 47:0] addr;
      addr = ecam_addr(8'd0, 5'd2, 3'd0, 10'd6);
      data.push_back(random_line());
      strb.push_back(64'h3 << (4 * addr[5:2]));
      fork
        send_aw(8'h66, addr, 2, 0);
        send_w(data, strb);
      join
      wait_write(8'h66, resp);
      check(resp == `TRV_AXI_RESP_OKAY, "ECAM header write BRESP");
      check(
          cfg_last_dev == 2 && cfg_last_reg == 6 && cfg_last_be == 4'h3 &&
            cfg_last_write == data[0][32*addr[5:2]+:32],
          "ECAM header write fields");
    end

    $display("local answers");
    local_read_case("read miss", 48'h0000_0800_0000, 6, 0, `TRV_AXI_RESP_DECERR, 0);
    local_read_case("read over 512 bytes", mem_base(0), 6, 8, `TRV_AXI_RESP_SLVERR, 0);
    local_read_case("WRAP read", mem_base(0), 6, 3, `TRV_AXI_RESP_SLVERR, 0, `TRV_AXI_BURST_WRAP);
    local_write_case("write miss", 48'h0000_0800_0000, 1, `TRV_AXI_RESP_DECERR);
    local_read_case("read of 65 beats", mem_base(1), 2, 64, `TRV_AXI_RESP_SLVERR, 0);
    begin
      int sent;
      sent = answered_tlps + np_tlps[1].size();
      cfg_all[1*`TRV_CFG_W+`TRV_CFG_MEM_EN] = 1'b0;
      local_read_case("read with memory space disabled", mem_base(1) + 48'h40, 6, 1,
                      `TRV_AXI_RESP_DECERR, 0);
      local_read_case("prefetchable read with memory space disabled", pref_base(1), 2, 0,
                      `TRV_AXI_RESP_DECERR, 0);
      local_write_case("write with memory space disabled", mem_base(1) + 48'h80, 0,
                       `TRV_AXI_RESP_DECERR);
      repeat (10) @(posedge clk);
      check(answered_tlps + np_tlps[1].size() == sent && posted_tlps.size() == 0,
            "TLP sent with memory space disabled");
      cfg_all[1*`TRV_CFG_W+`TRV_CFG_MEM_EN] = 1'b1;
    end
    begin
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      data = {random_line(), random_line()};
      strb = {'1, '1};
      fork
        send_aw(8'h22, mem_base(1), 6, 1, `TRV_AXI_BURST_FIXED);
        send_w(data, strb);
      join
      wait_write(8'h22, resp);
      check(resp == `TRV_AXI_RESP_SLVERR, "FIXED write BRESP");
    end

    $display("error completions");
    for (int mode = 0; mode < 2; mode++) begin
      logic [1:0] eresp;
      logic [31:0] eword;
      int events;
      program_config(mode, TIMEOUT);
      eresp = (mode != 0) ? `TRV_AXI_RESP_OKAY : `TRV_AXI_RESP_SLVERR;
      eword = (mode != 0) ? 32'hffff_ffff : 32'h0;
      next_kind[1] = CPL_UR;
      events = cpl_err_events[1];
      send_ar(8'h71, mem_base(1) + 48'h80, 6, 1);
      wait_read(8'h71, r);
      check_fill(r, 2, eresp, eword, $sformatf("UR completion mode %0d", mode));
      check(cpl_err_events[1] == events + 1, "ev_cpl_err for a UR completion");
      next_kind[2] = CPL_CA;
      send_ar(8'h72, mem_base(2) + 48'h80, 2, 0);
      wait_read(8'h72, r);
      check_fill(r, 1, eresp, eword, $sformatf("CA completion mode %0d", mode));
      next_kind[3] = CPL_POISON;
      send_ar(8'h73, mem_base(3) + 48'h100, 6, 3);
      wait_read(8'h73, r);
      check_fill(r, 4, eresp, eword, $sformatf("poisoned completion mode %0d", mode));
      begin
        int unexpected_before;
        unexpected_before = unexpected_cpls;
        events = cpl_err_events[3];
        next_kind[3] = CPL_POISON_SECOND;
        send_ar(8'h74, mem_base(3) + 48'h40, 6, 7);
        wait_read(8'h74, r);
        check_fill(r, 8, eresp, eword, $sformatf("one poisoned completion of four mode %0d", mode));
        check(rel_queue[3].size() == 0, "poisoned split read answered before its last release");
        check(unexpected_cpls == unexpected_before, "completions after the poisoned one dropped");
        check(cpl_err_events[3] == events, "ev_cpl_err for poisoned data");
        events = cpl_err_events[2];
        next_kind[2] = CPL_BAD_COUNT;
        send_ar(8'h75, mem_base(2) + 48'h40, 6, 7);
        wait_read(8'h75, r);
        check_fill(r, 8, eresp, eword, $sformatf("completion with a wrong byte count mode %0d",
                                                 mode));
        check(cpl_err_events[2] == events + 1, "ev_cpl_err for a wrong byte count");
        repeat (100) @(posedge clk);
        check(idle[2] == 1'b1, "lines of a read ended by a wrong byte count freed");
      end
    end
    program_config(0, TIMEOUT);
    config_read_case("CfgRd UR", 2, sec_bus(2), 5'd0, 10'h000, 0, CPL_UR);

    $display("completion timeout");
    begin
      int cto_before;
      cto_before   = 0;
      next_kind[0] = CPL_DROP;
      fork
        begin
          repeat (3000) begin
            @(posedge clk);
            if (trig_cto[0]) cto_before++;
          end
        end
        begin
          send_ar(8'h81, mem_base(0) + 48'h40, 6, 0);
          wait_read(8'h81, r);
          check_fill(r, 1, `TRV_AXI_RESP_SLVERR, 0, "timeout answer");
          check(r.last_cycle - ar_cycle >= TIMEOUT, "timeout fired early");
          check(r.last_cycle - ar_cycle <= TIMEOUT + TIMEOUT / 4 + 20, "timeout fired late");
        end
      join
      check(cto_before == 1, $sformatf("trig_cto pulses %0d", cto_before));
      read_case("read after timeout", 0, mem_base(0) + 48'hc0, 6, 0);
    end

    $display("port not running and flush");
    port_running[2] = 1'b0;
    local_read_case("read to stopped port", mem_base(2), 6, 1, `TRV_AXI_RESP_SLVERR, 0);
    local_read_case("CfgRd to stopped port", ecam_addr(sec_bus(2), 5'd0, 3'd0, 10'd0), 2, 0,
                    `TRV_AXI_RESP_OKAY, 32'hffff_ffff);
    local_write_case("write to stopped port", mem_base(2), 0, `TRV_AXI_RESP_SLVERR);
    begin
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      data = {random_line()};
      strb = {'1};
      fork
        send_aw(8'h23, ecam_addr(sec_bus(2), 5'd0, 3'd0, 10'd4), 2, 0);
        send_w(data, strb);
      join
      wait_write(8'h23, resp);
      check(resp == `TRV_AXI_RESP_OKAY, "CfgWr to stopped port BRESP");
      check(np_tlps[2].size() == 0, "CfgWr to stopped port sent a TLP");
    end
    port_running[2] = 1'b1;
    begin
      next_kind[1] = CPL_DROP;
      send_ar(8'h91, mem_base(1) + 48'h100, 6, 1);
      repeat (20) @(posedge clk);
      check(idle[1] == 1'b0, "idle while a read is owed");
      flush[1] = 1'b1;
      port_running[1] = 1'b0;
      wait_read(8'h91, r);
      check_fill(r, 2, `TRV_AXI_RESP_SLVERR, 0, "flush answer");
      repeat (10) @(posedge clk);
      check(idle[1] == 1'b1, "idle after the flush");
      flush[1] = 1'b0;
      port_running[1] = 1'b1;
    end

    $display("failed completion");
    begin
      next_kind[2] = CPL_LATE_FAIL;
      send_ar(8'he1, mem_base(2) + 48'h40, 6, 3);
      wait_read(8'he1, r);
      check_fill(r, 4, `TRV_AXI_RESP_SLVERR, 0, "read whose completion failed its checks");
      repeat (20) @(posedge clk);
      check(idle[2] == 1'b1, "lines of a failed completion freed");
    end

    $display("dead completions and tag reuse");
    begin
      // Completion released after a flush frees its lines without an answer
      rel_delay_max = 60;
      send_ar(8'ha1, mem_base(3) + 48'h40, 6, 3);
      wait (np_tlps[3].size() == 0 && answered_tlps > 0);
      repeat (30) @(posedge clk);
      flush[3] = 1'b1;
      port_running[3] = 1'b0;
      wait_read(8'ha1, r);
      check(r.data.size() == 4 && r.resp == `TRV_AXI_RESP_SLVERR,
            "flushed read with completions queued");
      repeat (100) @(posedge clk);
      check(idle[3] == 1'b1, "dead completions freed their lines");
      flush[3] = 1'b0;
      port_running[3] = 1'b1;
      rel_delay_max = 6;
      for (int k = 0; k < 40; k++) read_case("tag reuse", 3, mem_base(3) + 48'(64 * k), 6, 0, 0);
    end


    $display("zero strobes and commit hold");
    begin
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      data = {random_line(), random_line()};
      strb = {64'h0, 64'h0};
      fork
        send_aw(8'hb1, mem_base(2) + 48'h3000, 6, 1);
        send_w(data, strb);
      join
      wait_write(8'hb1, resp);
      check(resp == `TRV_AXI_RESP_OKAY, "zero-strobe write BRESP");
      repeat (10) @(posedge clk);
      check(posted_tlps.size() == 0, "zero-strobe write sent a TLP");
    end
    begin
      longint pending_at;
      commit_pending = 1'b1;
      pending_at = cycle;
      fork
        send_ar(8'hb2, mem_base(1) + 48'h40, 2, 0);
        begin
          repeat (3) @(posedge clk);
          check(quiesce == 1'b1, "quiesce while a commit is pending");
          repeat (20) @(posedge clk);
          check(s_axi_arready == 1'b0 && s_axi_awready == 1'b0, "address channels held for commit");
          @(negedge clk);
          commit_pending = 1'b0;
        end
      join
      check(ar_cycle >= pending_at + 23, "read accepted while a commit was pending");
      wait_read(8'hb2, r);
      check_mem_read(r, mem_base(1) + 48'h40, 2, 0, "read after commit");
    end

    $display("timeout racing the completion");
    begin
      int timeouts;
      int answers;
      timeouts = 0;
      answers  = 0;
      program_config(0, 40);
      rel_delay_max = 0;
      for (int k = 0; k < 40; k++) begin
        extra_delay[0] = 20 + k;
        send_ar(8'hc1, mem_base(0) + 48'h80, 6, 0);
        wait_read(8'hc1, r);
        answers++;
        if (r.resp == `TRV_AXI_RESP_SLVERR) timeouts++;
        else check_mem_read(r, mem_base(0) + 48'h80, 6, 0, "race read");
        repeat (60) @(posedge clk);
        check(read_results[8'hc1].size() == 0, "race read answered twice");
      end
      extra_delay[0] = 0;
      rel_delay_max  = 6;
      program_config(0, TIMEOUT);
      repeat (200) @(posedge clk);
      check(idle == '1, "idle after the race reads");
      check((timeouts > 0) && (timeouts < answers), $sformatf(
            "race reads: %0d of %0d timed out", timeouts, answers));
      $display("  race reads: %0d of %0d timed out, %0d late completions dropped", timeouts,
               answers, unexpected_cpls);
      read_case("read after the race", 0, mem_base(0) + 48'h100, 6, 1);
    end


    $display("ID order behind a port that never answers");
    begin
      longint start;
      longint latency_max;
      longint doorbell_at[$];
      int other_reads;
      int id3_writes;
      int other_writes[256];
      read_result_t held_first;
      hung_port = 0;
      start = cycle;
      latency_max = 0;
      other_reads = 0;
      id3_writes = 0;
      for (int id = 0; id < 256; id++) other_writes[id] = 0;
      cto_cycle[0] = 0;
      fork
        // Write channel: a configuration write that is never answered, then
        // doorbells of its ID and of others, and a parked configuration write
        begin
          config_write_start(8'h03, 0);
          for (int k = 0; k < 24; k++) begin
            longint at;
            logic [7:0] id;
            id = ((k % 3) == 0) ? 8'h03 : 8'(8'h04 + k % 5);
            doorbell(id, 1 + k % 3, k, at);
            doorbell_at.push_back(at);
            if (id == 8'h03) id3_writes++;
            else other_writes[id]++;
            if (k == 6) config_write_start(8'h03, 2);
          end
        end
        // Read channel: a read of ID 3 that times out, reads of ID 3 parked
        // behind it, and reads of other IDs at full rate
        begin
          send_ar(8'h03, mem_base(0) + 48'h40, 6, 0);
          for (int k = 0; k < 30; k++) begin
            int port;
            logic [7:0] id;
            read_expect_t e;
            port = 1 + k % 3;
            // The other IDs share their low bits with ID 3
            id = ((k % 10) == 0) ? 8'h03 : 8'(8'h03 + 8'h10 * port);
            e.addr = mem_base(port) + 48'h4000 + 48'(64 * k);
            e.size = 6;
            e.len = 0;
            read_expect[id].push_back(e);
            send_ar(id, e.addr, 6, 0);
            if (id != 8'h03) other_reads++;
          end
        end
      join
      check(cycle - start < TIMEOUT, $sformatf(
            "requests behind the hung port took %0d cycles to be accepted", cycle - start));

      // Every doorbell TLP left with its usual latency
      repeat (40) @(posedge clk);
      check(posted_tlps.size() == doorbell_at.size(), $sformatf(
            "%0d doorbell TLPs before the timeout, expected %0d", posted_tlps.size(),
            doorbell_at.size()));
      foreach (doorbell_at[k]) begin
        if (k < posted_tlps.size()) begin
          if (posted_tlps[k].first_cycle - doorbell_at[k] > latency_max)
            latency_max = posted_tlps[k].first_cycle - doorbell_at[k];
        end
      end
      $display("  doorbells behind the hung port: AW to TLP at most %0d cycles", latency_max);
      check(latency_max <= 24, $sformatf("doorbell AW to TLP %0d cycles", latency_max));
      check_writes(posted_expect, "doorbells behind the hung port");
      posted_expect = {};

      // Other IDs were answered, ID 3 waits for the timeout
      for (int id = 8'h13; id < 8'h34; id += 8'h10) begin
        check(read_results[id].size() == read_expect[id].size(), $sformatf(
              "reads of id %0d answered before the timeout: %0d of %0d", id,
              read_results[id].size(), read_expect[id].size()));
      end
      for (int id = 8'h04; id < 8'h09; id++)
      check(b_count(8'(id)) == other_writes[id], $sformatf(
            "B of id %0d before the timeout: %0d of %0d", id, b_count(8'(id)), other_writes[id]));
      check(b_count(8'h03) == 0, "B of id 3 before the configuration write was answered");
      check(read_results[8'h03].size() == 0, "R of id 3 before the read was answered");
      check(cto_cycle[0] == 0, "timeout before the checks");
      check(cfgwr_cycle[2] < start, "parked configuration write sent before the timeout");

      // After the timeout: the timed-out answers first, then the held ones
      wait_read(8'h03, held_first, 2000);
      check(held_first.resp == `TRV_AXI_RESP_SLVERR, "first R of id 3 is the timed-out read");
      check(cto_cycle[0] != 0, "no timeout on the hung port");
      repeat (200) @(posedge clk);
      check(cfgwr_cycle[2] > cto_cycle[0], "parked configuration write not sent after the timeout");
      check(b_count(8'h03) == id3_writes + 2, $sformatf(
            "B of id 3 after the timeout: %0d, expected %0d", b_count(8'h03), id3_writes + 2));
      for (int id = 8'h04; id < 8'h09; id++) begin
        while (write_results[id].size() != 0) begin
          check(write_results[id].pop_front() == `TRV_AXI_RESP_OKAY, "doorbell BRESP");
          other_writes[id]--;
        end
        check(other_writes[id] == 0, $sformatf("id %0d missing B", id));
      end
      while (write_results[8'h03].size() != 0)
        check(write_results[8'h03].pop_front() == `TRV_AXI_RESP_OKAY, "id 3 BRESP");
      drain_concurrent(2000);
      hung_port = -1;
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the hung port case");
      for (int id = 0; id < 256; id++) begin
        check(read_results[id].size() == 0 && write_results[id].size() == 0, $sformatf(
              "id %0d answered more than once (%0d R, %0d B)", id, read_results[id].size(),
              write_results[id].size()));
      end
    end

    $display("read behind a wait class without room");
    begin
      longint held_at;
      park_behind_hung_port(CLASS_READS + 1);
      send_ar(8'h06, mem_base(3) + 48'h40, 6, 0);
      wait_read(8'h06, r);
      held_at = r.last_cycle;
      check(cto_cycle[1] != 0 && held_at > cto_cycle[1], $sformatf(
            "read behind a class without room answered at %0d, timeout at %0d", held_at,
            cto_cycle[1]));
      check_mem_read(r, mem_base(3) + 48'h40, 6, 0, "read behind a class without room");
      wait_read(8'h05, r);
      check(r.resp == `TRV_AXI_RESP_SLVERR, "first R of id 5 is the timed-out read");
      hung_port = -1;
      drain_concurrent(2000);
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the class without room");
    end

    // The reads behind the hung port take the own entries of port 1 and every
    // shared entry. Reads that wait for their ID on port 3 and go to port 0
    // still park in the own entries of port 3, so a read of another ID
    // passes them.
    $display("own entries beside a wait class without room");
    begin
      read_result_t probe;
      logic [47:0] own_addr[3];
      park_behind_hung_port(CLASS_READS);
      extra_delay[3] = 100;
      own_addr[0] = mem_base(3) + 48'h1000;
      own_addr[1] = mem_base(0) + 48'h1000;
      own_addr[2] = mem_base(0) + 48'h1040;
      for (int k = 0; k < 3; k++) send_ar(8'h20, own_addr[k], 6, 0);
      send_ar(8'h21, mem_base(0) + 48'h1080, 6, 0);
      wait_read(8'h21, probe, 100);
      check_mem_read(probe, mem_base(0) + 48'h1080, 6, 0, "read past reads in own entries");
      check(read_results[8'h20].size() == 0, "id 0x20 answered before the read that passes it");
      for (int k = 0; k < 3; k++) begin
        read_result_t own;
        wait_read(8'h20, own, 400);
        check_mem_read(own, own_addr[k], 6, 0, "read of id 0x20 in own entries");
      end
      check(cto_cycle[1] == 0, "reads in own entries waited for the hung port");
      extra_delay[3] = 0;
      wait_read(8'h05, r);
      check(r.resp == `TRV_AXI_RESP_SLVERR, "first R of id 5 is the timed-out read");
      hung_port = -1;
      drain_concurrent(2000);
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the own entries case");
    end

    $display("commit while a read waits at the issue side");
    begin
      int waited;
      park_behind_hung_port(CLASS_READS + 1);
      repeat (4) @(posedge clk);
      @(negedge clk);
      commit_pending = 1'b1;
      waited = 0;
      #1;
      while (!quiesce && waited < 50) begin
        @(negedge clk);
        #1;
        waited++;
      end
      check(waited <= 2, $sformatf("quiesce %0d cycles after the commit request", waited));
      check(s_axi_arready == 1'b0 && s_axi_awready == 1'b0, "address channels held for commit");
      check(cto_cycle[1] == 0, "quiesce waited for the completion timeout");
      @(negedge clk);
      commit_pending = 1'b0;
      wait_read(8'h05, r);
      check(r.resp == `TRV_AXI_RESP_SLVERR, "first R of id 5 is the timed-out read");
      hung_port = -1;
      drain_concurrent(2000);
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the commit behind a waiting read");
    end

    $display("flush releases parked requests");
    begin
      read_result_t first;
      int cfgwr_before;
      hung_port = 1;
      send_ar(8'h07, mem_base(1) + 48'h40, 6, 0);
      begin
        read_expect_t e;
        e.addr = mem_base(2) + 48'h600;
        e.size = 6;
        e.len = 1;
        read_expect[8'h07].push_back(e);
        send_ar(8'h07, e.addr, 6, 1);
      end
      // A configuration write parked behind a hung one, to a port that stops
      // before it leaves, is answered without a TLP
      config_write_start(8'h0a, 1);
      config_write_start(8'h0a, 3);
      repeat (30) @(posedge clk);
      check(read_results[8'h07].size() == 0 && write_results[8'h0a].size() == 0,
            "answers before the flush");
      cfgwr_before = cfgwr_cycle[3];
      port_running[3] = 1'b0;
      flush[1] = 1'b1;
      port_running[1] = 1'b0;
      wait_read(8'h07, first, 500);
      check(first.resp == `TRV_AXI_RESP_SLVERR, "flushed read answered first");
      drain_concurrent(500);
      wait_write(8'h0a, resp, 500);
      check(resp == `TRV_AXI_RESP_OKAY, "flushed configuration write BRESP");
      wait_write(8'h0a, resp, 500);
      check(resp == `TRV_AXI_RESP_OKAY, "parked configuration write to a stopped port BRESP");
      check(cfgwr_cycle[3] == cfgwr_before, "parked configuration write to a stopped port sent");
      repeat (20) @(posedge clk);
      check(idle[1] == 1'b1, "idle after flushing the hung port");
      flush[1] = 1'b0;
      port_running[1] = 1'b1;
      port_running[3] = 1'b1;
      hung_port = -1;
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the parked flush case");
    end

    $display("flush before the W beat of a configuration write");
    begin
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      int           b_before;
      data = {random_line()};
      strb = {64'hf << 24};
      b_before = b_count(8'h06);
      hung_port = 2;
      send_aw(8'h06, ecam_addr(sec_bus(2), 5'd0, 3'd0, 10'h16), 2, 0);
      repeat (10) @(posedge clk);
      flush[2] = 1'b1;
      port_running[2] = 1'b0;
      repeat (100) @(posedge clk);
      check(b_count(8'h06) == b_before, "flushed configuration write answered before its W beat");
      send_w(data, strb);
      wait_write(8'h06, resp, 500);
      check(resp == `TRV_AXI_RESP_OKAY, "flushed configuration write BRESP");
      repeat (20) @(posedge clk);
      check(idle[2] == 1'b1, "idle after the flushed configuration write");
      flush[2] = 1'b0;
      port_running[2] = 1'b1;
      hung_port = -1;
    end

    $display("flush answers ahead of a long answer in progress");
    flush_behind_answer("4 KB local answer of 64 beats", 8'd40, 48'h0000_0800_0000, 6, 63, 1, 0);
    flush_behind_answer("4 KB local answer of 256 beats", 8'd40, 48'h0000_0800_0000, 4, 255, 1, 1);
    flush_behind_answer("512-byte port read of 64 narrow beats", 8'd41, mem_base(0) + 48'h1018, 3,
                        63, 0, 0);

    $display("paused answer whose own port is contained");
    foreach (own_offsets[k])
    paused_port_flush($sformatf("64-beat answer, port 1 at %0d", own_offsets[k]), 3, 63, 0,
                      own_offsets[k], 0);
    for (int k = 2; k < 7; k++)
    paused_port_flush($sformatf("33-beat answer and 31 reads, port 1 at %0d", own_offsets[k]), 3, 32,
                      31, own_offsets[k], 0);
    paused_port_flush("64-beat answer, port 1 at 12, RREADY low", 3, 63, 0, 12, 6);
    paused_port_flush("33-beat answer and 31 reads, port 1 at 12, RREADY low", 3, 32, 31, 12, 6);

    $display("flush of a full R beat budget");
    flush_full_budget("33-beat read first, link-down", 1, 1);
    flush_full_budget("33-beat read last, link-down", 0, 1);

    $display("header and local accesses parked behind a hung port");
    begin
      read_result_t held[4];
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      logic [ 47:0] header_addr;
      logic [ 31:0] header_data;
      logic [  1:0] held_resp[4];
      longint start;
      int writes_before;
      hung_port = 1;
      cto_cycle[1] = 0;
      start = cycle;
      writes_before = cfg_writes;

      // ID 8 reads: one that is never answered, then a root port header
      // read, an absent device and a decode miss, all answered here
      send_ar(8'h08, mem_base(1) + 48'h40, 6, 0);
      send_ar(8'h08, ecam_addr(8'd0, 5'd3, 3'd0, 10'd5), 2, 0);
      send_ar(8'h08, ecam_addr(8'd0, 5'd9, 3'd0, 10'd0), 2, 0);
      send_ar(8'h08, 48'h0000_0800_0000, 6, 0);

      // ID 9 writes: a configuration write that is never answered, then a
      // root port header write, a decode miss of two beats and an absent device
      config_write_start(8'h09, 1);
      header_addr = ecam_addr(8'd0, 5'd2, 3'd0, 10'd7);
      data = {random_line()};
      strb = {64'h6 << (4 * header_addr[5:2])};
      header_data = data[0][32*header_addr[5:2]+:32];
      fork
        send_aw(8'h09, header_addr, 2, 0);
        send_w(data, strb);
      join
      data = {random_line(), random_line()};
      strb = {'1, '1};
      fork
        send_aw(8'h09, 48'h0000_0800_0000, 6, 1);
        send_w(data, strb);
      join
      data = {random_line()};
      strb = {64'hf};
      fork
        send_aw(8'h09, ecam_addr(8'd0, 5'd12, 3'd0, 10'd0), 2, 0);
        send_w(data, strb);
      join

      // Other IDs pass, including header accesses
      begin
        read_result_t h;
        logic [1:0] other_resp;
        longint at;
        send_ar(8'h0c, mem_base(2) + 48'h900, 6, 1);
        wait_read(8'h0c, h, 200);
        check_mem_read(h, mem_base(2) + 48'h900, 6, 1, "read past parked header and local reads");
        doorbell(8'h0d, 3, 5, at);
        wait_write(8'h0d, other_resp, 200);
        check(other_resp == `TRV_AXI_RESP_OKAY, "write past parked header and local writes BRESP");
        check_writes(posted_expect, "write past parked header and local writes");
        posted_expect = {};
        send_ar(8'h0b, ecam_addr(8'd0, 5'd0, 3'd0, 10'd1), 2, 0);
        wait_read(8'h0b, h, 100);
        check_fill(h, 1, `TRV_AXI_RESP_OKAY, header_word(2'd0, 10'd1),
                   "header read of another ID past parked ones");
      end
      check(cycle - start < TIMEOUT, $sformatf(
            "accesses behind the hung port took %0d cycles", cycle - start));
      check(cto_cycle[1] == 0, "timeout before the checks of the parked accesses");
      check(read_results[8'h08].size() == 0, "R of ID 8 before its hung read was answered");
      check(write_results[8'h09].size() == 0, "B of ID 9 before its hung write was answered");
      check(cfg_writes == writes_before, "parked header write reached the header before its turn");

      // After the timeout every answer of an ID in request order
      for (int k = 0; k < 4; k++) wait_read(8'h08, held[k], 2000);
      check(cto_cycle[1] != 0, "no timeout on the hung port");
      check_fill(held[0], 1, `TRV_AXI_RESP_SLVERR, 0, "timed-out read of ID 8");
      check_fill(held[1], 1, `TRV_AXI_RESP_OKAY, header_word(2'd3, 10'd5), "parked header read");
      check_fill(held[2], 1, `TRV_AXI_RESP_OKAY, 32'hffff_ffff, "parked absent device read");
      check_fill(held[3], 1, `TRV_AXI_RESP_DECERR, 0, "parked decode miss read");
      for (int k = 0; k < 4; k++) wait_write(8'h09, held_resp[k], 2000);
      check(held_resp[0] == `TRV_AXI_RESP_OKAY, "timed-out configuration write BRESP");
      check(held_resp[1] == `TRV_AXI_RESP_OKAY, "parked header write BRESP");
      check(held_resp[2] == `TRV_AXI_RESP_DECERR, "parked decode miss write BRESP");
      check(held_resp[3] == `TRV_AXI_RESP_OKAY, "parked absent device write BRESP");
      check(cfg_writes == writes_before + 1 && cfg_last_dev == 2 && cfg_last_reg == 7 &&
              cfg_last_be == 4'h6 && cfg_last_write == header_data,
            "parked header write fields");
      hung_port = -1;
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the parked header and local accesses");
      for (int id = 8; id < 14; id++)
      check(read_results[id].size() == 0 && write_results[id].size() == 0, $sformatf(
            "id %0d answered more than once", id));
    end

    // As many reads as the hung port has tags and its wait class has room
    // for, then the same with 512-byte reads, which run out of pool lines and
    // R beats at the ninth
    $display("reads beside a port out of tags");
    for (int shape = 0; shape < 2; shape++) begin
      int count;
      int size;
      int len;
      longint latency_max;
      count = (shape == 0) ? 32 + CLASS_READS : 8 + CLASS_READS;
      size = (shape == 0) ? 2 : 6;
      len = (shape == 0) ? 0 : 7;
      hung_port = 1;
      cto_cycle[1] = 0;
      for (int k = 0; k < count; k++)
      send_ar(8'(8'h40 + k), mem_base(1) + 48'(512 * k), size, len);

      latency_max = 0;
      for (int k = 0; k < 4; k++) begin
        read_result_t other;
        longint ar_at;
        logic [47:0] addr;
        addr = mem_base(2 + k % 2) + 48'h800 + 48'(512 * k);
        send_ar(8'(8'h70 + k), addr, size, len);
        ar_at = ar_cycle;
        wait_read(8'(8'h70 + k), other, 200);
        check_mem_read(other, addr, size, len, "read beside a port out of tags");
        if (other.last_cycle - ar_at > latency_max) latency_max = other.last_cycle - ar_at;
      end
      begin
        read_result_t header;
        longint ar_at;
        send_ar(8'h74, ecam_addr(8'd0, 5'd2, 3'd0, 10'd1), 2, 0);
        ar_at = ar_cycle;
        wait_read(8'h74, header, 200);
        check_fill(header, 1, `TRV_AXI_RESP_OKAY, header_word(2'd2, 10'd1),
                   "root port header read beside a port out of tags");
        if (header.last_cycle - ar_at > latency_max) latency_max = header.last_cycle - ar_at;
      end
      $display("  %0d reads to the hung port, other ports: AR to R last at most %0d cycles",
               count, latency_max);
      // A read held by the hung port would wait a timeout of thousands of
      // cycles; the bench's completer latency spreads normal reads over 40 to 70
      check(latency_max <= 100, $sformatf(
            "read beside a port out of tags took %0d cycles", latency_max));
      check(cto_cycle[1] == 0, "timeout before the reads of the other ports");

      for (int k = 0; k < count; k++) begin
        wait_read(8'(8'h40 + k), r, 3000);
        check_fill(r, len + 1, `TRV_AXI_RESP_SLVERR, 0, "read to the hung port");
      end
      hung_port = -1;
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the port out of tags");
      for (int id = 8'h40; id <= 8'h74; id++)
      check(read_results[id].size() == 0, $sformatf("id %0d answered more than once", id));
    end

    // Port 1 hangs with every tag taken by reads. Its configuration writes
    // park, one at once and one at its side queue turn, and the writes of
    // other IDs pass them.
    $display("configuration writes beside a port out of tags");
    begin
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      logic [ 47:0] header_addr;
      logic [  1:0] held_resp;
      longint       start;
      longint       at;
      longint       latency_max;
      longint       offered;
      int           writes_before;
      hung_port = 1;
      cto_cycle[1] = 0;
      for (int k = 0; k < TAGS; k++) send_ar(8'(8'h40 + k), mem_base(1) + 48'(64 * k), 2, 0);
      start = cycle;
      writes_before = cfg_writes;

      // ID 0x28 finds no tag at once, and a doorbell of its ID follows it
      config_write_start(8'h28, 1);
      doorbell(8'h28, 2, 0, at);

      // ID 0x29 parks behind its own header write, whose B is held back
      bready_pct = 0;
      header_addr = ecam_addr(8'd0, 5'd1, 3'd0, 10'd9);
      data = {random_line()};
      strb = {64'hf << (4 * header_addr[5:2])};
      fork
        send_aw(8'h29, header_addr, 2, 0);
        send_w(data, strb);
      join
      config_write_start(8'h29, 1);
      repeat (10) @(posedge clk);
      bready_pct = 100;

      // Writes of other IDs, to healthy ports and to a root port header,
      // timed from the cycle their AW is offered
      latency_max = 0;
      for (int k = 0; k < 6; k++) begin
        logic [1:0] other_resp;
        offered = cycle;
        doorbell(8'(8'h2b + k), 2 + k % 2, 1 + k, at);
        wait_write(8'(8'h2b + k), other_resp, 200);
        check(other_resp == `TRV_AXI_RESP_OKAY, "doorbell beside a port out of tags BRESP");
        if (cycle - offered > latency_max) latency_max = cycle - offered;
      end
      header_addr = ecam_addr(8'd0, 5'd3, 3'd0, 10'd11);
      data = {random_line()};
      strb = {64'hf << (4 * header_addr[5:2])};
      offered = cycle;
      fork
        send_aw(8'h2a, header_addr, 2, 0);
        send_w(data, strb);
      join
      wait_write(8'h2a, held_resp, 200);
      check(held_resp == `TRV_AXI_RESP_OKAY, "header write beside a port out of tags BRESP");
      if (cycle - offered > latency_max) latency_max = cycle - offered;
      $display("  writes beside a port out of tags: AW offered to B at most %0d cycles",
               latency_max);
      // A read held by the hung port would wait a timeout of thousands of
      // cycles; the bench's completer latency spreads normal reads over 40 to 70
      check(latency_max <= 100, $sformatf(
            "write beside a port out of tags took %0d cycles", latency_max));
      check(cycle - start < TIMEOUT, $sformatf(
            "writes beside a port out of tags took %0d cycles", cycle - start));
      check(cto_cycle[1] == 0, "timeout before the writes of the other IDs");
      check(cfg_writes == writes_before + 2, "header writes beside a port out of tags");
      check(b_count(8'h28) == 0, "B of id 0x28 before its configuration write was sent");
      check(b_count(8'h29) == 1, "B of id 0x29 for its header write only");

      // The reads time out, and the configuration writes take their tags
      // once the reuse hold ends
      for (int k = 0; k < TAGS; k++) begin
        wait_read(8'(8'h40 + k), r, 3000);
        check_fill(r, 1, `TRV_AXI_RESP_SLVERR, 0, "read to the port out of tags");
      end
      hung_port = -1;
      wait_write(8'h29, held_resp, 100);
      check(held_resp == `TRV_AXI_RESP_OKAY, "header write of id 0x29 BRESP");
      wait_write(8'h28, held_resp, 3000);
      check(held_resp == `TRV_AXI_RESP_OKAY, "parked configuration write of id 0x28 BRESP");
      check(cfgwr_cycle[1] > cto_cycle[1], "parked configuration write sent before a tag was free");
      wait_write(8'h28, held_resp, 200);
      check(held_resp == `TRV_AXI_RESP_OKAY, "doorbell of id 0x28 BRESP");
      wait_write(8'h29, held_resp, 3000);
      check(held_resp == `TRV_AXI_RESP_OKAY, "parked configuration write of id 0x29 BRESP");
      check_writes(posted_expect, "doorbells beside a port out of tags");
      posted_expect = {};
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the configuration writes beside a port out of tags");
      for (int id = 8'h28; id < 8'h60; id++)
      check(read_results[id].size() == 0 && write_results[id].size() == 0, $sformatf(
            "id %0d answered more than once", id));
    end

    // Port 1 hangs with every tag held by configuration writes. Eight more
    // park in its wait class, a write of another class still parks, and the
    // ninth write that waits on port 1 holds the write channels until a
    // parked write of its class can leave.
    $display("configuration writes past the wait class of a hung port");
    begin
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      logic [511:0] held_data[3][$];
      logic [ 63:0] held_strb[3][$];
      logic [ 47:0] held_addr[3];
      logic [  7:0] held_id[3];
      int           held_port[3];
      logic [  1:0] held_resp;
      longint       start;
      longint       offered;
      longint       accept_max;
      longint       bell_at[$];
      longint       latency_max;
      longint       held_aw[3];
      longint       held_w[3];
      int           sent_before;
      program_config(0, 8 * TIMEOUT);
      hung_port = 1;
      cto_cycle[1] = 0;
      start = cycle;
      sent_before = np_count[1];

      // IDs 0x00 to 0x1f take every tag of port 1
      for (int k = 0; k < TAGS; k++) config_write_start(8'(k), 1);
      repeat (20) @(posedge clk);
      check(np_count[1] - sent_before == TAGS, $sformatf(
            "%0d CfgWr sent to the hung port, expected %0d", np_count[1] - sent_before, TAGS));

      // IDs 0x28 to 0x2f find no tag, and the class of port 1 takes all 8
      accept_max = 0;
      for (int k = 0; k < 8; k++) begin
        offered = cycle;
        config_write_start(8'(8'h28 + k), 1);
        if (cycle - offered > accept_max) accept_max = cycle - offered;
      end
      $display("  parked configuration writes: AW offered to W taken at most %0d cycles",
               accept_max);
      check(accept_max <= 20, $sformatf(
            "configuration write parked in its class took %0d cycles to be taken", accept_max));
      check(np_count[1] - sent_before == TAGS, "CfgWr sent to a port without a free tag");

      // ID 0x4b owes a locally answered B, held here, so its doorbell waits in
      // the class of the other destinations, which keeps its own entries
      bready_pct = 0;
      data = {random_line()};
      strb = {'1};
      fork
        send_aw(8'h4b, 48'h0000_0800_0000, 6, 0);
        send_w(data, strb);
      join
      latency_max = 0;
      begin
        longint at;
        doorbell(8'h4b, 2, 0, at);
        bell_at.push_back(at);
        for (int k = 0; k < 4; k++) begin
          doorbell(8'(8'h46 + k), 2 + k % 2, 1 + k, at);
          bell_at.push_back(at);
        end
      end
      repeat (40) @(posedge clk);
      foreach (bell_at[k]) begin
        if ((k < posted_tlps.size()) && (posted_tlps[k].first_cycle - bell_at[k] > latency_max))
          latency_max = posted_tlps[k].first_cycle - bell_at[k];
      end
      $display("  doorbells beside a full class: AW to TLP at most %0d cycles", latency_max);
      check(posted_tlps.size() == bell_at.size(), $sformatf(
            "%0d doorbell TLPs beside a full class, expected %0d", posted_tlps.size(),
            bell_at.size()));
      check(latency_max <= 24, $sformatf("doorbell AW to TLP %0d cycles", latency_max));
      check_writes(posted_expect, "doorbells beside a full class");
      posted_expect = {};
      bready_pct = 100;
      wait_write(8'h4b, held_resp, 200);
      check(held_resp == `TRV_AXI_RESP_DECERR, "decode miss of id 0x4b BRESP");
      wait_write(8'h4b, held_resp, 200);
      check(held_resp == `TRV_AXI_RESP_OKAY, "held doorbell of id 0x4b BRESP");
      for (int k = 0; k < 4; k++) begin
        wait_write(8'(8'h46 + k), held_resp, 200);
        check(held_resp == `TRV_AXI_RESP_OKAY, "doorbell beside a full class BRESP");
      end

      // The ninth write to port 1 that waits, a doorbell behind it, and a
      // third write, in AW order on both channels
      held_id   = '{8'h30, 8'h4a, 8'h4c};
      held_port = '{1, 3, 2};
      held_addr = '{ecam_addr(sec_bus(1), 5'd0, 3'd0, 10'd0), mem_base(3) + 48'h8040,
                    mem_base(2) + 48'h8080};
      for (int k = 0; k < 3; k++) begin
        held_data[k] = {random_line()};
        held_strb[k] = {64'hf << (4 * held_addr[k][5:2])};
        held_aw[k] = 0;
        held_w[k] = 0;
        if (k > 0)
          expect_writes(held_port[k], held_addr[k], 6, held_data[k], held_strb[k], 256,
                        posted_expect);
      end
      fork
        for (int k = 0; k < 3; k++) begin
          send_aw(held_id[k], held_addr[k], (k == 0) ? 2 : 6, 0);
          held_aw[k] = aw_cycle;
        end
        for (int k = 0; k < 3; k++) begin
          send_w(held_data[k], held_strb[k]);
          held_w[k] = cycle;
        end
      join_none
      repeat (200) @(posedge clk);
      check(held_aw[0] != 0 && held_aw[1] != 0, "ninth write or the one behind it not taken on AW");
      check(held_aw[2] == 0, "third write taken on AW while the ninth waits");
      check(held_w[0] == 0, "W of the ninth write taken while its class had no room");
      check(posted_tlps.size() == 0, "doorbell behind the ninth write sent while it waits");
      check(cto_cycle[1] == 0, "timeout before the checks of the ninth write");
      check(cycle - start < 8 * TIMEOUT, $sformatf(
            "writes past the wait class took %0d cycles", cycle - start));

      // The timeouts answer the tags, a parked write of the class takes one
      // once it is free again and leaves, and the ninth parks in its place
      while ((cto_cycle[1] == 0) && (cycle - start < 20 * TIMEOUT)) @(posedge clk);
      check(cto_cycle[1] != 0, "no timeout on the hung port");
      hung_port = -1;
      for (int k = 0; k < TAGS; k++) begin
        wait_write(8'(k), held_resp, 3000);
        check(held_resp == `TRV_AXI_RESP_OKAY, "timed-out configuration write BRESP");
      end
      // A timed-out tag is held for one more timeout period before reuse
      for (int k = 0; k < 8; k++) begin
        wait_write(8'(8'h28 + k), held_resp, 3 * 8 * TIMEOUT);
        check(held_resp == `TRV_AXI_RESP_OKAY, "parked configuration write BRESP");
      end
      for (int k = 0; k < 3; k++) begin
        wait_write(held_id[k], held_resp, 3000);
        check(held_resp == `TRV_AXI_RESP_OKAY, "BRESP of the writes behind the full class");
      end
      check(held_w[0] > cto_cycle[1], $sformatf(
            "W of the ninth write taken at %0d, timeout at %0d", held_w[0], cto_cycle[1]));
      check(held_aw[2] > cto_cycle[1], "third write taken on AW before the timeout");
      if (posted_tlps.size() != 0)
        check(posted_tlps[0].first_cycle > cto_cycle[1], "doorbell behind the ninth write early");
      check_writes(posted_expect, "doorbells behind the ninth write");
      posted_expect = {};
      check(np_count[1] - sent_before == TAGS + 9, $sformatf(
            "%0d CfgWr sent to port 1, expected %0d", np_count[1] - sent_before, TAGS + 9));
      program_config(0, TIMEOUT);
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the writes past the wait class");
      for (int id = 0; id < 8'h50; id++)
      check(write_results[id].size() == 0, $sformatf("id %0d answered more than once", id));
    end

    // The timer of a configuration write starts when its CfgWr is queued,
    // which is the W handshake here, not when it takes its tag
    $display("configuration write with a late W beat");
    begin
      logic [511:0] data[$];
      logic [ 63:0] strb[$];
      logic [  1:0] late_resp;
      hung_port = 2;
      cto_cycle[2] = 0;
      data = {random_line()};
      strb = {64'hf};
      send_aw(8'h2e, ecam_addr(sec_bus(2), 5'd0, 3'd0, 10'd0), 2, 0);
      repeat (2 * TIMEOUT) @(posedge clk);
      check(cto_cycle[2] == 0, "timeout of a configuration write before its W beat");
      check(b_count(8'h2e) == 0, "B of a configuration write before its W beat");
      send_w(data, strb);
      wait_write(8'h2e, late_resp, 3 * TIMEOUT);
      check(late_resp == `TRV_AXI_RESP_OKAY, "timed-out configuration write BRESP");
      check(cto_cycle[2] != 0, "no timeout of the configuration write");
      check(cto_cycle[2] - w_cycle >= TIMEOUT, $sformatf(
            "configuration write timed out %0d cycles after its W beat", cto_cycle[2] - w_cycle));
      check(cto_cycle[2] - w_cycle <= TIMEOUT + TIMEOUT / 4 + 20, $sformatf(
            "configuration write timed out %0d cycles after its W beat", cto_cycle[2] - w_cycle));
      hung_port = -1;
      repeat (600) @(posedge clk);
      check(idle == '1, "idle after the late W beat");
      check(write_results[8'h2e].size() == 0, "configuration write answered twice");
    end

    $display("reset under traffic");
    begin
      fork
        send_ar(8'hd1, mem_base(0) + 48'h200, 6, 3);
        send_ar(8'hd2, mem_base(3) + 48'h200, 6, 7);
      join_none
      begin
        logic [511:0] data[$];
        logic [ 63:0] strb[$];
        data = {random_line(), random_line(), random_line()};
        strb = {'1, '1, '1};
        fork
          send_aw(8'hd3, mem_base(1) + 48'h400, 6, 2);
          send_w(data, strb);
        join
      end
      repeat (8) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      reset_epoch++;
      repeat (4) @(negedge clk);
      for (int p = 0; p < P; p++) begin
        np_tlps[p]   = {};
        rel_queue[p] = {};
      end
      posted_tlps = {};
      in_tlp = 0;
      for (int id = 0; id < 256; id++) begin
        read_results[id] = {};
        write_results[id] = {};
        collecting[id].data = {};
        collecting[id].beat_resp = {};
      end
      cpl_wr_valid = '0;
      cpl_end_valid = '0;
      cpl_arrive_valid = '0;
      s_axi_arvalid = 1'b0;
      s_axi_awvalid = 1'b0;
      s_axi_wvalid = 1'b0;
      rel_valid = 1'b0;
      check(!s_axi_rvalid && !s_axi_bvalid && !txr_valid && !cfg_req_valid, "quiet in reset");
      rst_n = 1'b1;
      fork
        read_case("read right after reset", 2, mem_base(2) + 48'h600, 6, 1);
        write_case("write right after reset", 3, mem_base(3) + 48'h800, 6, 1);
      join
      repeat (40) @(posedge clk);
      check(idle == '1, "idle after reset traffic");
    end

    // The slow port answers one request at a time, so a long queue of reads
    // for it would time out under the usual period
    $display("concurrent traffic, shared IDs");
    program_config(0, 8 * TIMEOUT);
    txr_ready_pct = 70;
    rready_pct = 60;
    bready_pct = 60;
    slow_port = 0;
    threads_done = 0;
    for (int thread = 0; thread < 6; thread++)
    fork
      begin
        for (int k = 0; k < 40; k++) begin
          if ($urandom_range(2) == 0) concurrent_write();
          else concurrent_read();
        end
        threads_done++;
      end
    join_none
    while (threads_done != 6) @(posedge clk);
    drain_concurrent(40000);
    slow_port = -1;
    program_config(0, TIMEOUT);

    $display("random mix");
    txr_ready_pct = 60;
    rready_pct = 70;
    bready_pct = 70;
    for (int k = 0; k < RANDOM_OPS; k++) begin
      int port;
      int kind;
      logic [47:0] addr;
      port = $urandom_range(P - 1);
      kind = $urandom_range(3);
      addr = mem_base(port) + 48'($urandom_range(255)) * 4096 + 48'($urandom_range(56)) * 64 +
          48'($urandom_range(63));
      case (kind)
        0: write_case("random write", port, addr & ~48'h3f, 6, $urandom_range(7));
        1: write_case("random narrow write", port, addr, 2, 0);
        2: read_case("random read", port, addr & ~48'h3f, 6, $urandom_range(7), 0);
        default: read_case("random short read", port, addr, 2, 0, 0);
      endcase
    end
    repeat (50) @(posedge clk);
    check(idle == '1, "idle at the end");
`endif
`endif

    if (errors == 0) $display("PASS %s: %0d checks", BENCH, checks);
    else $display("FAIL %s: %0d errors in %0d checks", BENCH, errors, checks);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL %s: watchdog", BENCH);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */

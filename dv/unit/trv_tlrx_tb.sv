// ============================================================================
// trv_tlrx_tb.sv : directed unit testbench for trv_tlrx
// ============================================================================

`include "trv_defs.vh"

// Expected values are built in int arithmetic from header fields
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

module trv_tlrx_tb;

  localparam int P = 4;
  localparam int PORT = 1;
  localparam int IBD_W = `TRV_IBD_W;
  localparam int DATA_W = `TRV_DATA_W;
  localparam int TAGS = 1 << `TRV_TAG_IDX_W;

  // Requester IDs on and off the port's secondary bus range
  localparam logic [15:0] RID_IN = 16'h1200;
  localparam logic [15:0] RID_OUT = 16'h3400;
  localparam logic [63:0] MSI_ADDR = 64'h0000_0000_FEE0_0040;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           s_rx_valid = 1'b0;
  logic                           s_rx_ready;
  logic                           s_rx_sop = 1'b0;
  logic                           s_rx_eop = 1'b0;
  logic [             DATA_W-1:0] s_rx_data = '0;
  logic [     `TRV_LAST_DW_W-1:0] s_rx_last_dw = '0;
  logic [       P*`TRV_CFG_W-1:0] cfg_all = '0;
  logic [                  P-1:0] port_running = '1;
  logic                           discard = 1'b0;
  logic                           link_disable = 1'b0;
  logic                           commit_pending = 1'b0;
  logic                           quiesce;
  logic                           ibd_valid;
  logic                           ibd_ready = 1'b1;
  logic [              IBD_W-1:0] ibd;
  logic [             DATA_W-1:0] pb_rd_data;
  logic [     `TRV_PB_LINE_W-1:0] pb_rd_next;
  logic                           pb_peer_rd_grant;
  logic [     `TRV_PB_LINE_W-1:0] pb_peer_rd_next;
  logic                           cpl_wr_valid;
  logic [             DATA_W-1:0] cpl_wr_data;
  logic                           cpl_end_valid;
  logic                           cpl_end_ok;
  logic                           cpl_arrive_valid;
  logic [         `TRV_IBD_W-1:0] cpl_arrive_desc;
  logic [               TAGS-1:0] tag_pending = '0;
  logic [TAGS*`TRV_TAG_GEN_W-1:0] tag_gen = '0;
  logic [                    1:0] ret_ph;
  logic [                    7:0] ret_pd;
  logic [          `TRV_EV_W-1:0] ev;
  logic [                  127:0] ev_hdr;
  logic [                   15:0] ev_src_id;
  logic                           trig_fatal;
  logic                           trig_nonfatal;
  logic                           trig_malformed;
  logic                           idle;

  // Lines of stored writes go back at once, as the write engine would
  logic                           free_valid = 1'b0;
  logic [     `TRV_PB_LINE_W-1:0] free_head = '0;
  logic [     `TRV_PB_LINE_W-1:0] free_tail = '0;
  logic [   `TRV_PB_NLINES_W-1:0] free_nlines = '0;
  logic [                    5:0] free_pd = '0;

  always #1 clk = !clk;

  trv_tlrx #(
      .NUM_PORTS(P),
      .PORT_ID  (PORT)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_rx_valid      (s_rx_valid),
      .s_rx_ready      (s_rx_ready),
      .s_rx_sop        (s_rx_sop),
      .s_rx_eop        (s_rx_eop),
      .s_rx_data       (s_rx_data),
      .s_rx_last_dw    (s_rx_last_dw),
      .cfg_all         (cfg_all),
      .port_running    (port_running),
      .discard         (discard),
      .link_disable    (link_disable),
      .commit_pending  (commit_pending),
      .quiesce         (quiesce),
      .ibd_valid       (ibd_valid),
      .ibd_ready       (ibd_ready),
      .ibd             (ibd),
      .pb_rd_en        (1'b0),
      .pb_rd_line      ('0),
      .pb_rd_data      (pb_rd_data),
      .pb_rd_next      (pb_rd_next),
      .pb_peer_rd_en   (1'b0),
      .pb_peer_rd_line ('0),
      .pb_peer_rd_grant(pb_peer_rd_grant),
      .pb_peer_rd_next (pb_peer_rd_next),
      .dw_free_valid   (free_valid),
      .dw_free_head    (free_head),
      .dw_free_tail    (free_tail),
      .dw_free_nlines  (free_nlines),
      .dw_free_pd      (free_pd),
      .pc_free_valid   (1'b0),
      .pc_free_head    ('0),
      .pc_free_tail    ('0),
      .pc_free_nlines  ('0),
      .pc_free_pd      ('0),
      .cpl_wr_valid    (cpl_wr_valid),
      .cpl_wr_data     (cpl_wr_data),
      .cpl_end_valid   (cpl_end_valid),
      .cpl_end_ok      (cpl_end_ok),
      .cpl_arrive_valid(cpl_arrive_valid),
      .cpl_arrive_desc (cpl_arrive_desc),
      .tag_pending     (tag_pending),
      .tag_gen         (tag_gen),
      .ret_ph          (ret_ph),
      .ret_pd          (ret_pd),
      .ev              (ev),
      .ev_hdr          (ev_hdr),
      .ev_src_id       (ev_src_id),
      .trig_fatal      (trig_fatal),
      .trig_nonfatal   (trig_nonfatal),
      .trig_malformed  (trig_malformed),
      .idle            (idle)
  );

  // ==========================================================================
  // Port configuration
  // ==========================================================================
  // Port 1 owns bus 0x10 to 0x1F, port 2 the memory window at 0xA000_0000,
  // every other window is closed (base above limit).
  function automatic logic [`TRV_CFG_W-1:0] port_cfg(int port, bit bme, bit p2p);
    logic [`TRV_CFG_W-1:0] c;
    c = '0;
    c[`TRV_CFG_MEM_BASE] = 12'hFFF;
    c[`TRV_CFG_PREF_BASE] = '1;
    c[`TRV_CFG_MSI_BASE] = '1;
    c[`TRV_CFG_MPS] = `TRV_MPS_512;
    if (port == PORT) begin
      c[`TRV_CFG_SEC_BUS] = 8'h10;
      c[`TRV_CFG_SUB_BUS] = 8'h1F;
      c[`TRV_CFG_MSI_BASE] = 52'h0_0000_FEE00;
      c[`TRV_CFG_MSI_LIMIT] = 52'h0_0000_FEE0F;
      c[`TRV_CFG_BME] = bme;
      c[`TRV_CFG_P2P_EN] = p2p;
    end
    if (port == 2) begin
      c[`TRV_CFG_MEM_BASE]  = 12'hA00;
      c[`TRV_CFG_MEM_LIMIT] = 12'hA0F;
    end
    return c;
  endfunction

  task automatic configure(bit bme, bit p2p = 1'b1);
    for (int p = 0; p < P; p++) cfg_all[p*`TRV_CFG_W+:`TRV_CFG_W] = port_cfg(p, bme, p2p);
  endtask

  // ==========================================================================
  // TLP images (header DWs as the PCI Express Base Specification writes them)
  // ==========================================================================
  function automatic logic [31:0] dw0(int fmt, int kind, int len, bit td = 0, bit ep = 0);
    return (32'(fmt) << 29) | (32'(kind) << 24) | (32'(td) << 15) | (32'(ep) << 14) |
        32'(len & 10'h3ff);
  endfunction

  function automatic void mem_req(ref logic [31:0] t[$], input bit write, input logic [63:0] addr,
                                  input int len, input logic [15:0] rid, input logic [3:0] fbe,
                                  input logic [3:0] lbe, input bit td = 0);
    bit four;
    four = (addr[63:32] != 0);
    t.delete();
    t.push_back(dw0({write, four}, 0, len, td));
    t.push_back({rid, 8'h05, lbe, fbe});
    if (four) t.push_back(addr[63:32]);
    t.push_back({addr[31:2], 2'b00});
    if (write) for (int i = 0; i < len; i++) t.push_back(32'hA5000000 + i);
  endfunction

  function automatic void message(ref logic [31:0] t[$], input int route, input logic [7:0] code,
                                  input logic [15:0] rid);
    t.delete();
    t.push_back(dw0(3'b001, 5'b10000 | route, 0));
    t.push_back({rid, 8'h00, code});
    t.push_back(32'd0);
    t.push_back(32'd0);
  endfunction

  function automatic void completion(ref logic [31:0] t[$], input int len, input logic [7:0] tag);
    t.delete();
    t.push_back(dw0(3'b010, 5'b01010, len));
    t.push_back({16'h0100, 3'b000, 1'b0, 12'(len * 4)});
    t.push_back({8'h00, 5'(PORT), 3'b000, tag, 8'h00});
    for (int i = 0; i < len; i++) t.push_back(32'hC0000000 + i);
  endfunction

  function automatic void io_read(ref logic [31:0] t[$], input logic [15:0] rid);
    t.delete();
    t.push_back(dw0(3'b000, 5'b00010, 1));
    t.push_back({rid, 8'h0A, 4'h0, 4'hF});
    t.push_back(32'h0000_1000);
  endfunction

  function automatic void cfg_write(ref logic [31:0] t[$], input logic [15:0] rid);
    t.delete();
    t.push_back(dw0(3'b010, 5'b00100, 1));
    t.push_back({rid, 8'h09, 4'h0, 4'hF});
    t.push_back(32'h0000_0010);
    t.push_back(32'h1234_5678);
  endfunction

  // ==========================================================================
  // Stream driver
  // ==========================================================================
  // cfg_mid, when set, is applied to port 1 after the sop beat has been
  // taken. run_mid ends the discard there as a commit would, and cut_mid
  // starts it with the link disabled as a trigger would.
  task automatic send(logic [31:0] t[$], int extra_beats = 0, bit change_mid = 0,
                      logic [`TRV_CFG_W-1:0] cfg_mid = '0, bit run_mid = 0, bit cut_mid = 0);
    int beats;
    int total;
    total = t.size();
    beats = (total + 15) / 16 + extra_beats;
    for (int b = 0; b < beats; b++) begin
      s_rx_valid <= 1'b1;
      s_rx_sop   <= (b == 0);
      s_rx_eop   <= (b == beats - 1);
      for (int i = 0; i < 16; i++) s_rx_data[i*32+:32] <= (b * 16 + i < total) ? t[b*16+i] : 32'd0;
      s_rx_last_dw <= (b == beats - 1) ? 4'((total - 1) % 16) : 4'd15;
      @(posedge clk);
      while (!s_rx_ready) @(posedge clk);
      if (b == 0 && change_mid) cfg_all[PORT*`TRV_CFG_W+:`TRV_CFG_W] <= cfg_mid;
      if (b == 0 && run_mid) discard <= 1'b0;
      if (b == 0 && cut_mid) begin
        discard      <= 1'b1;
        link_disable <= 1'b1;
      end
    end
    s_rx_valid <= 1'b0;
    s_rx_sop   <= 1'b0;
    s_rx_eop   <= 1'b0;
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  int                   errors = 0;
  int                   ph_sum = 0;
  int                   pd_sum = 0;
  logic [    IBD_W-1:0] desc_q                 [$];
  logic [`TRV_EV_W-1:0] ev_seen = '0;
  int                   malformed_triggers = 0;
  int                   message_triggers = 0;
  int                   cpl_writes = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  // Blocking updates, so that clear() between cases cannot race them
  always @(posedge clk) begin
    if (rst_n) begin
      ph_sum  = ph_sum + ret_ph;
      pd_sum  = pd_sum + ret_pd;
      ev_seen = ev_seen | ev;
      if (trig_malformed) malformed_triggers = malformed_triggers + 1;
      if (trig_fatal || trig_nonfatal) message_triggers = message_triggers + 1;
      if (cpl_wr_valid || cpl_end_valid) cpl_writes = cpl_writes + 1;
      if (ibd_valid && ibd_ready) desc_q.push_back(ibd);
    end
  end

  // Stored writes are freed one cycle after their descriptor is taken
  always @(posedge clk) begin
    free_valid <= 1'b0;
    if (ibd_valid && ibd_ready && ibd[`TRV_IBD_CLASS] == `TRV_CLASS_P && ibd[`TRV_IBD_DATA]) begin
      free_valid  <= 1'b1;
      free_head   <= ibd[`TRV_IBD_HEAD];
      free_tail   <= ibd[`TRV_IBD_TAIL];
      free_nlines <= ibd[`TRV_IBD_NLINES];
      free_pd     <= ibd[`TRV_IBD_PD];
    end
  end

  task automatic settle();
    repeat (12) @(posedge clk);
  endtask

  task automatic clear();
    settle();
    desc_q.delete();
    ev_seen = '0;
    ph_sum = 0;
    pd_sum = 0;
    malformed_triggers = 0;
    message_triggers = 0;
    cpl_writes = 0;
  endtask

  // One TLP is sent and its outcome compared with the expected one
  task automatic expect_outcome(string what, logic [31:0] t[$], int exp_class, int exp_kind,
                                int exp_pd, int exp_ph, int exp_pd_ret, int exp_event,
                                int extra_beats = 0);
    clear();
    send(t, extra_beats);
    settle();
    if (exp_class < 0) begin
      if (desc_q.size() != 0) fail($sformatf("%s: descriptor produced", what));
    end else if (desc_q.size() != 1) begin
      fail($sformatf("%s: %0d descriptors, expected 1", what, desc_q.size()));
    end else begin
      if (desc_q[0][`TRV_IBD_CLASS] != exp_class)
        fail($sformatf("%s: class %0d, expected %0d", what, desc_q[0][`TRV_IBD_CLASS], exp_class));
      if (desc_q[0][`TRV_IBD_KIND] != exp_kind)
        fail($sformatf("%s: kind %0d, expected %0d", what, desc_q[0][`TRV_IBD_KIND], exp_kind));
      if (exp_pd >= 0 && desc_q[0][`TRV_IBD_PD] != exp_pd)
        fail($sformatf("%s: PD %0d, expected %0d", what, desc_q[0][`TRV_IBD_PD], exp_pd));
    end
    if (ph_sum != exp_ph || pd_sum != exp_pd_ret)
      fail($sformatf(
           "%s: posted credits %0d/%0d returned, expected %0d/%0d",
           what,
           ph_sum,
           pd_sum,
           exp_ph,
           exp_pd_ret
           ));
    if (exp_event >= 0 && !ev_seen[exp_event])
      fail($sformatf("%s: event %0d not logged (events %h)", what, exp_event, ev_seen));
    if ((exp_event == `TRV_EV_MALFORMED) != (malformed_triggers == 1))
      fail($sformatf("%s: %0d malformed triggers", what, malformed_triggers));
    if (!idle) fail($sformatf("%s: not idle afterwards", what));
    $display("case %-44s done", what);
  endtask

  task automatic expect_event_alone(string what, int exp_event);
    if (ev_seen != (`TRV_EV_W'(1) << exp_event))
      fail($sformatf("%s: events %h logged, expected event %0d alone", what, ev_seen, exp_event));
  endtask

  // A discarded TLP logs nothing, triggers nothing and writes no completion
  task automatic expect_discarded(string what);
    if (ev_seen != '0) fail($sformatf("%s: events %h logged", what, ev_seen));
    if (message_triggers != 0) fail($sformatf("%s: error message trigger", what));
    if (cpl_writes != 0) fail($sformatf("%s: completion pool written", what));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  initial begin
    logic [31:0] t[$];
    logic [`TRV_CFG_W-1:0] new_cfg;

    configure(1'b1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Normal routing with Bus Master Enable set
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    expect_outcome("MWr 256 bytes", t, `TRV_CLASS_P, `TRV_PK_MEM, 16, 1, 16, -1);
    mem_req(t, 0, 64'h1_0000_0000, 128, RID_IN, 4'hF, 4'hF);
    expect_outcome("MRd 512 bytes", t, `TRV_CLASS_NP, `TRV_NK_MRD, 0, 0, 0, -1);
    mem_req(t, 0, 64'h0000_0000_A000_0000, 1, RID_IN, 4'hF, 4'h0);
    expect_outcome("MRd to a peer window", t, `TRV_CLASS_NP, `TRV_NK_UR, 0, 0, 0,
                   `TRV_EV_UNSUP_REQ);
    mem_req(t, 0, 64'h1_0000_0000, 1, RID_OUT, 4'hF, 4'h0);
    expect_outcome("MRd from outside the bus range", t, `TRV_CLASS_NP, `TRV_NK_UR, 0, 0, 0,
                   `TRV_EV_BUS_RANGE);

    // A failed check stops the later checks and the routing
    mem_req(t, 1, 64'h1_0000_0000, 1, RID_IN, 4'hF, 4'h0);
    t[0][14] = 1'b1;
    expect_outcome("poisoned MWr", t, -1, 0, 0, 1, 1, `TRV_EV_POISONED);
    expect_event_alone("poisoned MWr", `TRV_EV_POISONED);
    mem_req(t, 1, 64'h1_0000_0000, 1, RID_OUT, 4'hF, 4'h0);
    t[0][14] = 1'b1;
    expect_outcome("poisoned MWr from outside the bus range", t, -1, 0, 0, 1, 1,
                   `TRV_EV_BUS_RANGE);
    expect_event_alone("poisoned MWr from outside the bus range", `TRV_EV_BUS_RANGE);
    io_read(t, RID_OUT);
    expect_outcome("IORd from outside the bus range", t, `TRV_CLASS_NP, `TRV_NK_UR, 0, 0, 0,
                   `TRV_EV_BUS_RANGE);
    expect_event_alone("IORd from outside the bus range", `TRV_EV_BUS_RANGE);

    // Peer writes need the target port running
    mem_req(t, 1, 64'h0000_0000_A000_0100, 8, RID_IN, 4'hF, 4'hF);
    expect_outcome("peer MWr", t, `TRV_CLASS_P, `TRV_PK_PEER, 2, 1, 2, -1);
    if (desc_q.size() == 1 && desc_q[0][`TRV_IBD_DEST] != 3'b110) fail("peer MWr destination");
    port_running[2] = 1'b0;
    expect_outcome("peer MWr to a port not running", t, -1, 0, 0, 1, 2, `TRV_EV_P2P_DROP);
    port_running[2] = 1'b1;
    configure(1'b1, 1'b0);
    expect_outcome("peer MWr, peer-to-peer disabled", t, -1, 0, 0, 1, 2, `TRV_EV_P2P_DROP);
    configure(1'b1);

    // Malformed non-posted TLPs keep a descriptor that only returns credits
    mem_req(t, 0, 64'h1_0000_0FF0, 8, RID_IN, 4'hF, 4'hF);
    expect_outcome("MRd across 4 KB", t, `TRV_CLASS_NP, `TRV_NK_DROP, 0, 0, 0, `TRV_EV_MALFORMED);
    mem_req(t, 0, 64'h1_0000_0000, 4, RID_IN, 4'h5, 4'hF);
    expect_outcome("MRd with gapped first byte enables", t, `TRV_CLASS_NP, `TRV_NK_DROP, 0, 0, 0,
                   `TRV_EV_MALFORMED);
    cfg_write(t, RID_IN);
    expect_outcome("CfgWr of one DW", t, `TRV_CLASS_NP, `TRV_NK_UR, 1, 0, 0, `TRV_EV_UNSUP_REQ);
    t[0][15] = 1'b1;
    expect_outcome("CfgWr with TD set", t, `TRV_CLASS_NP, `TRV_NK_DROP, 1, 0, 0, `TRV_EV_MALFORMED);
    cfg_write(t, RID_IN);
    expect_outcome("CfgWr one beat longer than its header says", t, `TRV_CLASS_NP, `TRV_NK_DROP, 1,
                   0, 0, `TRV_EV_MALFORMED, 1);
    mem_req(t, 0, 64'h1_0000_0000, 1, RID_IN, 4'hF, 4'h0);
    t.push_front(32'h9000_0000);
    expect_outcome("MRd behind a prefix", t, `TRV_CLASS_NP, `TRV_NK_DROP, 0, 0, 0,
                   `TRV_EV_MALFORMED);

    // Fmt 101, 110 and 111 name no class, so no credit returns
    mem_req(t, 0, 64'h1_0000_0000, 1, RID_IN, 4'hF, 4'h0);
    t[0][31:29] = 3'b101;
    expect_outcome("MRd with Fmt 101", t, -1, 0, 0, 0, 0, `TRV_EV_MALFORMED);
    mem_req(t, 1, 64'h0000_0000_1000_0000, 1, RID_IN, 4'hF, 4'h0);
    t[0][31:29] = 3'b110;
    expect_outcome("MWr with Fmt 110", t, -1, 0, 0, 0, 0, `TRV_EV_MALFORMED);
    mem_req(t, 1, 64'h1_0000_0000, 1, RID_IN, 4'hF, 4'h0);
    t[0][31:29] = 3'b111;
    expect_outcome("MWr with Fmt 111", t, -1, 0, 0, 0, 0, `TRV_EV_MALFORMED);

    // The length and data flag of a dropped TLP give its data credits
    mem_req(t, 1, 64'h1_0000_0000, 256, RID_IN, 4'hF, 4'hF);
    t[0][28:24] = 5'b01100;
    expect_outcome("FetchAdd of 256 DW", t, `TRV_CLASS_NP, `TRV_NK_DROP, -1, 0, 0,
                   `TRV_EV_MALFORMED);
    if (desc_q.size() == 1 && (desc_q[0][`TRV_IBD_LEN] != 10'd256 || !desc_q[0][`TRV_IBD_DATA]))
      fail("FetchAdd of 256 DW: LEN or DATA of the dropped descriptor");

    // Malformed posted TLPs return their own credits, all of them
    mem_req(t, 1, 64'h1_0000_0000, 16, RID_IN, 4'hF, 4'hF);
    t.push_front(32'h9000_0000);
    expect_outcome("MWr behind a prefix", t, -1, 0, 0, 1, 4, `TRV_EV_MALFORMED);
    mem_req(t, 1, 64'h1_0000_0000, 16, RID_IN, 4'hF, 4'hF);
    t[0][9:0] = 10'd0;
    expect_outcome("MWr claiming 1024 DW, 16 sent", t, -1, 0, 0, 1, 256, `TRV_EV_MALFORMED);
    mem_req(t, 1, 64'h1_0000_0000, 256, RID_IN, 4'hF, 4'hF);
    expect_outcome("MWr over the maximum payload size", t, -1, 0, 0, 1, 64, `TRV_EV_MALFORMED);

    // Bus Master Enable clear: memory requests are not forwarded
    configure(1'b0);
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    expect_outcome("MWr, BME clear", t, -1, 0, 0, 1, 16, `TRV_EV_UNSUP_REQ);
    mem_req(t, 1, MSI_ADDR, 1, RID_IN, 4'hF, 4'h0);
    expect_outcome("MSI write, BME clear", t, -1, 0, 0, 1, 1, `TRV_EV_UNSUP_REQ);
    mem_req(t, 1, 64'h0000_0000_A000_0000, 8, RID_IN, 4'hF, 4'hF);
    expect_outcome("peer MWr, BME clear", t, -1, 0, 0, 1, 2, `TRV_EV_UNSUP_REQ);
    mem_req(t, 0, 64'h1_0000_0000, 128, RID_IN, 4'hF, 4'hF);
    expect_outcome("MRd, BME clear", t, `TRV_CLASS_NP, `TRV_NK_UR, 0, 0, 0, `TRV_EV_UNSUP_REQ);
    message(t, 3'b100, `TRV_MSG_ASSERT_INTA, RID_IN);
    expect_outcome("Assert_INTA, BME clear", t, `TRV_CLASS_P, `TRV_PK_INTX, 0, 1, 0, -1);
    message(t, 3'b000, `TRV_MSG_ERR_COR, RID_IN);
    expect_outcome("ERR_COR, BME clear", t, -1, 0, 0, 1, 0, `TRV_EV_ERR_COR);
    if (ev_src_id != RID_IN) fail("ERR_COR source ID");
    mem_req(t, 0, 64'h1_0000_0FF0, 8, RID_IN, 4'hF, 4'hF);
    expect_outcome("MRd across 4 KB, BME clear", t, `TRV_CLASS_NP, `TRV_NK_DROP, 0, 0, 0,
                   `TRV_EV_MALFORMED);

    // A change of the active set inside a TLP does not reach that TLP
    configure(1'b1);
    new_cfg = port_cfg(PORT, 1'b0, 1'b1);
    clear();
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    send(t, 0, 1'b1, new_cfg);
    settle();
    if (desc_q.size() != 1 || desc_q[0][`TRV_IBD_KIND] != `TRV_PK_MEM)
      fail("MWr routed under the set committed after its sop");
    clear();
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    send(t);
    settle();
    if (desc_q.size() != 0 || ph_sum != 1 || pd_sum != 16)
      fail("the next MWr is not routed under the new set");
    $display("case %-44s done", "set changed between sop and eop");

    // A port that is not running, with its link enabled, drops every TLP
    // whole and returns its credits, as after a link-up before the commit
    configure(1'b1);
    discard = 1'b1;
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    expect_outcome("MWr, port not running", t, -1, 0, 0, 1, 16, -1);
    expect_discarded("MWr, port not running");
    message(t, 3'b000, `TRV_MSG_ERR_FATAL, RID_IN);
    expect_outcome("ERR_FATAL, port not running", t, -1, 0, 0, 1, 0, -1);
    expect_discarded("ERR_FATAL, port not running");
    message(t, 3'b100, `TRV_MSG_ASSERT_INTA, RID_IN);
    expect_outcome("Assert_INTA, port not running", t, -1, 0, 0, 1, 0, -1);
    expect_discarded("Assert_INTA, port not running");
    mem_req(t, 1, 64'h1_0000_0000, 16, RID_IN, 4'hF, 4'hF);
    t[0][9:0] = 10'd0;
    expect_outcome("MWr claiming 1024 DW, port not running", t, -1, 0, 0, 1, 256, -1);
    expect_discarded("MWr claiming 1024 DW, port not running");
    mem_req(t, 0, 64'h1_0000_0000, 128, RID_IN, 4'hF, 4'hF);
    expect_outcome("MRd, port not running", t, `TRV_CLASS_NP, `TRV_NK_DROP, 0, 0, 0, -1);
    expect_discarded("MRd, port not running");
    cfg_write(t, RID_IN);
    expect_outcome("CfgWr, port not running", t, `TRV_CLASS_NP, `TRV_NK_DROP, 1, 0, 0, -1);
    expect_discarded("CfgWr, port not running");
    tag_pending[3] = 1'b1;
    completion(t, 4, 8'h03);
    expect_outcome("CplD for a pending tag, port not running", t, -1, 0, 0, 0, 0, -1);
    expect_discarded("CplD for a pending tag, port not running");
    tag_pending[3] = 1'b0;

    // A peer write toward a port that is not running returns the credits
    // of the port that received it
    discard = 1'b0;
    port_running[2] = 1'b0;
    mem_req(t, 1, 64'h0000_0000_A000_0100, 8, RID_IN, 4'hF, 4'hF);
    expect_outcome("peer MWr, target contained", t, -1, 0, 0, 1, 2, `TRV_EV_P2P_DROP);
    port_running[2] = 1'b1;

    // A TLP begun before the commit is still dropped with its credits
    discard = 1'b1;
    clear();
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    send(t, 0, 1'b0, '0, 1'b1);
    settle();
    if (desc_q.size() != 0 || ph_sum != 1 || pd_sum != 16)
      fail($sformatf(
           "MWr across the commit: %0d descriptors, credits %0d/%0d", desc_q.size(), ph_sum, pd_sum
           ));
    expect_discarded("MWr across the commit");
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    expect_outcome("MWr after the commit", t, `TRV_CLASS_P, `TRV_PK_MEM, 16, 1, 16, -1);

    // While the link is disabled the stream is drained and nothing returns
    discard = 1'b1;
    link_disable = 1'b1;
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    expect_outcome("MWr, link disabled", t, -1, 0, 0, 0, 0, -1);
    mem_req(t, 0, 64'h1_0000_0000, 128, RID_IN, 4'hF, 4'hF);
    expect_outcome("MRd, link disabled", t, -1, 0, 0, 0, 0, -1);
    discard = 1'b0;
    link_disable = 1'b0;

    // A trigger cuts the TLP in progress. Its posted credits return at once,
    // and a cut non-posted TLP may keep its own.
    clear();
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    send(t, 0, 1'b0, '0, 1'b0, 1'b1);
    settle();
    if (desc_q.size() != 0 || ph_sum != 1 || pd_sum != 16)
      fail($sformatf(
           "MWr cut by a trigger: %0d descriptors, credits %0d/%0d", desc_q.size(), ph_sum, pd_sum
           ));
    if (!idle) fail("MWr cut by a trigger: not idle afterwards");
    $display("case %-44s done", "MWr cut by a trigger");
    discard = 1'b0;
    link_disable = 1'b0;
    clear();
    mem_req(t, 1, 64'h1_0000_0000, 256, RID_IN, 4'hF, 4'hF);
    t[0][28:24] = 5'b01100;
    send(t, 0, 1'b0, '0, 1'b0, 1'b1);
    settle();
    if (desc_q.size() != 0 || ph_sum != 0 || pd_sum != 0)
      fail($sformatf(
           "FetchAdd cut by a trigger: %0d descriptors, posted credits %0d/%0d",
           desc_q.size(),
           ph_sum,
           pd_sum
           ));
    if (!idle) fail("FetchAdd cut by a trigger: not idle afterwards");
    $display("case %-44s done", "FetchAdd cut by a trigger");
    discard = 1'b0;
    link_disable = 1'b0;
    clear();
    mem_req(t, 1, 64'h1_0000_0000, 64, RID_IN, 4'hF, 4'hF);
    expect_outcome("MWr after the cut", t, `TRV_CLASS_P, `TRV_PK_MEM, 16, 1, 16, -1);

    if (errors == 0) $display("PASS trv_tlrx_tb");
    else $display("FAIL trv_tlrx_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL trv_tlrx_tb: timeout");
    $finish;
  end

endmodule

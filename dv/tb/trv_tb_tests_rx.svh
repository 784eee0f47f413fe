// ============================================================================
// trv_tb_tests_rx.svh : receive checks, credits and completion arrival
// ============================================================================

class trv_tests_rx;
  trv_env       env;
  trv_tests_ctn ctn;
  trv_tests_ord ord;
  trv_tests_out out;

  localparam int EV_CONTAIN        = 16;
  localparam bit [31:0] EV_ALL     = 32'h1_FFFF;

  // Requester buses outside the receiving port's secondary to subordinate
  // range, the first moved up by 0x20 where the port owns it
  localparam bit [7:0] FAR_BUS     = 8'h40;
  localparam bit [7:0] TOP_BUS     = 8'hFE;

  // Ring fill: RO writes each followed by a read, the last read finds the
  // epoch ring full and waits at enqueue
  localparam int RING_PAIRS        = 32;

  // Completion timer against B responses held twice as long
  localparam int RING_TIMEOUT      = 3000;
  localparam int RING_B_LATENCY    = 6000;

  // Link-down after the first completion of a 509-byte read
  localparam int CONTAIN_B_LATENCY = 1000;
  localparam int CONTAIN_SIZE      = 509;
  localparam int CONTAIN_LEAD      = 36;
  localparam int ANSWER_LIMIT      = 100;

  // Repeated completion while the read waits for an earlier write
  localparam int REPEAT_B_LATENCY  = 1500;

  // Cycles for an event or a credit return to settle after a TLP's eop
  localparam int SETTLE            = 120;

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env_handle);
    ord = new(env_handle);
    out = new(env_handle);
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "cpl_arrival_ring_full":  return 80000;
      "cpl_arrival_contain":    return 60000;
      "rx_reserved_fmt_credit": return 40000;
      "rx_check_priority":      return 120000;
      "cpl_repeat_unexpected":  return 60000;
      default:                  return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_rx tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "cpl_arrival_ring_full":  cpl_arrival_ring_full();
      "cpl_arrival_contain":    cpl_arrival_contain();
      "rx_reserved_fmt_credit": rx_reserved_fmt_credit();
      "rx_check_priority":      rx_check_priority();
      "cpl_repeat_unexpected":  cpl_repeat_unexpected();
      default:                  handled = 0;
    endcase
  endtask

  // ==========================================================================
  // cpl_arrival_ring_full
  // ==========================================================================
  // The completion of an outbound read is taken on s_rx long before the
  // timeout but waits behind a read that finds the epoch ring full. Each
  // port runs one case: configuration or memory read, trigger off or on.
  task cpl_arrival_ring_full();
    env.bring_up(4'b1111);
    ord.quiet_memory(RING_B_LATENCY);
    for (int p = 0; p < PORTS; p++) ring_full_read(p, p[0], p >= 2);
  endtask

  task ring_full_read(int port, bit memory, bit trigger);
    trv_cpu_req req;
    trv_ob_read read;
    trv_tlp cpl;
    trv_tlp writes[$];
    byte_queue_t bytes;
    bit [47:0] addr;
    bit [7:0] id;
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] expected;
    bit [31:0] status;
    string what;
    longint answer_cycle;
    int unfinished;
    int waited;

    out.set_timeout(port, RING_TIMEOUT, trigger ? 5'b00100 : 5'b00000);
    clear_logs(port);
    env.sb.auto_respond[port] = 0;
    env.cpu.ready_pct = 0;

    // One 4-byte read, its request seen on m_tx
    id = 8'(8'h50 + port);
    what = memory ? "memory read" : "configuration read";
    if (memory) addr = 48'(mem_window(port)) + 48'h2_0008;
    else addr = ECAM_ADDR + (48'(sec_bus(port)) << 20) + 48'h24;
    req = trv_cpu_req::make_read(id, addr, 4);
    env.cpu_issue(req);
    out.wait_request(port, read);
    if (read == null) return;
    bytes = out.bytes_of('h60 + port, 4);
    cpl = trv_tlp::completion(read.sent, device_rid(port), `TRV_CPL_SC, 4,
                              memory ? addr[6:0] : 7'd0, bytes);
    expect_data(read, bytes);
    for (int i = 0; i < 4; i++) expected[8*i+:8] = bytes[i];

    // Ring fill on both masters, then the completion
    for (int n = 0; n < RING_PAIRS; n++) begin
      bit [63:0] base;
      base = DMA_BASE + (64'(port) << 24) + 64'h30_0000 + 64'(n) * 64'h1000;
      writes.push_back(ord.send_write(port, base, 64, n, 3'b010));
      env.ib_send(port, trv_tlp::mem_read(base + 64'h800, 4, device_rid(port), env.tag(port)));
    end
    env.sb.inject(port, cpl);

    // Answer held on R until classified
    waited = 0;
    while (!(env.cpu.vif.rvalid && env.cpu.vif.rid == id) && waited < 2 * RING_B_LATENCY) begin
      env.cycles(1);
      waited++;
    end
    if (!(env.cpu.vif.rvalid && env.cpu.vif.rid == id)) begin
      tb_error($sformatf("port %0d %s never answered", port, what));
      return;
    end
    answer_cycle = cycle;
    resp = env.cpu.vif.rresp;
    value = env.cpu.vif.rdata[8*int'(addr[5:0])+:32];
    unfinished = 0;
    foreach (writes[i]) if (!write_complete(port, writes[i], answer_cycle)) unfinished++;

    tb_check(cpl.last_cycle != 0 && cpl.last_cycle < req.addr_cycle + longint'(RING_TIMEOUT),
             $sformatf("stimulus: port %0d completion taken %0d cycles after AR, timeout %0d",
                       port, cpl.last_cycle - req.addr_cycle, RING_TIMEOUT));
    tb_check(resp == `TRV_AXI_RESP_OKAY && value == expected && unfinished == 0,
             $sformatf("port %0d %s answered %0d cycles after AR with RRESP %0d and data %08x, expected OKAY and %08x after the B of all %0d writes (%0d without B), completion taken %0d cycles after AR, timeout %0d",
                       port, what, answer_cycle - req.addr_cycle, resp, value, expected,
                       RING_PAIRS, unfinished, cpl.last_cycle - req.addr_cycle, RING_TIMEOUT));
    $display("cpl_arrival_ring_full: port %0d %s, TRIG_EN.CTO %0d, answered with RRESP %0d and data %08x",
             port, what, trigger, resp, value);
    figure($sformatf("cpl_arrival_ring_full.port%0d_answer", port),
           real'(answer_cycle - req.addr_cycle), "cycles", $sformatf("(B latency %0d)",
                                                                    RING_B_LATENCY));

    env.cpu.ready_pct = 100;
    out.wait_done(req, 200);
    env.drain(RING_B_LATENCY + 4000);

    env.reg_read(port_reg(port, REG_ERR_STATUS), status);
    tb_check(!status[`TRV_EV_CPL_TIMEOUT] && !status[`TRV_EV_UNEXP_CPL] && !status[EV_CONTAIN],
             $sformatf("port %0d ERR_STATUS %05x after its %s, expected no CPL_TIMEOUT, UNEXP_CPL or CONTAIN",
                       port, status, what));
    env.reg_expect(port_reg(port, REG_CNT_UNEXP_CPL), 32'd0,
                   $sformatf("port %0d CNT_UNEXP_CPL", port));
    env.reg_expect(port_reg(port, REG_LINK_STATUS), 32'h11, $sformatf("port %0d RUNNING", port),
                   32'h31);
    env.check_credits(port);
  endtask

  // ==========================================================================
  // cpl_arrival_contain
  // ==========================================================================
  // The first completion of a 509-byte read waits inside the port behind a
  // full epoch ring when link_up falls. Its eop is taken 36 cycles before
  // cycle 0 on port 0, and in cycles 0, 1 and 2 on ports 1 to 3.
  task cpl_arrival_contain();
    int offsets[PORTS];
    offsets = '{-CONTAIN_LEAD, 0, 1, 2};
    env.bring_up(4'b1111);
    ctn.start_monitor();
    ord.quiet_memory(CONTAIN_B_LATENCY);
    env.cpu.ready_pct = 100;
    for (int p = 0; p < PORTS; p++) contained_completion(p, offsets[p]);
    env.drain(CONTAIN_B_LATENCY + 4000);
    env.sb.report_ghosts();
  endtask

  task contained_completion(int port, int offset);
    trv_cpu_req req;
    trv_ob_read read;
    trv_tlp cpl;
    byte_queue_t bytes;
    bit [47:0] addr;
    bit [31:0] status;
    bit [31:0] count;
    longint fall;
    longint trigger;
    bit saw_containing;
    int waited;

    clear_logs(port);
    env.sb.auto_respond[port] = 0;
    addr = 48'(mem_window(port)) + 48'h5_0003;
    req = trv_cpu_req::make_read(8'(8'h58 + port), addr, CONTAIN_SIZE);
    env.cpu_issue(req);
    out.wait_request(port, read);
    if (read == null) return;

    // First completion of 8 DW
    for (int i = 0; i < 32; i++) bytes.push_back(env.sb.device_byte(port, read.sent.addr + 64'(i)));
    cpl = trv_tlp::completion(read.sent, device_rid(port), `TRV_CPL_SC,
                              read.sent.enabled_bytes(), addr[6:0], bytes);
    read.cpl_count = 9;

    for (int n = 0; n < RING_PAIRS; n++) begin
      bit [63:0] base;
      base = DMA_BASE + (64'(port) << 24) + 64'h40_0000 + 64'(n) * 64'h1000;
      void'(ord.send_write(port, base, 64, n + 40, 3'b010));
      env.ib_send(port, trv_tlp::mem_read(base + 64'h800, 4, device_rid(port), env.tag(port)));
    end

    // Plan cycle 0 behind the completion's eop, or after the ring is full
    if (offset < 0) begin
      env.sb.inject(port, cpl);
      waited = 0;
      while (cpl.last_cycle == 0 && waited < 4000) begin
        env.cycles(1);
        waited++;
      end
      if (cpl.last_cycle == 0) begin
        tb_error($sformatf("port %0d first completion never taken", port));
        return;
      end
      fall = cpl.last_cycle - longint'(offset);
    end else begin
      ctn.wait_sent(port);
      env.cycles(20);
      fall = cycle + 10;
    end

    // At a falling edge the cycle count names the next rising edge. The
    // model drops link_up at edge fall - 1, so fall is the first low cycle.
    do @(negedge env.clock_vif.clk); while (cycle < fall - 1);
    ctn.link_fall[port] = 0;
    env.dll[port].pulled = 1;
    ctn.owe_error(port);

    // Completion forced onto the stream while the link is down
    if (offset >= 0) begin
      do @(negedge env.clock_vif.clk); while (cycle < fall + longint'(offset));
      env.sb.expect_inbound(port, cpl);
      env.dll[port].present_now(cpl);
      waited = 0;
      while (cpl.last_cycle == 0 && waited < 200) begin
        env.cycles(1);
        waited++;
      end
      if (cpl.last_cycle == 0) withdraw(port);
    end

    while (ctn.link_fall[port] == 0) env.cycles(1);
    trigger = ctn.link_fall[port];
    tb_check(trigger == fall, $sformatf("stimulus: port %0d link_up fell at %0d, planned %0d",
                                        port, trigger, fall));
    if (offset < 0)
      tb_check(cpl.last_cycle == trigger + longint'(offset),
               $sformatf("stimulus: port %0d completion eop in cycle %0d, planned %0d", port,
                         cpl.last_cycle - trigger, offset));
    figure($sformatf("cpl_arrival_contain.port%0d_eop", port),
           (cpl.last_cycle == 0) ? -1.0 : real'(cpl.last_cycle - trigger), "cycle",
           $sformatf("(planned %0d, -1 not taken)", offset));
    env.sb.contain_port(port, trigger, trigger);

    // Error answer from the flush, then nothing logged as unexpected
    out.wait_done(req, 400);
    tb_check(req.done && req.resp_cycle <= trigger + longint'(ANSWER_LIMIT),
             $sformatf("port %0d read answered %0d cycles after link-down, limit %0d", port,
                       req.resp_cycle - trigger, ANSWER_LIMIT));
    ctn.wait_contained(port, CONTAIN_B_LATENCY + 4000, saw_containing);
    env.reg_read(port_reg(port, REG_ERR_STATUS), status);
    env.reg_read(port_reg(port, REG_CNT_UNEXP_CPL), count);
    tb_check(!status[`TRV_EV_UNEXP_CPL] && count[15:0] == 0,
             $sformatf("port %0d completion for an outstanding tag, eop in cycle %0d of the link-down, logged as unexpected: ERR_STATUS %05x, CNT_UNEXP_CPL %0d",
                       port, cpl.last_cycle - trigger, status, count[15:0]));
    $display("cpl_arrival_contain: port %0d ERR_STATUS %05x, CNT_UNEXP_CPL %0d", port, status,
             count[15:0]);
    tb_check(status[EV_CONTAIN], $sformatf("port %0d ERR_STATUS %05x without CONTAIN", port,
                                           status));
    ctn.forget_port(port);
  endtask

  // A forced beat the port never took leaves the stream
  function void withdraw(int port);
    env.dll[port].rx_current = null;
    env.dll[port].rx_valid = 0;
    env.dll[port].rx_forced = 0;
    env.dll[port].drive_idle_rx();
  endfunction

  // ==========================================================================
  // rx_reserved_fmt_credit
  // ==========================================================================
  // One-beat TLPs with each reserved Fmt on every port, Type 00000 first.
  // The DLL model takes no credits for them, so any increment shows.
  task rx_reserved_fmt_credit();
    bit [2:0] formats[3];
    bit [4:0] types[4];
    formats = '{3'b101, 3'b110, 3'b111};
    types = '{`TRV_TYPE_MEM, `TRV_TYPE_IO, `TRV_TYPE_CFG0, `TRV_TYPE_MSG};
    env.bring_up(4'b1111);

    for (int p = 0; p < PORTS; p++) begin
      trv_tlp first;
      bit [31:0] status;
      int sent;
      clear_logs(p);
      env.reg_write(port_reg(p, REG_CNT_MALFORMED), 32'd0);
      first = null;
      sent = 0;
      foreach (types[t]) begin
        foreach (formats[f]) begin
          trv_tlp tlp;
          longint allocated[4];
          string returned;
          bit any;
          tlp = reserved_tlp(p, formats[f], types[t]);
          if (first == null) first = tlp;
          allocated = env.dll[p].credit_alloc;
          env.ib_send(p, tlp);
          ctn.wait_sent(p);
          env.cycles(SETTLE);
          sent++;
          any = 0;
          returned = "";
          for (int c = 0; c < 4; c++) begin
            longint gained;
            gained = env.dll[p].credit_alloc[c] - allocated[c];
            returned = {returned, $sformatf(" %s %0d", trv_tests_cr::class_name(c), gained)};
            if (gained != 0) any = 1;
          end
          $display("rx_reserved_fmt_credit: port %0d Fmt %03b Type %05b returned%s", p, formats[f],
                   types[t], returned);
          tb_check(!any, $sformatf("port %0d Fmt %03b Type %05b returned credits:%s, expected none",
                                   p, formats[f], types[t], returned));
        end
      end

      env.reg_read(port_reg(p, REG_ERR_STATUS), status);
      tb_check(status == (32'd1 << `TRV_EV_MALFORMED),
               $sformatf("port %0d ERR_STATUS %05x, expected MALFORMED alone", p, status));
      check_header_log(p, first, "first reserved Fmt TLP");
      env.reg_expect(port_reg(p, REG_CNT_MALFORMED), 32'(sent), $sformatf("port %0d CNT_MALFORMED", p));
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h11,
                     $sformatf("port %0d RUNNING with its MALFORMED trigger off", p), 32'h31);
    end
    env.drain(5000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  function trv_tlp reserved_tlp(int port, bit [2:0] format, bit [4:0] kind);
    trv_tlp tlp = new();
    tlp.fmt = format;
    tlp.tlp_type = kind;
    tlp.requester = device_rid(port);
    tlp.tag = env.tag(port);
    tlp.length = 1;
    tlp.fbe = 4'hF;
    tlp.addr = DMA_BASE + (64'(port) << 24) + 64'h70_0040;
    if (tlp.has_data()) tlp.data = out.bytes_of('h30 + port, 4);
    return tlp;
  endfunction

  // ==========================================================================
  // rx_check_priority
  // ==========================================================================
  // Each TLP fails one check and would meet a later check or a routing
  // event. ERR_STATUS must hold the event of the first failing check alone,
  // as the reference model gives it, and the header log that TLP.
  task rx_check_priority();
    longint took;
    env.bring_up(4'b1111);

    for (int p = 0; p < PORTS; p++) begin
      int malformed;
      malformed = 0;
      clear_logs(p);
      env.reg_write(port_reg(p, REG_CNT_MALFORMED), 32'd0);
      env.reg_write(port_reg(p, REG_CNT_MSG_OTHER), 32'd0);

      // Bus range ahead of poisoned data and of routing
      priority_case(p, "poisoned MWr", poisoned(write_tlp(p, 0, far_bus(p))), malformed);
      priority_case(p, "IORd", io_read(p, TOP_BUS, 0), malformed);
      priority_case(p, "CfgWr",
                    trv_tests_dr::config_write_tlp({far_bus(p), 8'h00}, env.tag(p)), malformed);
      priority_case(p, "MWr into its own window",
                    trv_tlp::mem_write(mem_window(p) + 64'h100, out.bytes_of(1, 16),
                                       {far_bus(p), 8'h00}, env.tag(p)), malformed);
      priority_case(p, "MWr into a peer window",
                    trv_tlp::mem_write(mem_window((p + 1) % PORTS) + 64'h200, out.bytes_of(2, 16),
                                       {far_bus(p), 8'h00}, env.tag(p)), malformed);
      priority_case(p, "MRd of a peer window",
                    trv_tlp::mem_read(mem_window((p + 1) % PORTS) + 64'h300, 16,
                                      {TOP_BUS, 8'h00}, env.tag(p)), malformed);
      priority_case(p, "PM_PME", trv_tlp::message(`TRV_MSG_PM_PME, {far_bus(p), 8'h00}),
                    malformed);
      priority_case(p, "ERR_COR", trv_tlp::message(`TRV_MSG_ERR_COR, {TOP_BUS, 8'h00}),
                    malformed);
      priority_case(p, "poisoned vendor MsgD", poisoned(vendor_data(p, far_bus(p))),
                    malformed);

      // Poisoned ahead of routing
      priority_case(p, "poisoned MWr into its own window",
                    poisoned(trv_tlp::mem_write(mem_window(p) + 64'h400, out.bytes_of(3, 8),
                                                device_rid(p), env.tag(p))), malformed);
      priority_case(p, "poisoned MWr into a peer window",
                    poisoned(trv_tlp::mem_write(pref_window((p + 2) % PORTS) + 64'h500,
                                                out.bytes_of(4, 8), device_rid(p), env.tag(p))),
                    malformed);
      priority_case(p, "poisoned vendor MsgD", poisoned(vendor_data(p, sec_bus(p))), malformed);

      // Malformed ahead of the bus range, poisoned data and routing
      priority_case(p, "poisoned MWr with TD", digest(poisoned(write_tlp(p, 1, sec_bus(p)))),
                    malformed);
      priority_case(p, "poisoned MWr across 4 KB",
                    poisoned(trv_tlp::mem_write(DMA_BASE + (64'(p) << 24) + 64'h61_0FF8,
                                                out.bytes_of(5, 16), {far_bus(p), 8'h00}, env.tag(p))),
                    malformed);
      priority_case(p, "poisoned MWr above MPS",
                    poisoned(trv_tlp::mem_write(DMA_BASE + (64'(p) << 24) + 64'h62_0000,
                                                out.bytes_of(6, 512), {far_bus(p), 8'h00}, env.tag(p))),
                    malformed);
      priority_case(p, "MRd of 2 DW with LBE 0", bad_enables(p), malformed);
      priority_case(p, "MRd across 4 KB",
                    trv_tlp::mem_read(DMA_BASE + (64'(p) << 24) + 64'h63_0FC0, 128, {TOP_BUS, 8'h00},
                                      env.tag(p)), malformed);
      priority_case(p, "poisoned MWr of 1 DW with LBE set", poisoned(lbe_write(p)), malformed);
      priority_case(p, "IORd with TD", digest(io_read(p, sec_bus(p), 1)), malformed);
      priority_case(p, "CfgWr with TD",
                    digest(trv_tests_dr::config_write_tlp({TOP_BUS, 8'h00}, env.tag(p))), malformed);
      priority_case(p, "PM_PME with TD", digest(trv_tlp::message(`TRV_MSG_PM_PME, device_rid(p))),
                    malformed);

      // Bus Master Enable clear
      env.reg_write(port_reg(p, REG_PORT_CTRL), env.model.shadow[p].port_ctrl() & ~(32'd1 << 17));
      env.commit(4'(1 << p), took);
      priority_case(p, "MWr, BME clear", write_tlp(p, 2, far_bus(p)), malformed);
      priority_case(p, "MRd, BME clear",
                    trv_tlp::mem_read(DMA_BASE + (64'(p) << 24) + 64'h64_0000, 8, {TOP_BUS, 8'h00},
                                      env.tag(p)), malformed);
      priority_case(p, "poisoned MWr, BME clear", poisoned(write_tlp(p, 3, sec_bus(p))), malformed);
      priority_case(p, "MWr with TD, BME clear", digest(write_tlp(p, 4, sec_bus(p))), malformed);

      env.reg_expect(port_reg(p, REG_CNT_MALFORMED), 32'(malformed),
                     $sformatf("port %0d CNT_MALFORMED", p));
      env.reg_expect(port_reg(p, REG_CNT_MSG_OTHER), 32'd0, $sformatf("port %0d CNT_MSG_OTHER", p));
      env.reg_expect(port_reg(p, REG_ERR_SRC_ID), 32'd0, $sformatf("port %0d ERR_SRC_ID", p));
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h11, $sformatf("port %0d RUNNING", p), 32'h31);
    end
    env.drain(5000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  task priority_case(int port, string name, trv_tlp tlp, inout int malformed);
    bit [31:0] expected;
    bit [31:0] status;
    bit answer_ur;
    string reason;

    reason = env.model.inbound_check(port, tlp, answer_ur);
    expected = check_event(reason);
    tb_check(expected != 0, $sformatf("port %0d %s passes every check in the model", port, name));
    if (expected[`TRV_EV_MALFORMED]) malformed++;

    env.ib_send(port, tlp);
    ctn.wait_sent(port);
    env.cycles(SETTLE);
    env.reg_read(port_reg(port, REG_ERR_STATUS), status);
    tb_check(status == expected,
             $sformatf("port %0d %s, requester bus %02x: ERR_STATUS %05x, expected %05x (%s)", port,
                       name, tlp.requester[15:8], status, expected, reason));
    check_header_log(port, tlp, name);
    clear_logs(port);
  endtask

  // Event of the first check a TLP fails, as the reference model names it
  static function bit [31:0] check_event(string reason);
    case (reason)
      "malformed", "payload above MPS", "crosses 4 KB", "byte enables":
      return 32'd1 << `TRV_EV_MALFORMED;
      "bus range": return 32'd1 << `TRV_EV_BUS_RANGE;
      "poisoned":  return 32'd1 << `TRV_EV_POISONED;
      default:     return 32'd0;
    endcase
  endfunction

  static function bit [7:0] far_bus(int port);
    if (FAR_BUS >= sec_bus(port) && FAR_BUS <= sub_bus(port)) return FAR_BUS + 8'h20;
    return FAR_BUS;
  endfunction

  function trv_tlp write_tlp(int port, int index, bit [7:0] bus);
    return trv_tlp::mem_write(DMA_BASE + (64'(port) << 24) + 64'h60_0000 + 64'(index) * 64'h1000,
                              out.bytes_of(index + 10, 4), {bus, 8'h00}, env.tag(port));
  endfunction

  function trv_tlp io_read(int port, bit [7:0] bus, int index);
    trv_tlp tlp = new();
    tlp.fmt = `TRV_FMT_3DW;
    tlp.tlp_type = `TRV_TYPE_IO;
    tlp.requester = {bus, 8'h00};
    tlp.tag = env.tag(port);
    tlp.length = 1;
    tlp.fbe = 4'hF;
    tlp.addr = 64'h0000_1000 + 64'(index) * 64'h10;
    return tlp;
  endfunction

  // Vendor-defined type 1 message with one DW of data, routed locally
  function trv_tlp vendor_data(int port, bit [7:0] bus);
    trv_tlp tlp;
    tlp = trv_tlp::message(8'h7F, {bus, 8'h00}, 3'b100);
    tlp.fmt = `TRV_FMT_4DW_DATA;
    tlp.length = 1;
    tlp.data = out.bytes_of('h40 + port, 4);
    return tlp;
  endfunction

  function trv_tlp bad_enables(int port);
    trv_tlp tlp;
    tlp = trv_tlp::mem_read(DMA_BASE + (64'(port) << 24) + 64'h65_0000, 8, {far_bus(port), 8'h00},
                            env.tag(port));
    tlp.lbe = 4'h0;
    return tlp;
  endfunction

  function trv_tlp lbe_write(int port);
    trv_tlp tlp;
    tlp = write_tlp(port, 5, sec_bus(port));
    tlp.lbe = 4'hF;
    return tlp;
  endfunction

  static function trv_tlp poisoned(trv_tlp tlp);
    tlp.ep = 1;
    return tlp;
  endfunction

  static function trv_tlp digest(trv_tlp tlp);
    tlp.td = 1;
    return tlp;
  endfunction

  // ==========================================================================
  // cpl_repeat_unexpected
  // ==========================================================================
  // A read's only completion is sent twice while the read waits for the B
  // of an earlier write. Every port, configuration and memory reads, writes
  // to both masters, repeats 10 to 200 cycles after the first completion.
  task cpl_repeat_unexpected();
    int delays[4];
    int round;
    delays = '{10, 200, 60, 130};
    env.bring_up(4'b1111);
    ord.quiet_memory(REPEAT_B_LATENCY);
    env.cpu.ready_pct = 100;
    round = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int kind = 0; kind < 2; kind++) begin
        repeat_round(p, kind == 1, delays[round % 4], round);
        round++;
      end
    end
    env.drain(REPEAT_B_LATENCY + 3000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  task repeat_round(int port, bit memory, int delay, int round);
    trv_cpu_req req;
    trv_ob_read read;
    trv_tlp cpl;
    trv_tlp again;
    byte_queue_t bytes;
    bit [47:0] addr;
    bit [31:0] status;
    bit [31:0] count;
    int size;
    int waited;
    string what;

    clear_logs(port);
    env.reg_write(port_reg(port, REG_CNT_UNEXP_CPL), 32'd0);
    env.sb.auto_respond[port] = 0;

    what = memory ? "memory read" : "configuration read";
    size = memory ? 16 : 4;
    if (memory) addr = 48'(mem_window(port)) + 48'h6_0000 + 48'(round) * 48'h100 + 48'h20;
    else addr = ECAM_ADDR + (48'(sec_bus(port)) << 20) + 48'h10 + 48'(4 * round);
    req = trv_cpu_req::make_read(8'(8'h68 + round % 8), addr, size);
    env.cpu_issue(req);
    out.wait_request(port, read);
    if (read == null) return;

    // Earlier write, then the completion, then the same completion again
    void'(ord.send_write(port, DMA_BASE + (64'(port) << 24) + 64'h50_0000 + 64'(round) * 64'h1000,
                         64, round));
    bytes = out.bytes_of('h70 + round, size);
    cpl = trv_tlp::completion(read.sent, device_rid(port), `TRV_CPL_SC, size,
                              memory ? addr[6:0] : 7'd0, bytes);
    expect_data(read, bytes);
    env.sb.inject(port, cpl);
    waited = 0;
    while (cpl.last_cycle == 0 && waited < 2000) begin
      env.cycles(1);
      waited++;
    end
    if (cpl.last_cycle == 0) begin
      tb_error($sformatf("port %0d completion of the %s never taken", port, what));
      return;
    end
    while (cycle < cpl.last_cycle + longint'(delay)) env.cycles(1);
    again = trv_tlp::completion(read.sent, device_rid(port), `TRV_CPL_SC, size,
                                memory ? addr[6:0] : 7'd0, out.bytes_of('hE0 + round, size));
    env.ib_send(port, again);

    out.wait_done(req, REPEAT_B_LATENCY + 2000);
    env.cycles(SETTLE);
    tb_check(again.last_cycle != 0 && again.last_cycle < req.first_resp_cycle,
             $sformatf("stimulus: port %0d repeated completion taken at %0d, read answered at %0d",
                       port, again.last_cycle, req.first_resp_cycle));
    env.reg_read(port_reg(port, REG_ERR_STATUS), status);
    env.reg_read(port_reg(port, REG_CNT_UNEXP_CPL), count);
    tb_check(status == (32'd1 << `TRV_EV_UNEXP_CPL) && count[15:0] == 1,
             $sformatf("port %0d %s completion repeated %0d cycles after the first: ERR_STATUS %05x, CNT_UNEXP_CPL %0d, expected UNEXP_CPL alone and a count of 1",
                       port, what, again.last_cycle - cpl.last_cycle, status, count[15:0]));
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task clear_logs(int port);
    env.reg_write(port_reg(port, REG_ERR_STATUS), EV_ALL);
    env.reg_write(port_reg(port, REG_CNT_UNEXP_CPL), 32'd0);
  endtask

  // The header log holds the first three DWs of the TLP that set the first
  // event, since ERR_STATUS was zero before it
  task check_header_log(int port, trv_tlp tlp, string name);
    dw_queue_t dws;
    dws = tlp.pack();
    for (int i = 0; i < 3; i++)
      env.reg_expect(port_reg(port, REG_ERR_HDR0 + 4 * i), dws[i],
                     $sformatf("port %0d ERR_HDR%0d after %s", port, i, name));
  endtask

  // The read's only completion carries these bytes from its first address
  function void expect_data(trv_ob_read read, byte_queue_t bytes);
    bit [63:0] first;
    first = {16'd0, read.req.addr[47:2], 2'b00};
    read.cpl_count = 1;
    read.req.exp_known = 1;
    read.req.exp_resp = `TRV_AXI_RESP_OKAY;
    read.req.exp_all_ones = 0;
    read.req.exp_bytes.delete();
    foreach (bytes[i]) read.req.exp_bytes[first+64'(i)] = bytes[i];
  endfunction

  function bit write_complete(int port, trv_tlp tlp, longint limit);
    foreach (env.sb.wr_hist[port][i]) begin
      if (env.sb.wr_hist[port][i].tlp == tlp) return env.sb.wr_hist[port][i].complete_before(limit);
    end
    return 0;
  endfunction
endclass

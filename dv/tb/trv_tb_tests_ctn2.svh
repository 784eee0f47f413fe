// ============================================================================
// trv_tb_tests_ctn2.svh : parked local accesses, credit run, window loss
// ============================================================================

class trv_tests_ctn2;
  trv_env       env;
  trv_tests_ctn ctn;
  trv_tests_out out;
  trv_tests_dr  dr;

  localparam int EV_MALFORMED = 0;
  localparam int EV_UNSUP_REQ = 1;
  localparam int EV_POISONED  = 3;
  localparam int EV_BUS_RANGE = 4;
  localparam int EV_P2P_DROP  = 5;
  localparam int EV_MSG_OTHER = 6;

  // Inbound kinds of the credit run
  localparam int KIND_WRITE       = 0;
  localparam int KIND_MALFORMED_P = 1;
  localparam int KIND_OWN_WINDOW  = 2;
  localparam int KIND_PEER        = 3;
  localparam int KIND_POISONED    = 4;
  localparam int KIND_BUS_RANGE   = 5;
  localparam int KIND_MESSAGE     = 6;
  localparam int KIND_READ        = 7;
  localparam int KIND_FLUSH       = 8;
  localparam int KIND_UNSUP_NP    = 9;
  localparam int KIND_MALFORMED_NP = 10;
  localparam int KINDS            = 11;

  // Credits seen at the pins since the last rise of link_up
  longint consumed[PORTS][4];
  longint returned[PORTS][4];
  longint credit_peak[PORTS][4];
  bit     credit_watch;
  int     kind_count[KINDS];
  int     malformed_sent[PORTS];

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env);
    out = new(env);
    dr = new(env);
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "r3_parked_local":     return 80000;
      "dr03_long_credit_run": return 200000;
      "ctn_window_loss":     return 120000;
      default:               return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "r3_parked_local":      parked_local();
      "dr03_long_credit_run": long_credit_run();
      "ctn_window_loss":      window_loss();
      default:                handled = 0;
    endcase
  endtask

  // ==========================================================================
  // r3_parked_local
  // ==========================================================================
  task parked_local();
    localparam int       PERIOD    = 4000;
    localparam bit [7:0] HUNG_ID   = 8'h2A;
    localparam bit [7:0] PROBE_ID  = 8'h31;
    localparam bit [7:0] NEW_LINE  = 8'h5C;
    trv_cpu_req base_reqs[$];
    trv_cpu_req busy_reqs[$];
    trv_cpu_req base_probes[$];
    trv_cpu_req busy_probes[$];
    trv_cpu_req config_write;
    trv_cpu_req hung_read;
    trv_cpu_req header_read;
    trv_cpu_req header_write;
    trv_cpu_req absent_read;
    trv_cpu_req miss_write;
    trv_cpu_req idle_probe;
    trv_cpu_req late_probe;
    trv_cpu_req after_probe;
    trv_cpu_req r_order[$];
    trv_cpu_req b_order[$];
    trv_ob_read sent;
    byte_queue_t line;
    real base_mean;
    real busy_mean;
    real probe_base;
    real probe_busy;
    longint base_max;
    longint busy_max;
    longint expiry;
    longint others_done;
    longint parked_wait;
    bit [31:0] status;

    env.bring_up(4'b1111);
    out.set_timeout(0, PERIOD, 5'd0);
    env.sb.auto_respond[0] = 0;
    env.sb.keep_log = 1;
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.reg_write(port_reg(0, REG_ERR_STATUS), 32'h1_FFFF);

    // Devices answer after a fixed delay and unsplit, so that both rounds
    // see the same completion timing
    env.sb.resp_delay_min = 60;
    env.sb.resp_delay_max = 60;
    env.sb.split_pct = 0;

    // Reference round with port 0 idle, then a header read alone
    other_traffic(0, base_reqs, base_probes);
    env.drain(20000);
    dr.request_latency(base_reqs, base_mean, base_max);
    probe_base = answer_mean(base_probes);
    idle_probe = trv_cpu_req::make_read(PROBE_ID, ECAM_ADDR + 48'h3C, 4);
    env.cpu_issue(idle_probe);
    out.wait_done(idle_probe, 200);

    // Port 0 hangs on a configuration write and a read of the same ID
    config_write = trv_cpu_req::make_write(HUNG_ID, ECAM_ADDR + (48'(sec_bus(0)) << 20) + 48'h10,
                                           pattern(7, 4));
    env.cpu_issue(config_write);
    out.wait_request(0, sent);
    if (sent == null) return;
    config_write.exp_known = 1;
    config_write.exp_resp = `TRV_AXI_RESP_OKAY;
    config_write.note = "configuration write timed out";
    out.retire(0, sent);
    hung_read = trv_cpu_req::make_read(HUNG_ID, 48'(mem_window(0)) + 48'h2000, 64);
    env.cpu_issue(hung_read);
    out.wait_request(0, sent);
    if (sent == null) return;
    out.expect_error(hung_read, 0);
    hung_read.note = "read timed out";
    out.retire(0, sent);

    // Local requests of the hung ID, all parked
    header_read = trv_cpu_req::make_read(HUNG_ID, ECAM_ADDR + 48'h18, 4);
    line = '{NEW_LINE, 8'h00, 8'h00, 8'h00};
    header_write = trv_cpu_req::make_write(HUNG_ID, ECAM_ADDR + 48'h3C, line);
    absent_read = trv_cpu_req::make_read(HUNG_ID, ECAM_ADDR + (48'(sec_bus(2)) << 20) + (48'd4 << 15) +
                                         48'h8, 4);
    miss_write = trv_cpu_req::make_write(HUNG_ID, 48'h7000_0000, pattern(9, 128));
    env.cpu_issue(header_read);
    env.cpu_issue(header_write);
    env.cpu_issue(absent_read);
    env.cpu_issue(miss_write);
    tb_check(absent_read.exp_all_ones && miss_write.exp_resp == `TRV_AXI_RESP_DECERR &&
             miss_write.beats() == 2,
             "model gives no local answer for the absent device or the decode miss");
    r_order = '{hung_read, header_read, absent_read};
    b_order = '{config_write, header_write, miss_write};

    // Other IDs while ID 2A is owed by port 0
    other_traffic(1, busy_reqs, busy_probes);
    foreach (busy_reqs[i]) out.wait_done(busy_reqs[i], PERIOD);
    foreach (busy_probes[i]) out.wait_done(busy_probes[i], PERIOD);
    others_done = cycle;
    expiry = config_write.addr_cycle + longint'(PERIOD);
    tb_check(others_done < expiry - PERIOD / 4,
             $sformatf("other IDs done at +%0d, not well before the timeout", others_done -
                       config_write.addr_cycle));
    foreach (r_order[i])
      tb_check(!r_order[i].done, $sformatf("read %0d of ID %02x answered at +%0d while port 0 owed the ID",
                                           i, HUNG_ID, r_order[i].resp_cycle - config_write.addr_cycle));
    foreach (b_order[i])
      tb_check(!b_order[i].done, $sformatf("write %0d of ID %02x answered at +%0d while port 0 owed the ID",
                                           i, HUNG_ID, b_order[i].resp_cycle - config_write.addr_cycle));
    foreach (busy_reqs[i])
      tb_check(busy_reqs[i].done && busy_reqs[i].resp_cycle < expiry,
               $sformatf("%s %0d of ID %02x not answered before the timeout", busy_reqs[i].kind(), i,
                         busy_reqs[i].id));
    // Parked, so no address channel was held
    parked_wait = 0;
    for (int i = 1; i < 3; i++) begin
      trv_cpu_req pair[2];
      pair = '{r_order[i], b_order[i]};
      foreach (pair[k]) begin
        tb_check(pair[k].addr_cycle != 0 && pair[k].addr_cycle - pair[k].issue_cycle <= 20,
                 $sformatf("%s of ID %02x at %h held its address channel", pair[k].kind(), HUNG_ID,
                           pair[k].addr));
        if (pair[k].addr_cycle != 0 && pair[k].addr_cycle - pair[k].issue_cycle > parked_wait)
          parked_wait = pair[k].addr_cycle - pair[k].issue_cycle;
      end
    end
    figure("r3_parked.parked_address_wait", real'(parked_wait), "cycles", "(issue to handshake, at most 20)");
    dr.request_latency(busy_reqs, busy_mean, busy_max);
    probe_busy = answer_mean(busy_probes);
    figure("r3_parked.tlp_latency_mean_idle", base_mean, "cycles", "(reference)");
    figure("r3_parked.tlp_latency_mean_hung", busy_mean, "cycles", "(at most 10 % above reference)");
    figure("r3_parked.header_read_mean_idle", probe_base, "cycles", "(reference, ID 31)");
    figure("r3_parked.header_read_mean_hung", probe_busy, "cycles", "(at most 10 % above reference)");
    tb_check(busy_mean <= base_mean * 1.10 + 0.5,
             $sformatf("TLP latency %0.1f cycles with port 0 hung, %0.1f without", busy_mean, base_mean));
    tb_check(probe_busy <= probe_base * 1.10 + 0.5,
             $sformatf("header read latency %0.1f cycles with port 0 hung, %0.1f without", probe_busy,
                       probe_base));

    // Header still old late in the period
    while (cycle < expiry - longint'(PERIOD / 8)) env.cycles(1);
    late_probe = trv_cpu_req::make_read(PROBE_ID, ECAM_ADDR + 48'h3C, 4);
    env.cpu_issue(late_probe);
    out.wait_done(late_probe, 200);
    tb_check(!config_write.done, "configuration write answered before the late header read");
    figure("r3_parked.header_read_alone_idle", real'(idle_probe.resp_cycle - idle_probe.addr_cycle),
           "cycles", "(reference, ID 31)");
    figure("r3_parked.header_read_alone_hung", real'(late_probe.resp_cycle - late_probe.addr_cycle),
           "cycles", "(at most the reference)");
    tb_check(late_probe.resp_cycle - late_probe.addr_cycle <= idle_probe.resp_cycle - idle_probe.addr_cycle,
             $sformatf("header read alone took %0d cycles with port 0 hung, %0d without",
                       late_probe.resp_cycle - late_probe.addr_cycle,
                       idle_probe.resp_cycle - idle_probe.addr_cycle));

    // Timeout answers ID 2A, parked requests follow in request order
    out.wait_done(config_write, 2 * PERIOD);
    out.wait_done(hung_read, 2 * PERIOD);
    foreach (r_order[i]) out.wait_done(r_order[i], 2000);
    foreach (b_order[i]) out.wait_done(b_order[i], 2000);
    tb_check(config_write.resp_cycle >= expiry,
             "configuration write answered before its completion timeout");
    tb_check(hung_read.resp_cycle >= hung_read.addr_cycle + longint'(PERIOD),
             "read answered before its completion timeout");
    for (int i = 1; i < 3; i++) begin
      tb_check(r_order[i].resp_cycle > r_order[i-1].resp_cycle,
               $sformatf("R %0d of ID %02x at %0d, before R %0d at %0d", i, HUNG_ID, r_order[i].resp_cycle,
                         i - 1, r_order[i-1].resp_cycle));
      tb_check(b_order[i].resp_cycle > b_order[i-1].resp_cycle,
               $sformatf("B %0d of ID %02x at %0d, before B %0d at %0d", i, HUNG_ID, b_order[i].resp_cycle,
                         i - 1, b_order[i-1].resp_cycle));
    end
    figure("r3_parked.read_answer_after_period", real'(hung_read.resp_cycle - hung_read.addr_cycle - PERIOD),
           "cycles", "(timeout within a quarter period)");
    figure("r3_parked.last_r_after_timeout", real'(absent_read.resp_cycle - hung_read.resp_cycle), "cycles",
           "");
    figure("r3_parked.last_b_after_timeout", real'(miss_write.resp_cycle - config_write.resp_cycle),
           "cycles", "");

    // Header write lands once it leaves the side queue
    env.model.shadow[0].int_line = NEW_LINE;
    after_probe = trv_cpu_req::make_read(PROBE_ID, ECAM_ADDR + 48'h3C, 4);
    env.cpu_issue(after_probe);
    out.wait_done(after_probe, 2000);
    env.reg_read(port_reg(0, REG_ERR_STATUS), status);
    tb_check(status[11], $sformatf("port 0 ERR_STATUS %05x without CPL_TIMEOUT", status));
    env.reg_expect(port_reg(0, REG_LINK_STATUS), 32'h11, "port 0 RUNNING with CTO disabled", 32'h31);
    env.drain(3 * PERIOD);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Doorbells and reads of other IDs to ports 1 to 3, and header reads of
  // port 0 with ID 31 spread over the round
  function void other_traffic(int round, ref trv_cpu_req reqs[$], ref trv_cpu_req probes[$]);
    reqs.delete();
    probes.delete();
    for (int n = 0; n < 36; n++) begin
      int port;
      bit [47:0] addr;
      trv_cpu_req req;
      port = 1 + n % 3;
      addr = 48'(mem_window(port)) + 48'h10_0000 * 48'(round + 1) + 48'h1000 * 48'(n);
      req = trv_cpu_req::make_write(8'(8'h10 + n % 4), addr, pattern(n, 4));
      env.cpu_issue(req);
      reqs.push_back(req);
      req = trv_cpu_req::make_read(8'(8'h14 + n % 4), addr + 48'h800, 64);
      env.cpu_issue(req);
      reqs.push_back(req);
      if (n % 6 == 5) begin
        req = trv_cpu_req::make_read(8'h31, ECAM_ADDR + 48'h3C, 4);
        env.cpu_issue(req);
        probes.push_back(req);
      end
    end
  endfunction

  function real answer_mean(trv_cpu_req reqs[$]);
    longint total;
    int count;
    total = 0;
    count = 0;
    foreach (reqs[i]) begin
      if (!reqs[i].done) continue;
      total += reqs[i].resp_cycle - reqs[i].addr_cycle;
      count++;
    end
    return (count > 0) ? real'(total) / real'(count) : 0.0;
  endfunction

  // ==========================================================================
  // dr03_long_credit_run
  // ==========================================================================
  task long_credit_run();
    localparam longint RUN   = 40000;
    localparam int     DEPTH = 6;
    int mps[PORTS];
    longint took;
    longint start_cycle;
    longint sent_total[4];
    bit [31:0] status;
    int kind_mix[KINDS];

    // MPS 256, peer writes forwarded from ports 0 and 2 and dropped from 1 and 3
    // Counted at the pins from the first link-up
    credit_watch = 1;
    fork
      credit_monitor();
    join_none
    mps = '{1, 1, 1, 1};
    env.bring_up(4'b1111, mps);
    for (int p = 0; p < PORTS; p++) begin
      if (p % 2 == 0) begin
        env.model.shadow[p].p2p_en = 1;
        env.reg_write(port_reg(p, REG_PORT_CTRL), env.model.shadow[p].port_ctrl());
      end
      env.reg_write(port_reg(p, REG_INTX_INT_EN), 32'hF);
      env.reg_write(port_reg(p, REG_ERR_STATUS), 32'h1_FFFF);
      env.reg_write(port_reg(p, REG_CNT_MALFORMED), 32'd0);
    end
    env.commit(4'b1111, took);
    foreach (env.mem[m]) begin
      env.mem[m].aw_ready_pct = 100;
      env.mem[m].w_ready_pct = 100;
      env.mem[m].ar_ready_pct = 100;
      env.mem[m].r_valid_pct = 100;
      env.mem[m].b_valid_pct = 100;
      env.mem[m].b_latency = 300;
      env.mem[m].r_latency = 400;
      env.mem[m].jitter = 60;
    end

    // Percent of each kind, posted drops and messages among good traffic.
    // Most writes carry RO, because a write without it that changes master
    // waits for every earlier B and would hold the link far below full load.
    kind_mix = '{40, 5, 4, 6, 3, 3, 8, 18, 3, 6, 4};

    // Every DLL model kept busy for the whole run
    start_cycle = cycle;
    while (cycle - start_cycle < RUN && error_count == 0) begin
      for (int p = 0; p < PORTS; p++) begin
        while (env.dll[p].rx_queue.size() < DEPTH) send_kind(p, pick_kind(kind_mix));
      end
      env.cycles(4);
      if ((cycle - start_cycle) % 1000 < 4) begin
        for (int p = 0; p < PORTS; p++) prune_history(p);
      end
    end
    tb_check(cycle - start_cycle >= RUN, $sformatf("credit run stopped at %0d cycles", cycle - start_cycle));
    env.drain(60000);
    credit_watch = 0;
    env.cycles(2);

    // Every consumed credit back exactly once
    for (int c = 0; c < 4; c++) sent_total[c] = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < 4; c++) begin
        sent_total[c] += consumed[p][c];
        tb_check(returned[p][c] == consumed[p][c] + longint'(ADVERTISED[c]),
                 $sformatf("port %0d class %0d returned %0d credits for %0d consumed and %0d advertised", p, c,
                           returned[p][c], consumed[p][c], ADVERTISED[c]));
        tb_check(consumed[p][c] == env.dll[p].credit_used[c],
                 $sformatf("port %0d class %0d: %0d credits seen consumed at the pins, %0d taken by the DLL model",
                           p, c, consumed[p][c], env.dll[p].credit_used[c]));
      end
      env.check_credits(p);
    end

    // Each drop logged as the specification gives
    for (int p = 0; p < PORTS; p++) begin
      bit [31:0] events;
      events = 32'(1 << EV_MALFORMED) | 32'(1 << EV_UNSUP_REQ) | 32'(1 << EV_POISONED) |
          32'(1 << EV_BUS_RANGE) | 32'(1 << EV_MSG_OTHER);
      if (p % 2 == 1) events |= 32'(1 << EV_P2P_DROP);
      env.reg_read(port_reg(p, REG_ERR_STATUS), status);
      tb_check((status & events) == events,
               $sformatf("port %0d ERR_STATUS %05x, expected %05x set", p, status, events));
      env.reg_expect(port_reg(p, REG_CNT_MALFORMED), 32'(malformed_sent[p]),
                     $sformatf("port %0d CNT_MALFORMED", p));
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h11, $sformatf("port %0d RUNNING", p), 32'h31);
    end
    env.check_host_memory();

    figure("dr03_credit_run.cycles", real'(RUN), "cycles", "(full load on four ports)");
    figure("dr03_credit_run.ph_consumed", real'(sent_total[FC_PH]), "credits", "(all returned)");
    figure("dr03_credit_run.pd_consumed", real'(sent_total[FC_PD]), "credits", "(all returned)");
    figure("dr03_credit_run.nph_consumed", real'(sent_total[FC_NPH]), "credits", "(all returned)");
    figure("dr03_credit_run.npd_consumed", real'(sent_total[FC_NPD]), "credits", "(all returned)");
    figure("dr03_credit_run.posted_dropped",
           real'(kind_count[KIND_MALFORMED_P] + kind_count[KIND_OWN_WINDOW] + kind_count[KIND_POISONED] +
                 kind_count[KIND_BUS_RANGE]), "TLPs", "(with peer drops on ports 1 and 3)");
    figure("dr03_credit_run.peer_writes", real'(kind_count[KIND_PEER]), "TLPs", "(half forwarded)");
    figure("dr03_credit_run.messages", real'(kind_count[KIND_MESSAGE]), "TLPs", "");
    figure("dr03_credit_run.non_posted",
           real'(kind_count[KIND_READ] + kind_count[KIND_FLUSH] + kind_count[KIND_UNSUP_NP] +
                 kind_count[KIND_MALFORMED_NP]), "TLPs", "");
    for (int c = 0; c < 4; c++) begin
      longint peak;
      peak = 0;
      for (int p = 0; p < PORTS; p++) if (credit_peak[p][c] > peak) peak = credit_peak[p][c];
      figure($sformatf("dr03_credit_run.held_peak_c%0d", c), real'(peak), "credits",
             $sformatf("(advertised %0d)", ADVERTISED[c]));
    end
  endtask

  function int pick_kind(int mix[KINDS]);
    int draw;
    draw = rand_range(0, 99);
    for (int k = 0; k < KINDS; k++) begin
      if (draw < mix[k]) return k;
      draw -= mix[k];
    end
    return KIND_WRITE;
  endfunction

  // One inbound TLP of the given kind on a port
  function void send_kind(int port, int kind);
    bit [63:0] base;
    bit [63:0] addr;
    trv_tlp tlp;
    base = DMA_BASE + (64'(port) << 24);
    addr = base + 64'(rand_range(0, 63)) * 64'h1000;
    kind_count[kind]++;
    case (kind)
      KIND_MALFORMED_P: begin
        malformed_sent[port]++;
        case (rand_range(0, 2))
          0: env.ib_send(port, trv_tlp::mem_write(addr + 64'hF80, pattern(kind, 256), device_rid(port),
                                                  env.tag(port)));
          1: env.ib_send(port, trv_tlp::mem_write(addr, pattern(kind, 512), device_rid(port), env.tag(port)));
          default: begin
            tlp = trv_tlp::mem_write(addr, pattern(kind, 64), device_rid(port), env.tag(port));
            tlp.td = 1;
            env.dll[port].send(tlp);
          end
        endcase
      end
      KIND_OWN_WINDOW:
        env.ib_send(port, trv_tlp::mem_write(mem_window(port) + 64'(rand_range(0, 'hFF)) * 64'h100,
                                             pattern(kind, 128), device_rid(port), env.tag(port)));
      KIND_PEER:
        env.ib_send(port, trv_tlp::mem_write(pref_window((port + 1) % PORTS) + 64'(rand_range(0, 'hFF)) *
                                             64'h1000, pattern(port, 64), device_rid(port), env.tag(port),
                                             chance(90) ? 3'b010 : 3'b000));
      KIND_POISONED: begin
        tlp = trv_tlp::mem_write(addr, pattern(kind, 128), device_rid(port), env.tag(port));
        tlp.ep = 1;
        env.ib_send(port, tlp);
      end
      KIND_BUS_RANGE:
        env.ib_send(port, trv_tlp::mem_write(addr, pattern(kind, 64), device_rid((port + 2) % PORTS),
                                             env.tag(port)));
      KIND_MESSAGE: begin
        int pin;
        pin = rand_range(0, 3);
        case (rand_range(0, 4))
          0: env.ib_send(port, trv_tlp::message(`TRV_MSG_ERR_COR, device_rid(port)));
          1: env.ib_send(port, trv_tlp::message(`TRV_MSG_ERR_NONFATAL, device_rid(port)));
          2: env.ib_send(port, trv_tlp::message(`TRV_MSG_PM_PME, device_rid(port)));
          3: env.ib_send(port, trv_tlp::message(8'h7F, device_rid(port), 3'b100));
          default:
            env.ib_send(port, trv_tlp::message(env.sb.intx_level[port][pin] ?
                                               8'(`TRV_MSG_DEASSERT_INTA + pin) :
                                               8'(`TRV_MSG_ASSERT_INTA + pin), device_rid(port), 3'b100));
        endcase
      end
      KIND_READ:
        env.ib_send(port, trv_tlp::mem_read(base + 64'h80_0000 + 64'(rand_range(0, 63)) * 64'h1000 +
                                            64'(rand_range(0, 3584)), rand_range(1, 512), device_rid(port),
                                            env.tag(port)));
      KIND_FLUSH: env.ib_send(port, trv_tlp::mem_read(addr, 0, device_rid(port), env.tag(port)));
      KIND_UNSUP_NP: begin
        tlp = new();
        if (chance(50)) begin
          tlp.fmt = `TRV_FMT_3DW;
          tlp.tlp_type = `TRV_TYPE_IO;
          tlp.requester = device_rid(port);
          tlp.tag = env.tag(port);
          tlp.length = 1;
          tlp.fbe = 4'hF;
          tlp.addr = 64'h0000_1000;
        end else tlp = trv_tests_dr::config_write_tlp(device_rid(port), env.tag(port));
        env.ib_send(port, tlp);
      end
      KIND_MALFORMED_NP: begin
        malformed_sent[port]++;
        if (chance(50)) env.ib_send(port, trv_tlp::mem_read(addr + 64'hFC0, 128, device_rid(port), env.tag(port)));
        else begin
          tlp = trv_tlp::mem_read(addr, 64, device_rid(port), env.tag(port));
          tlp.td = 1;
          env.dll[port].send(tlp);
        end
      end
      default:
        env.ib_send(port, trv_tlp::mem_write(addr + 64'(64 * rand_range(0, 48)), pattern(port, 256),
                                             device_rid(port, rand_range(0, 3)), env.tag(port),
                                             chance(90) ? 3'b010 : 3'b000));
    endcase
  endfunction

  // Completed writes at the head of the history are dropped, because every
  // later order check would find them complete anyway
  function void prune_history(int port);
    while (env.sb.wr_hist[port].size() > 0) begin
      trv_ib_write oldest;
      oldest = env.sb.wr_hist[port][0];
      if ((oldest.route == ROUTE_MEM || oldest.route == ROUTE_MSI) &&
          (oldest.seen == null || oldest.seen.b_cycle == 0 || oldest.seen.b_cycle >= cycle))
        break;
      void'(env.sb.wr_hist[port].pop_front());
    end
  endfunction

  // Receive credits at the pins: taken on each sop beat accepted, returned
  // by the rxfc increments, advertisement included
  task credit_monitor();
    bit was_up[PORTS];
    while (credit_watch) begin
      @(posedge env.clock_vif.clk);
      foreach (env.dll[p]) begin
        virtual trv_dll_if vif;
        vif = env.dll[p].vif;
        if (vif.link_up === 1'b1 && !was_up[p]) begin
          for (int c = 0; c < 4; c++) begin
            consumed[p][c] = 0;
            returned[p][c] = 0;
          end
        end
        was_up[p] = vif.link_up === 1'b1;
        if (!was_up[p]) continue;
        if (vif.rx_valid === 1'b1 && vif.rx_ready === 1'b1 && vif.rx_sop === 1'b1)
          count_consumed(p, vif.rx_data[31:0]);
        returned[p][FC_PH] += longint'(vif.rxfc_ph_inc);
        returned[p][FC_PD] += longint'(vif.rxfc_pd_inc);
        returned[p][FC_NPH] += longint'(vif.rxfc_nph_inc);
        returned[p][FC_NPD] += longint'(vif.rxfc_npd_inc);
        for (int c = 0; c < 4; c++) begin
          longint held;
          if (returned[p][c] > consumed[p][c] + longint'(ADVERTISED[c]))
            tb_error($sformatf("port %0d class %0d returned %0d credits, %0d consumed and %0d advertised", p,
                               c, returned[p][c], consumed[p][c], ADVERTISED[c]));
          held = consumed[p][c] + longint'(ADVERTISED[c]) - returned[p][c];
          if (returned[p][c] >= longint'(ADVERTISED[c]) && held > credit_peak[p][c])
            credit_peak[p][c] = held;
        end
      end
    end
  endtask

  function void count_consumed(int port, bit [31:0] dw0);
    trv_tlp header;
    dw_queue_t dws;
    header = new();
    dws = '{dw0, 32'h0, 32'h0, 32'h0};
    void'(header.unpack(dws));
    case (header.tlp_class())
      CLASS_P: begin
        consumed[port][FC_PH] += 1;
        consumed[port][FC_PD] += longint'(header.data_credits());
      end
      CLASS_NP: begin
        consumed[port][FC_NPH] += 1;
        consumed[port][FC_NPD] += longint'(header.data_credits());
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // ctn_window_loss
  // ==========================================================================
  // ctn_target traffic twice from reset, first without the trigger, then with
  // ERR_FATAL on port 1. Beats of the other ports are compared per window.
  localparam longint FIRE       = 6500;
  localparam longint WINDOW_LEN = 1000;
  localparam int     BEFORE     = 2;
  localparam int     WINDOWS    = 8;

  task window_loss();
    longint reference[PORTS][WINDOWS];
    longint contained[PORTS][WINDOWS];
    longint fired;
    longint answered;

    window_run(0, reference, fired, answered);
    reset_request = 1;
    ctn.forget_everything();
    env.cycles(16);
    reset_request = 0;
    env.cycles(4);
    window_run(1, contained, fired, answered);
    figure("ctn_window_loss.trigger_after_fire", real'(fired), "cycles", "(ERR_FATAL eop from its push)");
    figure("ctn_window_loss.reads_answered", real'(answered), "cycles", "(target at most 100)");
    tb_check(answered <= 100, $sformatf("32 reads answered in %0d cycles", answered));

    // Worst window of each other port
    for (int p = 0; p < PORTS; p++) begin
      real worst;
      int worst_window;
      if (p == 1) continue;
      worst = -1000.0;
      worst_window = BEFORE;
      for (int w = 0; w < WINDOWS; w++) begin
        real loss;
        if (reference[p][w] == 0) begin
          tb_error($sformatf("port %0d moved no beats in reference window %0d", p, w));
          continue;
        end
        loss = 100.0 * (1.0 - real'(contained[p][w]) / real'(reference[p][w]));
        $display("ctn_window_loss: port %0d window %0d (from %0d cycles after the push) %0d beats, %0d %s %0.2f %%",
                 p, w, longint'(w - BEFORE) * WINDOW_LEN, contained[p][w], reference[p][w],
                 "without the trigger, loss", loss);

        // Both runs are the same cycle for cycle until the push
        if (w < BEFORE) begin
          tb_check(contained[p][w] == reference[p][w],
                   $sformatf("port %0d window %0d before the push differs between the runs", p, w));
          continue;
        end
        if (loss > worst) begin
          worst = loss;
          worst_window = w;
        end
      end
      figure($sformatf("ctn_window_loss.worst_p%0d", p), worst, "percent",
             $sformatf("(target below 5, window %0d of %0d cycles)", worst_window - BEFORE, WINDOW_LEN));
      tb_check(worst < 5.0, $sformatf("port %0d lost %0.2f %% in window %0d", p, worst, worst_window - BEFORE));
    end
  endtask

  // One run of the ctn_target traffic. Beats of each port are sampled at
  // fixed cycles after the traffic is queued, windows from BEFORE windows
  // ahead of the push of ERR_FATAL.
  task window_run(bit trigger, output longint moved[PORTS][WINDOWS], output longint fired,
                  output longint answered);
    localparam int PAIRS = 1500;
    int mps[PORTS];
    trv_cpu_req reads[$];
    trv_tlp fatal;
    longint took;
    longint start_cycle;
    longint edges[PORTS][WINDOWS+1];
    bit saw_containing;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(1, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_FATAL));
    env.commit(4'b0010, took);
    ctn.start_monitor();
    env.dll[1].tx_across_down = 1;
    env.sb.auto_respond[1] = 0;
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    foreach (env.mem[m]) begin
      env.mem[m].aw_ready_pct = 100;
      env.mem[m].w_ready_pct = 100;
      env.mem[m].ar_ready_pct = 100;
      env.mem[m].r_valid_pct = 100;
      env.mem[m].b_valid_pct = 100;
      env.mem[m].b_latency = 300;
      env.mem[m].r_latency = 400;
      env.mem[m].jitter = 0;
    end

    // Writes and reads streaming on every port, reads clear of the writes
    for (int n = 0; n < PAIRS; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] base;
        base = DMA_BASE + (64'(p) << 24);
        env.ib_send(p, trv_tlp::mem_write(base + 64'h20_0000 + 64'(n) * 64'h1000 + 64'(n % 8) * 64'h100,
                                          pattern(n + p, 256), device_rid(p), env.tag(p), 3'b010));
        env.ib_send(p, trv_tlp::mem_read(base + 64'hA0_0000 + 64'(n) * 64'h200, 512, device_rid(p),
                                         env.tag(p)));
      end
    end
    start_cycle = cycle;

    // 32 reads held by port 1's device
    reads.delete();
    for (int i = 0; i < 32; i++) begin
      trv_cpu_req req;
      int size;
      size = (i % 8 == 0) ? 512 : 4 << (i % 5);
      req = trv_cpu_req::make_read(8'(i % 8), 48'(mem_window(1)) + 48'h4000 + 48'(i) * 48'h1000, size);
      env.cpu_issue(req);
      reads.push_back(req);
    end

    // Same cycles in both runs, ERR_FATAL pushed at FIRE
    fired = 0;
    answered = 0;
    for (int w = 0; w <= WINDOWS; w++) begin
      longint boundary;
      boundary = FIRE + longint'(w - BEFORE) * WINDOW_LEN;
      while (cycle - start_cycle < boundary) begin
        env.cycles(1);
        if (trigger && cycle - start_cycle == FIRE) begin
          fatal = trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(1));
          fatal.port = 1;
          env.sb.expect_inbound(1, fatal);
          env.dll[1].rx_queue.push_front(fatal);
        end
        if (trigger && fatal != null && fatal.last_cycle != 0 && fired == 0) begin
          fired = fatal.last_cycle - (start_cycle + FIRE);
          ctn.owe_error(1);
        end
      end
      for (int p = 0; p < PORTS; p++) edges[p][w] = ctn.port_beats(p);
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int w = 0; w < WINDOWS; w++) moved[p][w] = edges[p][w+1] - edges[p][w];
      if (p != 1)
        tb_check(env.dll[p].rx_queue.size() > 0,
                 $sformatf("port %0d ran out of traffic inside the windows", p));
    end
    if (!trigger) return;

    // Containment answers, then the rest drains
    tb_check(fired != 0, "ERR_FATAL never left the DLL model");
    foreach (reads[i]) begin
      tb_check(reads[i].done, $sformatf("outstanding read %0d never answered", i));
      if (reads[i].done && fired != 0 && reads[i].resp_cycle - (start_cycle + FIRE + fired) > answered)
        answered = reads[i].resp_cycle - (start_cycle + FIRE + fired);
    end
    ctn.wait_contained(1, 4000, saw_containing);
    ctn.forget_port(1);
    env.drain(100000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) if (p != 1) env.check_credits(p);
  endtask

  static function byte_queue_t pattern(int seed, int count);
    byte_queue_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(pattern_byte(seed, i));
    return bytes;
  endfunction
endclass

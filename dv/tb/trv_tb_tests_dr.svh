// ============================================================================
// trv_tb_tests_dr.svh : review cases, enables, containment timing, reset
// ============================================================================

typedef struct {
  longint at;
  bit     sop;
  bit     eop;
  bit     nullify;
} trv_tx_beat_t;

class trv_tests_dr;
  trv_env       env;
  trv_tests_ctn ctn;
  trv_tests_out out;

  localparam int TRIG_FATAL     = 0;
  localparam int TRIG_NONFATAL  = 1;
  localparam int TRIG_CTO       = 2;
  localparam int TRIG_MALFORMED = 3;
  localparam int TRIG_TXSTALL   = 4;
  localparam int TRIG_LINKDOWN  = 5;

  localparam int EV_MALFORMED   = 0;
  localparam int EV_UNSUP_REQ   = 1;
  localparam int EV_P2P_DROP    = 5;

  // Reads that can wait on one port in the read side queue, and those
  // taken into the decoder behind them
  localparam int CLASS_LIMIT    = 8;
  localparam int DECODE_STAGES  = 2;

  // Seen at the pins
  bit           log_tx[PORTS];
  trv_tx_beat_t tx_beats[PORTS][$];
  longint       ar_of_port[PORTS];
  longint       aw_of_port[PORTS];
  longint       intx_high_at[PORTS];
  bit           monitor_started;

  // Slot and line use of one port
  int           slot_port;
  int           ar_port[MASTERS][int];
  int           slots_held[MASTERS];
  int           slots_peak[MASTERS];
  int           lines_held[MASTERS];
  int           lines_peak[MASTERS];
  int           tag_master[int];

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env);
    out = new(env);
    slot_port = -1;
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "r2_narrow_read":       return 40000;
      "r3_hung_port_ids":     return 120000;
      "r3_side_queue_full":   return 80000;
      "r4_intx_pulled_drive": return 60000;
      "dr07_pulled_peer":     return 150000;
      "dr08_slow_port_reads": return 200000;
      "bme_clear_inbound":    return 60000;
      "mse_clear_outbound":   return 40000;
      "np_malformed_credits": return 60000;
      "ctn_trigger_cycles":   return 400000;
      "reset_first_cycle":    return 80000;
      default:                return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "r2_narrow_read":       r2_narrow_read();
      "r3_hung_port_ids":     r3_hung_port_ids();
      "r3_side_queue_full":   r3_side_queue_full();
      "r4_intx_pulled_drive": r4_intx_pulled_drive();
      "dr07_pulled_peer":     dr07_pulled_peer();
      "dr08_slow_port_reads": dr08_slow_port_reads();
      "bme_clear_inbound":    bme_clear_inbound();
      "mse_clear_outbound":   mse_clear_outbound();
      "np_malformed_credits": np_malformed_credits();
      "ctn_trigger_cycles":   ctn_trigger_cycles();
      "reset_first_cycle":    reset_first_cycle();
      default:                handled = 0;
    endcase
  endtask

  // ==========================================================================
  // Pin monitor
  // ==========================================================================
  task start_monitor();
    if (monitor_started) return;
    monitor_started = 1;
    ctn.start_monitor();
    fork
      monitor();
    join_none
  endtask

  task monitor();
    forever begin
      @(posedge env.clock_vif.clk);
      foreach (env.dll[p]) begin
        virtual trv_dll_if vif;
        vif = env.dll[p].vif;
        if (log_tx[p] && vif.tx_valid === 1'b1 && vif.tx_ready === 1'b1) begin
          trv_tx_beat_t beat;
          beat.at = cycle;
          beat.sop = vif.tx_sop;
          beat.eop = vif.tx_eop;
          beat.nullify = vif.tx_nullify;
          tx_beats[p].push_back(beat);
        end
        if (vif.irq_intx[0] === 1'b1) intx_high_at[p] = cycle;
        if (p == slot_port && vif.tx_valid === 1'b1 && vif.tx_ready === 1'b1 && vif.tx_sop === 1'b1)
          completion_started(vif.tx_data[31:0], vif.tx_data[95:64]);
      end
      foreach (env.mem[m]) begin
        virtual trv_mem_if vif;
        vif = env.mem[m].vif;
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
          int port;
          port = port_of_rid(vif.aruser);
          if (port >= 0) ar_of_port[port]++;
          if (port == slot_port && port >= 0) begin
            ar_port[m][int'(vif.arid)] = port;
            slots_held[m]++;
            lines_held[m] += int'(vif.arlen) + 1;
            if (slots_held[m] > slots_peak[m]) slots_peak[m] = slots_held[m];
            if (lines_held[m] - `TRV_TXC_LINES > lines_peak[m])
              lines_peak[m] = lines_held[m] - `TRV_TXC_LINES;
          end
        end
        if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1 &&
            ar_port[m].exists(int'(vif.rid))) begin
          ar_port[m].delete(int'(vif.rid));
          slots_held[m]--;
        end
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1 && int'(vif.awid) < PORTS)
          aw_of_port[int'(vif.awid)]++;
      end
    end
  endtask

  function int port_of_rid(bit [15:0] rid);
    for (int p = 0; p < PORTS; p++) begin
      if (rid[15:8] >= sec_bus(p) && rid[15:8] <= sub_bus(p)) return p;
    end
    return -1;
  endfunction

  // Lines are counted free from the start of the completion that carries
  // them, less the port's completion staging lines that data may already
  // have moved to, which gives a lower bound of the reorder lines held.
  function void completion_started(bit [31:0] dw0, bit [31:0] dw2);
    int tag;
    int lines;
    if (dw0[28:24] != `TRV_TYPE_CPL || !dw0[30]) return;
    tag = int'(dw2[15:8]);
    if (!tag_master.exists(tag)) return;
    lines = (int'(dw0[9:0]) * 4 + 63) / 64;
    lines_held[tag_master[tag]] -= lines;
  endfunction

  // ==========================================================================
  // r2_narrow_read
  // ==========================================================================
  task r2_narrow_read();
    trv_cpu_req narrow;
    trv_cpu_req later[$];
    longint slowest;

    env.bring_up(4'b1111);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;

    // 128 beats of 4 bytes, 512 bytes in all
    narrow = new();
    narrow.write = 0;
    narrow.id = 8'h07;
    narrow.addr = 48'(mem_window(1)) + 48'h100;
    narrow.size = 3'd2;
    narrow.len = 8'd127;
    env.cpu_issue(narrow);
    tb_check(narrow.exp_resp == `TRV_AXI_RESP_SLVERR, "model does not answer the narrow read SLVERR");

    // Later reads, same and other IDs
    for (int n = 0; n < 12; n++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_read((n % 2 == 0) ? 8'h07 : 8'(8'h10 + n), 48'(mem_window(n % PORTS)) +
                                   48'h1000 * 48'(n + 1), (n % 3 == 0) ? 4 : 64);
      env.cpu_issue(req);
      later.push_back(req);
    end

    out.wait_done(narrow, 2000);
    figure("r2_narrow_read.ar_to_last_r", real'(narrow.resp_cycle - narrow.addr_cycle), "cycles",
           "(answered locally)");
    tb_check(narrow.rdata.size() == 128, $sformatf("narrow read gave %0d beats", narrow.rdata.size()));
    slowest = 0;
    foreach (later[i]) begin
      out.wait_done(later[i], 4000);
      if (later[i].resp_cycle - later[i].addr_cycle > slowest)
        slowest = later[i].resp_cycle - later[i].addr_cycle;
    end
    figure("r2_narrow_read.later_read_slowest", real'(slowest), "cycles", "(device delay up to 120)");
    env.drain(5000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // r3_hung_port_ids
  // ==========================================================================
  task r3_hung_port_ids();
    localparam int PERIOD = 5000;
    trv_cpu_req base_reqs[$];
    trv_cpu_req hung_reqs[$];
    trv_cpu_req config_write;
    trv_cpu_req parked_write;
    trv_ob_read config_sent;
    real base_mean;
    real hung_mean;
    longint base_max;
    longint hung_max;
    longint parked_tlp;
    longint expiry;
    int port;

    env.bring_up(4'b1111);
    out.set_timeout(0, PERIOD, 5'd0);
    env.sb.auto_respond[0] = 0;
    env.sb.keep_log = 1;
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;

    // The device answers after a fixed delay and never splits, so the
    // healthy and hung rounds see the same completion timing and differ
    // only by the hung port
    env.sb.resp_delay_min = 60;
    env.sb.resp_delay_max = 60;
    env.sb.split_pct = 0;

    // Reference run, all ports healthy
    r3_traffic(0, base_reqs);
    env.drain(20000);
    request_latency(base_reqs, base_mean, base_max);

    // Configuration write to the hung port
    config_write = trv_cpu_req::make_write(8'h03, ECAM_ADDR + (48'(sec_bus(0)) << 20) + 48'h10,
                                           pattern(7, 4));
    env.cpu_issue(config_write);
    out.wait_request(0, config_sent);
    if (config_sent == null) return;
    config_sent.req.exp_known = 1;
    config_sent.req.exp_resp = `TRV_AXI_RESP_OKAY;
    config_sent.req.note = "configuration write timed out";
    out.retire(0, config_sent);

    // Same ID to another port
    parked_write = trv_cpu_req::make_write(8'h03, ECAM_ADDR + (48'(sec_bus(1)) << 20) + 48'h14,
                                           pattern(8, 4));
    env.cpu_issue(parked_write);

    // Same traffic, then the timeout
    r3_traffic(1, hung_reqs);
    out.wait_done(config_write, 2 * PERIOD);
    out.wait_done(parked_write, PERIOD);
    env.drain(20000);
    expiry = config_write.addr_cycle + longint'(PERIOD);
    tb_check(config_write.resp_cycle >= expiry, "configuration write answered before its completion timeout");
    figure("r3_hung.config_answer_after_period", real'(config_write.resp_cycle - expiry), "cycles",
           "(from the address handshake)");

    // Only ID 3 waits, and only for B
    foreach (hung_reqs[i]) begin
      longint sent;
      void'(env.model.decode(hung_reqs[i].addr, port));
      sent = tlp_cycle(port, hung_reqs[i]);
      tb_check(sent >= 0 && sent < expiry,
               $sformatf("%s %0d of ID %02x left port %0d at +%0d, after port 0 timed out",
                         hung_reqs[i].kind(), i, hung_reqs[i].id, port, sent - config_write.addr_cycle));
      if (hung_reqs[i].id == 8'h03)
        tb_check(hung_reqs[i].resp_cycle > config_write.resp_cycle,
                 $sformatf("doorbell %0d with ID 3 answered before the configuration write", i));
      else
        tb_check(hung_reqs[i].resp_cycle < expiry,
                 $sformatf("%s %0d of ID %02x answered at +%0d, after port 0 timed out",
                           hung_reqs[i].kind(), i, hung_reqs[i].id,
                           hung_reqs[i].resp_cycle - config_write.addr_cycle));
    end
    request_latency(hung_reqs, hung_mean, hung_max);
    figure("r3_hung.tlp_latency_mean_healthy", base_mean, "cycles", "(reference)");
    figure("r3_hung.tlp_latency_mean_hung", hung_mean, "cycles", "(at most 10 % above reference)");
    figure("r3_hung.tlp_latency_max_healthy", real'(base_max), "cycles", "(reference)");
    figure("r3_hung.tlp_latency_max_hung", real'(hung_max), "cycles", "");
    tb_check(hung_mean <= base_mean * 1.10 + 0.5,
             $sformatf("TLP latency %0.1f cycles with port 0 hung, %0.1f without", hung_mean, base_mean));

    // Parked write follows
    parked_tlp = config_cycle(1);
    tb_check(parked_tlp >= expiry,
             $sformatf("configuration write of ID 3 left port 1 at +%0d, while ID 3 was still owed by port 0",
                       parked_tlp - config_write.addr_cycle));
    tb_check(parked_write.resp_cycle > config_write.resp_cycle,
             "parked configuration write answered before the one to port 0");
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Doorbells and reads to ports 1 to 3
  function void r3_traffic(int round, ref trv_cpu_req reqs[$]);
    reqs.delete();
    for (int n = 0; n < 48; n++) begin
      int port;
      bit [47:0] addr;
      trv_cpu_req req;
      port = 1 + n % 3;
      addr = 48'(mem_window(port)) + 48'h10_0000 * 48'(round + 1) + 48'h1000 * 48'(n);
      req = trv_cpu_req::make_write((n % 2 == 0) ? 8'h03 : 8'(8'h08 + n % 4), addr, pattern(n, 4));
      env.cpu_issue(req);
      reqs.push_back(req);
      req = trv_cpu_req::make_read(8'(8'h10 + n % 4), addr + 48'h800, 64);
      env.cpu_issue(req);
      reqs.push_back(req);
    end
  endfunction

  // Address handshake to first TLP beat
  function void request_latency(trv_cpu_req reqs[$], output real mean, output longint slowest);
    string slowest_name;
    longint total;
    int count;
    total = 0;
    count = 0;
    slowest = 0;
    foreach (reqs[i]) begin
      int port;
      longint at;
      void'(env.model.decode(reqs[i].addr, port));
      at = tlp_cycle(port, reqs[i]);
      if (at < 0) begin
        tb_error($sformatf("no TLP seen for s_axi %s at %h", reqs[i].kind(), reqs[i].addr));
        continue;
      end
      total += at - reqs[i].addr_cycle;
      count++;
      if (at - reqs[i].addr_cycle > slowest) begin
        slowest = at - reqs[i].addr_cycle;
        slowest_name = $sformatf("%s id %02x at %h, address taken at %0d, TLP at %0d, answered at %0d",
                                 reqs[i].kind(), reqs[i].id, reqs[i].addr, reqs[i].addr_cycle, at,
                                 reqs[i].resp_cycle);
      end
    end
    mean = (count > 0) ? real'(total) / real'(count) : 0.0;
    $display("r3: slowest request %s", slowest_name);
  endfunction

  function longint config_cycle(int port);
    foreach (env.sb.tx_log[port][i]) begin
      if (env.sb.tx_log[port][i].is_cfg()) return env.sb.tx_log[port][i].present_cycle;
    end
    return -1;
  endfunction

  function longint tlp_cycle(int port, trv_cpu_req req);
    foreach (env.sb.tx_log[port][i]) begin
      trv_tlp tlp;
      tlp = env.sb.tx_log[port][i];
      if (tlp.is_mem() && tlp.has_data() == req.write && tlp.addr == 64'({req.addr[47:2], 2'b00}))
        return tlp.present_cycle;
    end
    return -1;
  endfunction

  // ==========================================================================
  // r3_side_queue_full
  // ==========================================================================
  task r3_side_queue_full();
    localparam int PERIOD = 3000;
    localparam int MOST = 16;
    trv_cpu_req hung;
    trv_cpu_req parked[$];
    trv_cpu_req probe;
    trv_cpu_req held;
    longint released;
    int entries;

    env.bring_up(4'b1111);
    out.set_timeout(0, PERIOD, 5'd0);
    env.sb.auto_respond[0] = 0;
    env.sb.keep_log = 1;
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;

    // Park ID 5 reads until AR stops
    hang_read(hung, 1);
    if (hung == null) return;
    entries = 0;
    held = null;
    for (int n = 0; n < MOST && held == null; n++) begin
      trv_cpu_req req;
      int waited;
      req = trv_cpu_req::make_read(8'h05, 48'(mem_window(1 + n % 3)) + 48'h1000 * 48'(n + 1), 64);
      env.cpu_issue(req);
      waited = 0;
      while (req.addr_cycle == 0 && waited < 100) begin
        env.cycles(1);
        waited++;
      end
      if (req.addr_cycle == 0) held = req;
      else begin
        parked.push_back(req);
        entries++;
      end
    end
    // Port 0 owes ID 5, so every parked read counts against port 0 alone
    figure("r3_side_queue.entries", real'(entries), "reads",
           "(8 parked against port 0, and 2 decode stages)");
    tb_check(held != null && entries == CLASS_LIMIT + DECODE_STAGES,
             $sformatf("%0d reads taken before AR was held, expected %0d", entries,
                       CLASS_LIMIT + DECODE_STAGES));
    env.cycles(200);
    foreach (parked[i])
      tb_check(tlp_cycle(1 + i % 3, parked[i]) < 0, $sformatf("parked read %0d sent while ID 5 was owed", i));
    if (held != null) tb_check(held.addr_cycle == 0, "AR taken while the side queue was full");

    // Timeout drains the queue
    out.wait_done(hung, 2 * PERIOD);
    released = -1;
    foreach (parked[i]) begin
      longint at;
      out.wait_done(parked[i], 2000);
      at = tlp_cycle(1 + i % 3, parked[i]);
      tb_check(at >= hung.addr_cycle + longint'(PERIOD),
               $sformatf("parked read %0d sent at %0d, before port 0 could time out", i, at));
      if (at >= 0 && (released < 0 || at < released)) released = at;
    end
    if (held != null) begin
      out.wait_done(held, 2000);
      figure("r3_side_queue.release_to_ar", real'(held.addr_cycle - released), "cycles",
             "(from the first parked TLP)");
      tb_check(held.addr_cycle != 0 && held.addr_cycle <= released + 20,
               $sformatf("AR held %0d cycles after the side queue began to drain",
                         held.addr_cycle - released));
    end
    env.drain(10000);

    // One entry free
    parked.delete();
    hang_read(hung, 2);
    if (hung == null) return;
    for (int n = 0; n < CLASS_LIMIT - 1; n++) begin
      parked.push_back(trv_cpu_req::make_read(8'h05, 48'(mem_window(1 + n % 3)) + 48'h4_0000 +
                                              48'h1000 * 48'(n), 64));
      env.cpu_issue(parked[$]);
    end
    env.cycles(100);
    probe = trv_cpu_req::make_read(8'h06, 48'(mem_window(3)) + 48'h8_0000, 64);
    env.cpu_issue(probe);
    out.wait_done(probe, 2000);
    figure("r3_side_queue.probe_ar_wait", real'(probe.addr_cycle - probe.issue_cycle), "cycles",
           "(one entry free)");
    tb_check(probe.addr_cycle != 0 && probe.addr_cycle - probe.issue_cycle <= 8,
             "AR of another ID held with a free side queue entry");
    tb_check(!hung.done, "probe answered only after port 0 timed out");
    env.drain(3 * PERIOD);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Read the hung port never answers
  task hang_read(output trv_cpu_req req, input int round);
    trv_ob_read sent;
    req = trv_cpu_req::make_read(8'h05, 48'(mem_window(0)) + 48'h100 * 48'(round), 64);
    env.cpu_issue(req);
    out.wait_request(0, sent);
    if (sent == null) begin
      req = null;
      return;
    end
    out.expect_error(req, 0);
    out.retire(0, sent);
  endtask

  // ==========================================================================
  // r4_intx_pulled_drive
  // ==========================================================================
  task r4_intx_pulled_drive();
    trv_tlp write;
    trv_tlp assert_msg;
    trv_mem_write seen;
    longint pulled_at;
    longint contained_at;
    bit saw_containing;
    int waited;

    env.bring_up(4'b1111);
    start_monitor();
    quiet_memory(300);
    for (int p = 0; p < PORTS; p++) env.reg_write(port_reg(p, REG_INTX_INT_EN), 32'hF);

    // Slow write, then Assert_INTA
    write = trv_tlp::mem_write(DMA_BASE + (64'd1 << 24) + 64'h10_0000, pattern(5, 64), device_rid(1),
                               env.tag(1));
    env.ib_send(1, write);
    waited = 0;
    seen = null;
    while (seen == null && waited < 2000) begin
      env.cycles(1);
      waited++;
      seen = write_seen(1, write);
    end
    tb_check(seen != null, "write before Assert_INTA never reached m_axi");
    assert_msg = trv_tlp::message(`TRV_MSG_ASSERT_INTA, device_rid(1), 3'b100);
    env.ib_send(1, assert_msg);
    ctn.wait_sent(1);
    env.cycles(10);
    tb_check(seen != null && seen.b_cycle == 0, "B of the write came before the drive was pulled");

    // Pull during the wait
    intx_high_at[1] = 0;
    ctn.link_fall[1] = 0;
    env.dll[1].pulled = 1;
    ctn.owe_error(1);
    while (ctn.link_fall[1] == 0) env.cycles(1);
    pulled_at = ctn.link_fall[1];
    ctn.wait_contained(1, 4000, saw_containing);
    contained_at = cycle;
    waited = 0;
    while (seen != null && seen.b_cycle == 0 && waited < 2000) begin
      env.cycles(1);
      waited++;
    end
    env.cycles(200);
    figure("r4_intx.pull_to_contained", real'(contained_at - pulled_at), "cycles", "(polled)");
    tb_check(intx_high_at[1] == 0, $sformatf("port 1 INTA high at cycle %0d, after the pull at %0d",
                                             intx_high_at[1], pulled_at));
    env.reg_expect(port_reg(1, REG_INTX_STATUS), 32'h0, "port 1 INTX_STATUS contained");
    ctn.check_contained_regs(1, 6'(1 << TRIG_LINKDOWN), 0);
    ctn.forget_port(1);

    // Replacement drive that sends nothing
    env.dll[1].pulled = 0;
    ctn.release_port(1);
    env.cycles(1500);
    tb_check(intx_high_at[1] == 0, "port 1 INTA high after release with a silent drive");
    env.reg_expect(port_reg(1, REG_INTX_STATUS), 32'h0, "port 1 INTX_STATUS after release");

    // New drive's messages still work
    env.ib_send(1, trv_tlp::message(`TRV_MSG_ASSERT_INTA, device_rid(1), 3'b100));
    wait_intx(1, 1);
    env.ib_send(1, trv_tlp::message(`TRV_MSG_DEASSERT_INTA, device_rid(1), 3'b100));
    wait_intx(1, 0);
    env.drain(10000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  task wait_intx(int port, bit level);
    int waited;
    waited = 0;
    while (env.dll[port].vif.irq_intx[0] !== level && waited < 3000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.dll[port].vif.irq_intx[0] === level, $sformatf("port %0d INTA never went %0d", port, level));
  endtask

  function trv_mem_write write_seen(int port, trv_tlp tlp);
    foreach (env.sb.wr_hist[port][i]) begin
      if (env.sb.wr_hist[port][i].tlp == tlp) return env.sb.wr_hist[port][i].seen;
    end
    return null;
  endfunction

  // ==========================================================================
  // dr07_pulled_peer
  // ==========================================================================
  task dr07_pulled_peer();
    localparam int WINDOW_START = 1000;
    localparam int WINDOW = 1500;
    int mps[PORTS];
    longint beats_ref[PORTS];
    longint beats_cut[PORTS];
    longint pulled_at;
    longint took;
    bit saw_containing;
    bit [31:0] status;
    real worst;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    start_monitor();
    quiet_memory(300, 400);
    env.reg_write(port_reg(1, REG_PORT_CTRL), env.model.shadow[1].port_ctrl() | 32'h400);
    env.commit(4'b0010, took);
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);

    // Reference run, port 2 stays up
    peer_traffic(0);
    env.cycles(WINDOW_START);
    for (int p = 0; p < PORTS; p++) beats_ref[p] = ctn.port_beats(p);
    env.cycles(WINDOW);
    for (int p = 0; p < PORTS; p++) beats_ref[p] = ctn.port_beats(p) - beats_ref[p];
    env.drain(60000);
    env.reg_read(port_reg(1, REG_ERR_STATUS), status);
    tb_check(!status[EV_P2P_DROP], "peer write dropped while the target was running");

    // Same traffic with the pull
    peer_traffic(1);
    env.cycles(WINDOW_START);
    ctn.link_fall[2] = 0;
    env.dll[2].pulled = 1;
    ctn.owe_error(2);
    for (int p = 0; p < PORTS; p++) beats_cut[p] = ctn.port_beats(p);
    env.cycles(WINDOW);
    for (int p = 0; p < PORTS; p++) beats_cut[p] = ctn.port_beats(p) - beats_cut[p];
    pulled_at = ctn.link_fall[2];

    // Later peer writes dropped
    ctn.wait_contained(2, 4000, saw_containing);
    ctn.forget_port(2);
    env.drain(60000);
    env.reg_read(port_reg(1, REG_ERR_STATUS), status);
    tb_check(status[EV_P2P_DROP], $sformatf("port 1 ERR_STATUS %05x, no P2P_DROP after the pull", status));
    tb_check(env.dll[2].tx_beats_total > 0, "port 2 never carried peer writes");

    worst = 0.0;
    foreach (beats_ref[p]) begin
      real loss;
      if (p == 2) continue;
      loss = 100.0 * (1.0 - real'(beats_cut[p]) / real'(beats_ref[p]));
      figure($sformatf("dr07_pulled_peer.loss_p%0d", p), loss, "percent", "(target below 5)");
      $display("dr07_pulled_peer: port %0d moved %0d beats without the pull and %0d with it", p,
               beats_ref[p], beats_cut[p]);
      if (loss > worst) worst = loss;
    end
    tb_check(worst < 5.0, $sformatf("ports 0, 1 and 3 lost up to %0.1f %% with port 2 pulled at %0d", worst,
                                    pulled_at));

    // Port 2 back
    env.dll[2].pulled = 0;
    ctn.release_port(2);
    ctn.port_traffic(2, 4, 30);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Port 1 adds peer writes to port 2
  function void peer_traffic(int round);
    for (int n = 0; n < 300; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] base;
        if (p == 2) continue;
        base = DMA_BASE + (64'(p) << 24) + 64'h400_0000 * 64'(round) + 64'h1000 * 64'(n);
        env.ib_send(p, trv_tlp::mem_write(base + 64'h100, pattern(n + p, 256), device_rid(p), env.tag(p),
                                          3'b010));
        if (p == 1)
          env.ib_send(p, trv_tlp::mem_write(mem_window(2) + 64'h100_0000 * 64'(round) + 64'h1000 * 64'(n),
                                            pattern(n, 256), device_rid(1), env.tag(1), 3'b010));
        env.ib_send(p, trv_tlp::mem_read(base + 64'h800, 512, device_rid(p), env.tag(p)));
      end
    end
  endfunction

  // ==========================================================================
  // dr08_slow_port_reads
  // ==========================================================================
  task dr08_slow_port_reads();
    localparam int SLOW_PORT = 3;
    localparam int SHARE_READS = 18;
    localparam int SHARE_LINES = 144;
    int reads_base[PORTS];
    longint beats_start[PORTS];
    longint beats_end[PORTS];
    longint window_start[PORTS];
    longint window_end[PORTS];
    bit [PORTS-1:0] sampled;
    int waited;
    int mps[PORTS];

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    start_monitor();
    quiet_memory(300, 400);
    env.dll[SLOW_PORT].tx_rate_num = 10;
    slot_port = SLOW_PORT;

    // 512-byte reads from every port, port p on master p mod 2, so that
    // port 3 competes with port 1 for the slots and lines of master 1
    for (int p = 0; p < PORTS; p++) reads_base[p] = env.sb.reads_done[p];
    for (int n = 0; n < 200; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] addr;
        bit [7:0] tag;
        addr = DMA_BASE + (64'(p) << 24) + 64'h50_0000 + 64'(n / 8) * 64'h2000 + 64'(n % 8) * 64'h200 +
            (64'(p % 2) << 12);
        tag = env.tag(p);
        if (p == SLOW_PORT) tag_master[int'(tag)] = int'(addr[12]);
        env.ib_send(p, trv_tlp::mem_read(addr, 512, device_rid(p), tag));
      end
    end

    // Fast ports, reads 50 to 150
    sampled = 4'b1000;
    waited = 0;
    while (sampled != 4'b1111 && waited < 100000) begin
      env.cycles(1);
      waited++;
      for (int p = 0; p < SLOW_PORT; p++) begin
        int done;
        done = env.sb.reads_done[p] - reads_base[p];
        if (done >= 50 && window_start[p] == 0) begin
          window_start[p] = cycle;
          beats_start[p] = env.dll[p].tx_beats_total;
        end
        if (done >= 150 && !sampled[p]) begin
          sampled[p] = 1;
          window_end[p] = cycle;
          beats_end[p] = env.dll[p].tx_beats_total;
        end
      end
    end
    tb_check(sampled == 4'b1111, "fast ports never answered 150 reads");
    for (int p = 0; p < SLOW_PORT; p++) begin
      real rate;
      rate = 100.0 * 1.73 * real'(beats_end[p] - beats_start[p]) / real'(window_end[p] - window_start[p] + 1);
      figure($sformatf("dr08_slow_port.cpl_link_rate_p%0d", p), rate, "percent", "(target at least 90)");
      tb_check(rate >= 90.0, $sformatf("port %0d read rate %0.1f %% with port 3 slow", p, rate));
    end
    tb_check(env.sb.reads_done[SLOW_PORT] - reads_base[SLOW_PORT] < 150,
             "port 3 was not slowed down");
    env.drain(60000);
    foreach (slots_peak[m]) begin
      figure($sformatf("dr08_slow_port.p3_slots_peak_m%0d", m), real'(slots_peak[m]), "reads", "(share 18)");
      figure($sformatf("dr08_slow_port.p3_lines_peak_m%0d", m), real'(lines_peak[m]), "lines", "(share 144)");
      tb_check(slots_peak[m] <= SHARE_READS, $sformatf("port 3 held %0d reads of m_axi%0d", slots_peak[m], m));
      tb_check(lines_peak[m] <= SHARE_LINES,
               $sformatf("port 3 held at least %0d lines of m_axi%0d", lines_peak[m], m));
    end
    slot_port = -1;
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // bme_clear_inbound
  // ==========================================================================
  task bme_clear_inbound();
    longint ar_before;
    longint aw_before;
    bit [31:0] status;
    longint took;

    env.bring_up(4'b1111);
    start_monitor();

    // BME clear on port 1
    command_write(1, 1'b1, 1'b0);
    env.commit(4'b0010, took);
    env.cpu_issue(trv_cpu_req::make_read(8'h01, ECAM_ADDR + (48'd1 << 15) + 48'h4, 4));
    env.reg_expect(port_reg(1, REG_PORT_CTRL + REG_ACTIVE), env.model.active[1].port_ctrl(),
                   "port 1 active PORT_CTRL with BME clear");
    env.drain(4000);
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);

    // Port 1 requests go nowhere
    ar_before = ar_of_port[1];
    aw_before = aw_of_port[1];
    for (int n = 0; n < 24; n++) begin
      bit [63:0] addr;
      addr = DMA_BASE + (64'd1 << 24) + 64'h1000 * 64'(n);
      env.dll[1].send(trv_tlp::mem_write(addr, pattern(n, 128), device_rid(1), env.tag(1)));
      expect_ur(1, trv_tlp::mem_read(addr + 64'h800, 64 * (1 + n % 8), device_rid(1), env.tag(1)));
      env.ib_send(0, trv_tlp::mem_write(DMA_BASE + 64'h1000 * 64'(n), pattern(n, 128), device_rid(0),
                                        env.tag(0)));
      env.ib_send(0, trv_tlp::mem_read(DMA_BASE + 64'h1000 * 64'(n) + 64'h800, 256, device_rid(0),
                                       env.tag(0)));
    end
    ctn.wait_sent(1);
    env.drain(20000);
    tb_check(ar_of_port[1] == ar_before && aw_of_port[1] == aw_before,
             $sformatf("port 1 with BME clear reached m_axi: %0d AR, %0d AW", ar_of_port[1] - ar_before,
                       aw_of_port[1] - aw_before));
    env.reg_read(port_reg(1, REG_ERR_STATUS), status);
    tb_check(status[EV_UNSUP_REQ], $sformatf("port 1 ERR_STATUS %05x, dropped writes not logged", status));
    env.check_credits(1);

    // BME set again
    command_write(1, 1'b1, 1'b1);
    env.commit(4'b0010, took);
    for (int n = 0; n < 8; n++) begin
      bit [63:0] addr;
      addr = DMA_BASE + (64'd1 << 24) + 64'h1000 * 64'(n);
      env.ib_send(1, trv_tlp::mem_write(addr, pattern(n + 40, 128), device_rid(1), env.tag(1)));
      env.ib_send(1, trv_tlp::mem_read(addr + 64'h800, 64, device_rid(1), env.tag(1)));
    end
    env.drain(20000);
    tb_check(aw_of_port[1] - aw_before == 8, $sformatf("port 1 made %0d writes with BME set, expected 8",
                                                       aw_of_port[1] - aw_before));
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // mse_clear_outbound
  // ==========================================================================
  task mse_clear_outbound();
    trv_cpu_req req;
    trv_cpu_req refused[$];
    longint took;

    env.bring_up(4'b1111);

    // MSE clear on port 2
    command_write(2, 1'b0, 1'b1);
    env.commit(4'b0100, took);
    for (int n = 0; n < 8; n++) begin
      bit [47:0] addr;
      addr = 48'((n % 2 == 0) ? mem_window(2) : pref_window(2)) + 48'h1000 * 48'(n);
      req = (n % 4 < 2) ? trv_cpu_req::make_read(8'(n), addr, 4 << n) :
          trv_cpu_req::make_write(8'(n), addr, pattern(n, 4 << n));
      req.exp_known = 1;
      req.exp_resp = `TRV_AXI_RESP_DECERR;
      req.note = "memory space disabled";
      env.cpu.issue(req);
      refused.push_back(req);
    end
    env.cpu_issue(trv_cpu_req::make_read(8'h20, ECAM_ADDR + (48'(sec_bus(2)) << 20) + 48'h8, 4));
    env.cpu_issue(trv_cpu_req::make_read(8'h21, 48'(mem_window(1)) + 48'h40, 64));
    foreach (refused[i]) out.wait_done(refused[i], 2000);
    env.drain(5000);

    // MSE set again
    command_write(2, 1'b1, 1'b1);
    env.commit(4'b0100, took);
    env.cpu_issue(trv_cpu_req::make_read(8'h22, 48'(mem_window(2)) + 48'h40, 64));
    env.cpu_issue(trv_cpu_req::make_write(8'h23, 48'(pref_window(2)) + 48'h80, pattern(3, 64)));
    env.drain(5000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Command register through ECAM
  task command_write(int port, bit memory_enable, bit master_enable);
    byte_queue_t value;
    value = '{8'({master_enable, memory_enable, 1'b0}), 8'h00, 8'h00, 8'h00};
    env.cpu_issue(trv_cpu_req::make_write(8'h30, ECAM_ADDR + (48'(port) << 15) + 48'h4, value));
    env.drain(2000);
    env.model.shadow[port].mem_en = memory_enable;
    env.model.shadow[port].bme = master_enable;
    env.reg_expect(port_reg(port, REG_PORT_CTRL), env.model.shadow[port].port_ctrl(),
                   $sformatf("port %0d PORT_CTRL after the command write", port));
  endtask

  // Non-posted request answered UR
  function void expect_ur(int port, trv_tlp tlp);
    trv_ib_read read = new();
    tlp.seq = env.sb.seq[port]++;
    read.port = port;
    read.seq = tlp.seq;
    read.tlp = tlp;
    read.cpls.push_back(env.model.ur_completion(port, tlp));
    env.sb.rd_wait[port].push_back(read);
    env.dll[port].send(tlp);
  endfunction

  // ==========================================================================
  // np_malformed_credits
  // ==========================================================================
  task np_malformed_credits();
    localparam int SPACED = 76;
    localparam int BURST = 152;
    int rises;
    bit [31:0] status;

    env.bring_up(4'b1111);
    start_monitor();
    env.reg_write(port_reg(1, REG_CNT_MALFORMED), 32'd0);
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);
    rises = env.dll[1].link_rises;
    ctn.link_fall[1] = 0;

    // One at a time, past the advertised NP credits
    for (int n = 0; n < SPACED; n++) begin
      env.dll[1].send(malformed_np(n));
      wait_rx_idle(1, 2000);
      env.cycles(20);
    end
    env.drain(10000);
    figure("np_malformed.nph_after_spaced", real'(env.dll[1].credits_free(FC_NPH)), "credits",
           "(advertised 32)");
    env.check_credits(1);
    env.reg_expect(port_reg(1, REG_CNT_MALFORMED), 32'(SPACED), "port 1 CNT_MALFORMED after the spaced run");

    // Back to back, with good reads among them
    for (int n = 0; n < BURST; n++) begin
      env.dll[1].send(malformed_np(n));
      if (n % 8 == 0)
        env.ib_send(1, trv_tlp::mem_read(DMA_BASE + (64'd1 << 24) + 64'h2000 * 64'(n) + 64'h400, 64,
                                         device_rid(1), env.tag(1)));
    end
    wait_rx_idle(1, 20000);
    env.drain(10000);
    tb_check(env.dll[1].link_rises == rises && ctn.link_fall[1] == 0, "port 1 link went down and up");
    env.check_credits(1);
    env.reg_expect(port_reg(1, REG_CNT_MALFORMED), 32'(SPACED + BURST), "port 1 CNT_MALFORMED");
    env.reg_read(port_reg(1, REG_ERR_STATUS), status);
    tb_check(status[EV_MALFORMED], $sformatf("port 1 ERR_STATUS %05x without MALFORMED", status));
    env.reg_expect(port_reg(1, REG_LINK_STATUS), 32'h11, "port 1 RUNNING", 32'h31);
  endtask

  // Crosses 4 KB, or carries TD, in turn
  function trv_tlp malformed_np(int index);
    trv_tlp tlp;
    bit [63:0] addr;
    addr = DMA_BASE + (64'd1 << 24) + 64'h2000 * 64'(index);
    case (index % 4)
      0: tlp = trv_tlp::mem_read(addr + 64'hFC0, 128, device_rid(1), env.tag(1));
      1: begin
        tlp = trv_tlp::mem_read(addr, 64, device_rid(1), env.tag(1));
        tlp.td = 1;
      end
      default: begin
        tlp = config_write_tlp(device_rid(1), env.tag(1));
        tlp.td = 1;
      end
    endcase
    return tlp;
  endfunction

  task wait_rx_idle(int port, int limit);
    int waited;
    waited = 0;
    while (!env.dll[port].rx_idle() && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.dll[port].rx_idle(),
             $sformatf("port %0d stalled with %0d NPH and %0d NPD credits", port,
                       env.dll[port].credits_free(FC_NPH), env.dll[port].credits_free(FC_NPD)));
  endtask

  static function trv_tlp config_write_tlp(bit [15:0] rid, bit [7:0] tag_value);
    trv_tlp tlp = new();
    tlp.fmt = `TRV_FMT_3DW_DATA;
    tlp.tlp_type = `TRV_TYPE_CFG0;
    tlp.requester = rid;
    tlp.tag = tag_value;
    tlp.length = 1;
    tlp.fbe = 4'hF;
    tlp.reg_dw = 10'h004;
    for (int i = 0; i < 4; i++) tlp.data.push_back(8'(8'hA0 + i));
    return tlp;
  endfunction

  // ==========================================================================
  // ctn_trigger_cycles
  // ==========================================================================
  task ctn_trigger_cycles();
    localparam int TIMEOUT = 1000;
    longint took;
    int mps[PORTS];

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    start_monitor();
    quiet_memory(300, 400);
    env.dll[1].tx_across_down = 1;
    env.reg_write(port_reg(1, REG_COMPLETION_TIMEOUT), 32'(TIMEOUT));
    env.reg_write(port_reg(1, REG_STALL_TIMEOUT), 32'(TIMEOUT));
    env.commit(4'b0010, took);
    for (int kind = 0; kind < 6; kind++) begin
      for (int busy = 0; busy < 2; busy++) trigger_case(kind, 1'(busy), TIMEOUT);
    end
    env.check_host_memory();
  endtask

  task trigger_case(int kind, bit busy, int timeout);
    string name;
    trv_tlp trigger_tlp;
    trv_tlp follow[$];
    trv_cpu_req req;
    trv_ob_read read;
    longint earliest;
    longint latest;
    longint took;
    bit in_progress;
    bit saw_containing;
    int waited;

    name = $sformatf("%s, %s", ctn_name(kind), busy ? "TLP in progress" : "transmit idle");
    env.reg_write(port_reg(1, REG_TRIG_EN), (kind == TRIG_LINKDOWN) ? 32'd0 : 32'(1 << kind));
    env.commit(4'b0010, took);
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);
    tx_beats[1].delete();
    log_tx[1] = 1;

    // Timers armed on a quiet link
    if (kind == TRIG_CTO) begin
      env.sb.auto_respond[1] = 0;
      req = trv_cpu_req::make_read(8'h09, 48'(mem_window(1)) + 48'h3_0000, 64);
      env.cpu_issue(req);
      out.wait_request(1, read);
      if (read == null) return;
      out.expect_error(req, 1);
      out.retire(1, read);
      // The timer counts quarter periods, so it expires by 1.25 periods
      earliest = req.addr_cycle + longint'(timeout);
      latest = read.sent.present_cycle + longint'(timeout) + longint'(timeout / 4);
    end else if (kind == TRIG_TXSTALL) begin
      ctn.starve_posted(1);
      req = trv_cpu_req::make_write(8'h0A, 48'(mem_window(1)) + 48'h3_1000, pattern(11, 64));
      env.cpu_issue(req);
      out.wait_done(req, 2000);
      earliest = req.addr_cycle + longint'(timeout);
      latest = req.resp_cycle + longint'(timeout) + 1;
    end

    // Slow completions keep a TLP on m_tx. They carry RO so that they pass
    // the stalled write.
    if (busy) begin
      env.dll[1].tx_rate_num = 10;
      for (int n = 0; n < 12; n++)
        env.ib_send(1, trv_tlp::mem_read(DMA_BASE + (64'd1 << 24) + 64'h40_0000 + 64'h1000 * 64'(n), 512,
                                         device_rid(1), env.tag(1), 3'b010));
      waited = 0;
      while (!env.dll[1].tx_in_tlp && waited < 4000) begin
        env.cycles(1);
        waited++;
      end
    end
    ctn.wait_sent(1);

    case (kind)
      TRIG_FATAL, TRIG_NONFATAL, TRIG_MALFORMED: begin
        if (kind == TRIG_MALFORMED)
          trigger_tlp = trv_tlp::mem_write(DMA_BASE + (64'd1 << 24) + 64'h7_0F80, pattern(9, 256),
                                           device_rid(1), env.tag(1));
        else
          trigger_tlp = trv_tlp::message((kind == TRIG_FATAL) ? `TRV_MSG_ERR_FATAL : `TRV_MSG_ERR_NONFATAL,
                                         device_rid(1));
        for (int n = 0; n < 8; n++) begin
          if (n == 2) env.ib_send(1, trigger_tlp);
          follow.push_back(trv_tlp::mem_write(DMA_BASE + (64'd1 << 24) + 64'h7_2000 + 64'h100 * 64'(n),
                                              pattern(n, 32), device_rid(1), env.tag(1), 3'b010));
          env.ib_send(1, follow[$]);
        end
        waited = 0;
        while (trigger_tlp.last_cycle == 0 && waited < 2000) begin
          env.cycles(1);
          waited++;
        end
        tb_check(trigger_tlp.last_cycle != 0, $sformatf("%s: trigger TLP never sent", name));
        earliest = trigger_tlp.last_cycle;
        latest = earliest;
        env.cycles(40);
      end
      TRIG_LINKDOWN: begin
        ctn.link_fall[1] = 0;
        env.dll[1].pulled = 1;
        while (ctn.link_fall[1] == 0) env.cycles(1);
        earliest = ctn.link_fall[1];
        latest = earliest;
      end
      default: begin
        while (cycle < latest + 10) env.cycles(1);
      end
    endcase
    ctn.owe_error(1);

    // Transmit stop
    ctn.wait_contained(1, 6000, saw_containing);
    in_progress = tlp_open_at(1, earliest);
    check_tx_stop(1, latest, name);
    tb_check(!busy || in_progress, $sformatf("%s: no TLP was in progress at the trigger", name));
    tb_check(!env.dll[1].tx_in_tlp, $sformatf("%s: TLP in progress never ended", name));

    // Receive discard, cycles 1 and 2 free
    env.cycles(300);
    foreach (follow[n]) begin
      longint ended;
      ended = (follow[n].last_cycle == 0) ? earliest + 1000 : follow[n].last_cycle - earliest;
      if (ended <= 0)
        tb_check(write_seen(1, follow[n]) != null,
                 $sformatf("%s: write %0d ended at cycle %0d and was not written", name, n, ended));
      else if (ended >= 3)
        tb_check(write_seen(1, follow[n]) == null,
                 $sformatf("%s: write %0d ended at cycle %0d and was written", name, n, ended));
    end
    $display("ctn_trigger_cycles: %s, trigger in cycles %0d to %0d, %0d TLPs nullified, last beat %s", name,
             earliest, latest, nullified_after(1, latest),
             (tx_beats[1].size() > 0) ? $sformatf("at %0d", last_beat(1) - latest) : "none");
    if (kind == TRIG_CTO)
      $display("ctn_trigger_cycles: %s, read answered at +%0d", name, req.first_resp_cycle - latest);
    ctn.check_contained_regs(1, 6'(1 << kind), ctn.trigger_event(kind));
    log_tx[1] = 0;

    // Release and traffic
    ctn.forget_port(1);
    ctn.restore_link(1);
    env.dll[1].tx_rate_num = 100;
    ctn.release_port(1);
    env.sb.auto_respond[1] = 1;
    ctn.port_traffic(1, 4, 60 + 2 * kind + int'(busy));
    env.check_credits(1);
  endtask

  static function string ctn_name(int kind);
    return trv_tests_ctn::trigger_name(kind);
  endfunction

  // A TLP is open at a cycle when its sop beat was taken then or before and
  // its eop beat after
  function bit tlp_open_at(int port, longint at);
    bit open;
    open = 0;
    foreach (tx_beats[port][i]) begin
      if (tx_beats[port][i].at > at) break;
      if (tx_beats[port][i].sop) open = 1;
      if (tx_beats[port][i].eop) open = 0;
    end
    if (open) return 1;
    foreach (tx_beats[port][i]) begin
      if (tx_beats[port][i].at > at) return !tx_beats[port][i].sop;
    end
    return 0;
  endfunction

  function longint last_beat(int port);
    return (tx_beats[port].size() > 0) ? tx_beats[port][$].at : 0;
  endfunction

  function int nullified_after(int port, longint trigger);
    int count;
    count = 0;
    foreach (tx_beats[port][i]) begin
      if (tx_beats[port][i].at >= trigger && tx_beats[port][i].nullify) count++;
    end
    return count;
  endfunction

  // After cycle 3 only the nullified eop of a TLP already started may move
  function void check_tx_stop(int port, longint trigger, string name);
    bit open;
    int late;
    open = 0;
    late = 0;
    foreach (tx_beats[port][i]) begin
      trv_tx_beat_t beat;
      beat = tx_beats[port][i];
      if (beat.at > trigger + 3) begin
        late++;
        if (!open || beat.sop || !beat.eop || !beat.nullify || late > 1)
          tb_error($sformatf("%s: beat taken on m_tx at cycle +%0d (sop %0d eop %0d nullify %0d)", name,
                             beat.at - trigger, beat.sop, beat.eop, beat.nullify));
      end
      if (beat.sop) open = 1;
      if (beat.eop) open = 0;
    end
    check_count++;
  endfunction

  // ==========================================================================
  // reset_first_cycle
  // ==========================================================================
  task reset_first_cycle();
    trv_cpu_req first_read;
    trv_cpu_req first_write;
    trv_tlp first_tlp[PORTS];
    string loud[$];
    bit [31:0] value;
    bit error;
    longint running_from;
    longint ar_before[PORTS];
    longint aw_before[PORTS];

    env.bring_up(4'b1111);
    start_monitor();
    for (int p = 0; p < PORTS; p++) ctn.port_traffic_queue(p, 30, 50 + p);
    env.cycles(700);

    // Reset alone, in mid-traffic
    reset_request = 1;
    ctn.forget_everything();
    for (int i = 0; i < 12; i++) begin
      @(posedge env.clock_vif.clk);
      ctn.quiet_in_reset(i, loud);
    end
    foreach (loud[i]) tb_error(loud[i]);
    tb_check(loud.size() == 0, "outputs quiet in reset");

    // First cycle after reset on every interface
    @(posedge env.clock_vif.clk);
    reset_request = 0;
    first_read = trv_cpu_req::make_read(8'h01, (48'd1 << 15), 4);
    first_write = trv_cpu_req::make_write(8'h02, 48'h7000_0000, pattern(3, 8));
    for (int p = 0; p < PORTS; p++) begin
      first_tlp[p] = trv_tlp::mem_write(DMA_BASE + (64'(p) << 24) + 64'hF0_0000, pattern(p, 32),
                                        device_rid(p), 8'h01);
      ar_before[p] = ar_of_port[p];
      aw_before[p] = aw_of_port[p];
    end
    fork
      env.apb.access(0, 16'(REG_VERSION), 0, 4'h0, value, error, 1);
      begin
        #1;
        ctn.drive_now(first_read);
        ctn.drive_now(first_write);
        foreach (env.dll[p]) env.dll[p].present_now(first_tlp[p]);
        foreach (env.mem[m]) begin
          env.mem[m].vif.awready <= 1'b1;
          env.mem[m].vif.wready <= 1'b1;
          env.mem[m].vif.arready <= 1'b1;
        end
      end
    join
    tb_check(value == 32'h0100_0004 && !error,
             $sformatf("VERSION read in the first cycle after reset gives %08x", value));
    env.cycles(100);
    tb_check(first_read.done && first_write.done, "s_axi access in the first cycle after reset lost");
    tb_check(first_read.addr_cycle != 0 && first_write.addr_cycle != 0, "first-cycle address never taken");

    for (int p = 0; p < PORTS; p++) begin
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h0, $sformatf("port %0d LINK_STATUS after reset", p),
                     32'h31);
      tb_check(env.dll[p].vif.link_disable === 1'b1, $sformatf("port %0d link_disable low after reset", p));
    end

    // Offered beats had no effect
    env.bring_up(4'b1111);
    running_from = cycle;
    for (int p = 0; p < PORTS; p++) begin
      tb_check(first_tlp[p].first_cycle != 0 && first_tlp[p].first_cycle < running_from,
               $sformatf("port %0d first-cycle beat still not taken when the port started running", p));
      tb_check(ar_of_port[p] == ar_before[p] && aw_of_port[p] == aw_before[p],
               $sformatf("port %0d beat offered before bring-up reached m_axi", p));
    end
    for (int p = 0; p < PORTS; p++) ctn.port_traffic_queue(p, 8, 80 + p);
    env.drain(40000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function void quiet_memory(int b_latency, int r_latency = 60);
    foreach (env.mem[m]) begin
      env.mem[m].b_latency = b_latency;
      env.mem[m].r_latency = r_latency;
      env.mem[m].jitter = 0;
      env.mem[m].aw_ready_pct = 100;
      env.mem[m].w_ready_pct = 100;
      env.mem[m].ar_ready_pct = 100;
      env.mem[m].b_valid_pct = 100;
      env.mem[m].r_valid_pct = 100;
    end
  endfunction

  static function byte_queue_t pattern(int seed, int count);
    byte_queue_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(pattern_byte(seed, i));
    return bytes;
  endfunction
endclass

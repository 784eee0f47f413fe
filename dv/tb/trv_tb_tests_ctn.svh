// ============================================================================
// trv_tb_tests_ctn.svh : containment, register and reset tests
// ============================================================================

// Set by a test to hold rst_n low in mid-run
bit reset_request;

class trv_tests_ctn;
  trv_env env;

  localparam int STATE_CONTAINED  = 0;
  localparam int STATE_RUNNING    = 1;
  localparam int STATE_CONTAINING = 2;

  localparam int TRIG_FATAL       = 0;
  localparam int TRIG_NONFATAL    = 1;
  localparam int TRIG_CTO         = 2;
  localparam int TRIG_MALFORMED   = 3;
  localparam int TRIG_TXSTALL     = 4;
  localparam int TRIG_LINKDOWN    = 5;

  localparam int EV_MALFORMED     = 0;
  localparam int EV_ERR_NONFATAL  = 9;
  localparam int EV_ERR_FATAL     = 10;
  localparam int EV_CPL_TIMEOUT   = 11;
  localparam int EV_TX_STALL      = 14;
  localparam int EV_CONTAIN       = 16;

  // Transmit and link activity seen at the pins
  longint last_tx_valid[PORTS];
  longint last_tx_cross[PORTS];
  longint disable_rise[PORTS];
  longint link_fall[PORTS];
  bit     monitor_started;

  function new(trv_env env_handle);
    env = env_handle;
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "ctn_linkdown_split_read":  return 60000;
      "ctn_target":               return 200000;
      "ctn_each_trigger":         return 200000;
      "commit_queued_old_window": return 80000;
      "reset_mid_traffic":        return 80000;
      default:                    return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "ctn_linkdown_split_read":  linkdown_split_read();
      "ctn_target":               containment_target();
      "ctn_each_trigger":         each_trigger();
      "commit_queued_old_window": commit_queued_old_window();
      "reset_mid_traffic":        reset_mid_traffic();
      default:                    handled = 0;
    endcase
  endtask

  // ==========================================================================
  // ctn_linkdown_split_read
  // ==========================================================================
  task linkdown_split_read();
    trv_cpu_req req;
    trv_cpu_req late;
    trv_ob_read read;
    bit [47:0] addr;
    longint trigger;
    longint answered;
    bit saw_containing;
    int nullified_before;
    int waited;

    env.bring_up(4'b1111);
    start_monitor();
    env.dll[1].tx_across_down = 1;
    env.sb.auto_respond[1] = 0;
    env.cpu.ready_pct = 100;

    // DMA reads keep completions flowing on the port
    for (int n = 0; n < 16; n++)
      env.ib_send(1, trv_tlp::mem_read(DMA_BASE + (64'd1 << 24) + 64'h10_0000 + 64'(n) * 64'h200, 512,
                                       device_rid(1), env.tag(1)));

    // Split read, three of eight completions delivered
    addr = 48'(mem_window(1)) + 48'h2000;
    req = trv_cpu_req::make_read(8'h05, addr, 512);
    env.cpu_issue(req);
    wait_requests(1, 1);
    if (env.sb.np_seen[1].size() == 0) return;
    read = env.sb.np_seen[1].pop_front();
    read.cpl_count = 8;
    for (int i = 0; i < 3; i++) begin
      byte_queue_t bytes;
      for (int b = 0; b < 64; b++) bytes.push_back(8'(i * 64 + b));
      env.sb.inject(1, trv_tlp::completion(read.sent, device_rid(1), `TRV_CPL_SC, 512 - 64 * i,
                                           7'(addr[6:0] + 7'(64 * i)), bytes));
    end
    waited = 0;
    while (!env.dll[1].rx_idle() && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.dll[1].rx_idle(), "first completions of the split read never left the DLL model");

    // Pull the link inside a transmit TLP
    waited = 0;
    while (!(env.dll[1].tx_in_tlp && env.dll[1].vif.tx_valid) && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.dll[1].tx_in_tlp, "port 1 never transmitted while the read was split");
    nullified_before = env.dll[1].nullified;
    link_fall[1] = 0;
    env.dll[1].pulled = 1;
    owe_error(1);
    while (link_fall[1] == 0) env.cycles(1);
    trigger = link_fall[1];

    // Containment and its single error answer
    wait_contained(1, 2000, saw_containing);
    tb_check(saw_containing, "port 1 never read CONTAINING after link-down");
    tb_check(req.done, "split read not answered after link-down");
    answered = req.resp_cycle - trigger;
    figure("ctn_linkdown.read_answer", real'(answered), "cycles", "(limit 100)");
    tb_check(req.done && answered <= 100,
             $sformatf("split read answered %0d cycles after link-down", answered));
    check_quiet(1, trigger);
    tb_check(!env.dll[1].tx_in_tlp, "port 1 TLP in progress at link-down never ended");
    $display("ctn_linkdown: %0d TLPs nullified at link-down", env.dll[1].nullified - nullified_before);
    check_contained_regs(1, 1 << TRIG_LINKDOWN, 0);

    // Requests while contained are answered at once
    late = trv_cpu_req::make_read(8'h06, addr + 48'h1000, 64);
    env.cpu_issue(late);
    env.cpu_issue(trv_cpu_req::make_write(8'h07, addr + 48'h2000, pattern(5, 64)));
    env.cycles(200);
    tb_check(late.done && late.resp_cycle - late.addr_cycle < 50,
             "read of a contained port not answered at once");

    // Release and traffic
    forget_port(1);
    env.dll[1].pulled = 0;
    release_port(1);
    env.sb.auto_respond[1] = 1;
    port_traffic(1, 12, 1);
    env.drain(30000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // ctn_target
  // ==========================================================================
  task containment_target();
    localparam longint RAMP   = 2500;
    localparam longint WINDOW = 4000;
    localparam int     PAIRS  = 900;
    int mps[PORTS];
    trv_cpu_req reads[$];
    trv_tlp fatal;
    longint took;
    longint trigger;
    longint history[PORTS][$];
    longint history_start;
    longint last_answer;
    real quiet;
    bit saw_containing;
    int waited;
    int beats_owed;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(1, REG_TRIG_EN), 32'(1 << TRIG_FATAL));
    env.commit(4'b0010, took);
    start_monitor();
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
    end

    // Writes and reads streaming on every port, more than the windows use
    for (int n = 0; n < PAIRS; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] base;
        base = DMA_BASE + (64'(p) << 24);
        env.ib_send(p, trv_tlp::mem_write(base + 64'h20_0000 + 64'(n) * 64'h1000 + 64'(n % 8) * 64'h100,
                                          pattern(n + p, 256), device_rid(p), env.tag(p), 3'b010));
        env.ib_send(p, trv_tlp::mem_read(base + 64'h60_0000 + 64'(n) * 64'h200, 512, device_rid(p),
                                         env.tag(p)));
      end
    end
    history_start = cycle;

    // 32 reads held by the device, at most 64 R beats owed, IDs shared
    beats_owed = 0;
    for (int i = 0; i < 32; i++) begin
      trv_cpu_req req;
      int size;
      size = (i % 8 == 0) ? 512 : 4 << (i % 5);
      req = trv_cpu_req::make_read(8'(i % 8), 48'(mem_window(1)) + 48'h4000 + 48'(i) * 48'h1000, size);
      beats_owed += req.beats();
      env.cpu_issue(req);
      reads.push_back(req);
    end
    tb_check(beats_owed <= 64, $sformatf("%0d R beats owed, above the flush budget", beats_owed));

    // Ramp-up and the window before the trigger
    while (cycle - history_start < RAMP + WINDOW) begin
      env.cycles(1);
      for (int p = 0; p < PORTS; p++) history[p].push_back(port_beats(p));
    end
    tb_check(env.sb.np_seen[1].size() == 32,
             $sformatf("port 1 sent %0d of its 32 requests before the trigger", env.sb.np_seen[1].size()));

    // ERR_FATAL next on port 1, cycle 0 is its eop beat taken
    fatal = trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(1));
    fatal.port = 1;
    env.sb.expect_inbound(1, fatal);
    env.dll[1].rx_queue.push_front(fatal);
    waited = 0;
    while (fatal.last_cycle == 0 && waited < 1000) begin
      env.cycles(1);
      waited++;
      for (int p = 0; p < PORTS; p++) history[p].push_back(port_beats(p));
    end
    tb_check(fatal.last_cycle != 0, "ERR_FATAL never left the DLL model");
    trigger = fatal.last_cycle;
    owe_error(1);
    while (cycle < trigger + WINDOW + 1) begin
      env.cycles(1);
      for (int p = 0; p < PORTS; p++) history[p].push_back(port_beats(p));
    end

    // Transmit stop, counted over accepted beats other than a nullified eop
    quiet = (last_tx_cross[1] > trigger) ? real'(last_tx_cross[1] - trigger) : 0.0;
    figure("ctn_target.last_tx_beat_after_trigger", quiet, "cycles", "(target at most 3)");
    tb_check(quiet <= 3.0, $sformatf("port 1 transmitted a beat %0.0f cycles after ERR_FATAL", quiet));
    figure("ctn_target.last_tx_valid_after_trigger",
           (last_tx_valid[1] > trigger) ? real'(last_tx_valid[1] - trigger) : 0.0, "cycles",
           "(no target, the nullified eop included)");

    // Flush of the 32 outstanding reads
    last_answer = 0;
    foreach (reads[i]) begin
      tb_check(reads[i].done, $sformatf("outstanding read %0d never answered", i));
      if (reads[i].done && reads[i].resp_cycle - trigger > last_answer)
        last_answer = reads[i].resp_cycle - trigger;
    end
    figure("ctn_target.reads_answered", real'(last_answer), "cycles", "(target at most 100)");
    tb_check(last_answer <= 100, $sformatf("32 reads answered in %0d cycles", last_answer));

    // Other ports, equal windows before and after the trigger at full load
    for (int p = 0; p < PORTS; p++) begin
      longint at_trigger;
      longint moved_before;
      longint moved_after;
      real loss;
      int index;
      int span;
      if (p == 1) continue;
      index = int'(trigger - history_start) - 1;
      at_trigger = history[p][index];
      span = int'(WINDOW);
      moved_before = at_trigger - history[p][index-span];
      moved_after = history[p][index+span] - at_trigger;
      loss = 100.0 * (1.0 - real'(moved_after) / real'(moved_before));
      $display("ctn_target: port %0d moved %0d beats in the %0d cycles before the trigger and %0d after",
               p, moved_before, WINDOW, moved_after);
      figure($sformatf("ctn_target.loss_p%0d", p), loss, "percent", "(target below 5)");
      tb_check(loss < 5.0, $sformatf("port %0d lost %0.1f %% throughput", p, loss));
      tb_check(env.dll[p].rx_queue.size() > 0,
               $sformatf("port %0d ran out of traffic inside the window after the trigger", p));
    end

    wait_contained(1, 4000, saw_containing);
    check_contained_regs(1, 1 << TRIG_FATAL, 1 << EV_ERR_FATAL);
    forget_port(1);
    env.drain(100000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) if (p != 1) env.check_credits(p);

    release_port(1);
    env.sb.auto_respond[1] = 1;
    port_traffic(1, 8, 2);
    env.drain(30000);
    env.check_credits(1);
  endtask

  // ==========================================================================
  // ctn_each_trigger
  // ==========================================================================
  task each_trigger();
    longint took;
    bit saw_containing;

    env.bring_up(4'b1111);
    start_monitor();
    env.dll[1].tx_across_down = 1;
    env.reg_write(port_reg(1, REG_COMPLETION_TIMEOUT), 32'd600);
    env.reg_write(port_reg(1, REG_STALL_TIMEOUT), 32'd400);
    env.commit(4'b0010, took);

    for (int k = 0; k < 6; k++) begin
      // Enabled: contained, then released
      env.reg_write(port_reg(1, REG_TRIG_EN), (k == TRIG_LINKDOWN) ? 32'd0 : 32'(1 << k));
      env.commit(4'b0010, took);
      env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);
      port_traffic(0, 2, 10 + k);
      fire_trigger(k, 1);
      wait_contained(1, 4000, saw_containing);
      check_contained_regs(1, 6'(1 << k), trigger_event(k));
      forget_port(1);
      restore_link(1);
      release_port(1);
      env.sb.auto_respond[1] = 1;
      port_traffic(1, 6, 20 + k);
      env.drain(30000);
      env.check_credits(1);

      // Disabled: logged, port keeps running
      if (k == TRIG_LINKDOWN) continue;
      env.reg_write(port_reg(1, REG_TRIG_EN), 32'h1F & ~32'(1 << k));
      env.commit(4'b0010, took);
      env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);
      fire_trigger(k, 0);
      expect_logged(1, trigger_event(k), trigger_name(k));
      env.reg_expect(port_reg(1, REG_LINK_STATUS), 32'h11,
                     $sformatf("port 1 LINK_STATUS with %s disabled", trigger_name(k)), 32'h31);
      env.reg_expect(port_reg(1, REG_ERR_STATUS), 32'h0,
                     $sformatf("port 1 CONTAIN with %s disabled", trigger_name(k)), 32'(1 << EV_CONTAIN));
      if (k == TRIG_FATAL || k == TRIG_NONFATAL)
        env.reg_expect(port_reg(1, REG_ERR_SRC_ID), {device_rid(1), 16'h0}, "ERR_SRC_ID.UNCOR",
                       32'hFFFF_0000);
      if (k == TRIG_MALFORMED)
        env.reg_expect(port_reg(1, REG_CNT_MALFORMED), 32'd2, "CNT_MALFORMED");
      restore_link(1);
      env.sb.auto_respond[1] = 1;
      port_traffic(1, 6, 40 + k);
      env.drain(30000);
      env.check_credits(1);
    end
    env.reg_write(port_reg(1, REG_TRIG_EN), 32'h0);
    env.commit(4'b0010, took);
    env.check_host_memory();
  endtask

  static function string trigger_name(int kind);
    case (kind)
      TRIG_FATAL:     return "ERR_FATAL";
      TRIG_NONFATAL:  return "ERR_NONFATAL";
      TRIG_CTO:       return "completion timeout";
      TRIG_MALFORMED: return "malformed TLP";
      TRIG_TXSTALL:   return "transmit stall";
      default:        return "link-down";
    endcase
  endfunction

  // ERR_STATUS bits logged by each trigger, link-down has none of its own
  static function bit [31:0] trigger_event(int kind);
    case (kind)
      TRIG_FATAL:     return 32'(1 << EV_ERR_FATAL);
      TRIG_NONFATAL:  return 32'(1 << EV_ERR_NONFATAL);
      TRIG_CTO:       return 32'(1 << EV_CPL_TIMEOUT);
      TRIG_MALFORMED: return 32'(1 << EV_MALFORMED);
      TRIG_TXSTALL:   return 32'(1 << EV_TX_STALL);
      default:        return 32'h0;
    endcase
  endfunction

  // Start one trigger on port 1
  task fire_trigger(int kind, bit enabled);
    case (kind)
      TRIG_FATAL, TRIG_NONFATAL: begin
        trv_tlp msg;
        msg = trv_tlp::message((kind == TRIG_FATAL) ? `TRV_MSG_ERR_FATAL : `TRV_MSG_ERR_NONFATAL,
                               device_rid(1));
        env.ib_send(1, msg);
        wait_sent(1);
      end
      TRIG_MALFORMED: begin
        env.ib_send(1, trv_tlp::mem_write(DMA_BASE + (64'd1 << 24) + 64'h70_0000, pattern(9, 512),
                                          device_rid(1), env.tag(1)));
        wait_sent(1);
      end
      TRIG_CTO: begin
        trv_cpu_req req;
        trv_ob_read read;
        int waited;
        env.sb.auto_respond[1] = 0;
        req = trv_cpu_req::make_read(8'h09, 48'(mem_window(1)) + 48'h3_0000, 64);
        env.cpu_issue(req);
        wait_requests(1, 1);
        if (env.sb.np_seen[1].size() == 0) return;
        read = env.sb.np_seen[1].pop_front();
        read.req.exp_known = 1;
        read.req.exp_resp = env.model.error_resp(1);
        read.req.note = "completion timeout";
        waited = 0;
        while (!req.done && waited < 4000) begin
          env.cycles(1);
          waited++;
        end
        tb_check(req.done, "read never answered after its completion timeout");
        drop_read(1, read);
        if (!enabled) env.sb.auto_respond[1] = 1;
      end
      TRIG_TXSTALL: begin
        trv_cpu_req req;
        int waited;
        starve_posted(1);
        req = trv_cpu_req::make_write(8'h0A, 48'(mem_window(1)) + 48'h3_1000, pattern(11, 64));
        env.cpu_issue(req);
        waited = 0;
        while (!req.done && waited < 2000) begin
          env.cycles(1);
          waited++;
        end
        tb_check(req.done, "write to a port without posted credits never answered");
        if (enabled) env.cycles(600);
      end
      default: begin
        link_fall[1] = 0;
        env.dll[1].pulled = 1;
      end
    endcase
    if (enabled) owe_error(1);
  endtask

  task expect_logged(int port, bit [31:0] events, string name);
    bit [31:0] status;
    int waited;
    waited = 0;
    do begin
      env.reg_read(port_reg(port, REG_ERR_STATUS), status);
      waited++;
    end while ((status & events) != events && waited < 400);
    tb_check((status & events) == events, $sformatf("port %0d %s with its trigger disabled never logged", port,
                                          name));
  endtask

  // Zero posted credits left at the link partner
  function void starve_posted(int port);
    env.dll[port].starve(CLASS_P);
    env.dll[port].txfc_inf = 6'b111100;
  endfunction

  function void restore_link(int port);
    env.dll[port].pulled = 0;
    env.dll[port].txfc_inf = 6'h3F;
  endfunction

  task wait_sent(int port);
    int waited;
    waited = 0;
    while (!env.dll[port].rx_idle() && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.dll[port].rx_idle(), $sformatf("port %0d receive queue never drained", port));
  endtask

  function void drop_read(int port, trv_ob_read read);
    foreach (env.sb.obr_wait[port][i]) begin
      if (env.sb.obr_wait[port][i] == read) begin
        env.sb.obr_wait[port].delete(i);
        break;
      end
    end
    foreach (env.sb.obr_tag[port][i]) if (env.sb.obr_tag[port][i] == read) env.sb.obr_tag[port][i] = null;
  endfunction

  // ==========================================================================
  // commit_queued_old_window
  // ==========================================================================
  task commit_queued_old_window();
    int mps[PORTS];
    trv_dll_model real_dll[PORTS];
    trv_cpu_req writes[$];
    int routed[$];
    bit [7:0] got[int][bit [63:0]];
    bit [47:0] base;
    longint took;
    longint commit_start;
    longint commit_end;
    int count[PORTS];
    int waited;
    bit moved;

    mps = '{0, 0, 0, 0};
    env.bring_up(4'b1111, mps);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;

    // Ports 1 and 2 are checked here, not by the scoreboard
    for (int p = 1; p <= 2; p++) begin
      real_dll[p] = env.dll[p];
      env.sb.dll[p] = new(env.dll[p].vif, p);
    end

    // Inbound traffic on port 0 meanwhile
    for (int n = 0; n < 40; n++)
      env.ib_send(0, trv_tlp::mem_write(DMA_BASE + 64'h30_0000 + 64'(n) * 64'h1000, pattern(n, 256),
                                        device_rid(0), env.tag(0)));

    // 512-byte writes to the top half of port 1's memory window, four MWr each
    base = 48'(mem_window(1)) + 48'h200_0000;
    for (int n = 0; n < 64; n++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_write(8'h03, base + 48'(n) * 48'h1000, pattern(60 + n, 512));
      req.exp_known = 1;
      req.exp_resp = `TRV_AXI_RESP_OKAY;
      req.note = "write across the commit";
      env.cpu.issue(req);
      writes.push_back(req);
      routed.push_back(-1);
    end
    waited = 0;
    while (!writes[10].done && waited < 4000) begin
      env.cycles(1);
      waited++;
    end

    // Move that half to port 2, committing both ports in one pulse
    env.reg_write(port_reg(1, REG_MEM_LIMIT), 32'(mem_base_mb(1) + 12'h1F));
    env.reg_write(port_reg(2, REG_MEM_BASE), 32'(mem_base_mb(1) + 12'h20));
    commit_start = cycle;
    env.commit(4'b0110, took);
    commit_end = cycle;
    waited = 0;
    while (!writes[$].done && waited < 20000) begin
      env.cycles(16);
      waited += 16;
    end
    env.cycles(200);

    // Sort every MWr by the write it belongs to
    for (int p = 1; p <= 2; p++) begin
      while (real_dll[p].tx_got.size() > 0) begin
        trv_tlp tlp;
        int index;
        tlp = real_dll[p].tx_got.pop_front();
        if (!tlp.is_mwr() || tlp.addr < 64'(base) || tlp.addr >= 64'(base) + 64'h4_0000) begin
          tb_error($sformatf("port %0d sent an unexpected TLP: %s", p, tlp.show()));
          continue;
        end
        index = int'((tlp.addr - 64'(base)) >> 12);
        if (routed[index] >= 0 && routed[index] != p)
          tb_error($sformatf("write %0d split between ports %0d and %0d", index, routed[index], p));
        routed[index] = p;
        for (int i = 0; i < tlp.length_dws() * 4; i++)
          if (tlp.byte_enabled(i)) got[index][tlp.addr+64'(i)] = tlp.data[i];
      end
    end

    // Whole, correct, and one switch from old to new
    moved = 0;
    foreach (writes[n]) begin
      byte_queue_t want;
      want = pattern(60 + n, 512);
      tb_check(writes[n].done, $sformatf("write %0d never answered", n));
      if (routed[n] < 0) begin
        tb_error($sformatf("write %0d sent no TLP", n));
        continue;
      end
      count[routed[n]]++;
      tb_check(got[n].size() == 512, $sformatf("write %0d sent %0d of 512 bytes", n, got[n].size()));
      foreach (want[i]) begin
        bit [63:0] byte_addr;
        byte_addr = 64'(base) + 64'(n) * 64'h1000 + 64'(i);
        if (!got[n].exists(byte_addr) || got[n][byte_addr] != want[i]) begin
          tb_error($sformatf("write %0d byte %h wrong or missing", n, byte_addr));
          break;
        end
      end
      if (routed[n] == 2) moved = 1;
      else if (moved) tb_error($sformatf("write %0d went under the old window after a later one", n));
      if (writes[n].addr_cycle > commit_end)
        tb_check(routed[n] == 2, $sformatf("write %0d accepted after the commit went to port 1", n));
      if (writes[n].done && writes[n].resp_cycle < commit_start)
        tb_check(routed[n] == 1, $sformatf("write %0d answered before the commit went to port 2", n));
    end
    $display("commit_queued_old_window: %0d writes under the old window, %0d under the new",
             count[1], count[2]);
    tb_check(count[1] > 0 && count[2] > 0, "the commit did not land inside the write stream");

    for (int p = 1; p <= 2; p++) env.sb.dll[p] = real_dll[p];
    env.drain(20000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // reset_mid_traffic
  // ==========================================================================
  task reset_mid_traffic();
    bit [31:0] value;
    bit error;
    trv_cpu_req first_read;
    trv_cpu_req first_write;
    string loud[$];

    env.bring_up(4'b1111);
    for (int p = 0; p < PORTS; p++) begin
      port_traffic_queue(p, 40, 70 + p);
    end
    env.cycles(600);

    // APB access phase open when reset arrives
    env.apb.lock.get();
    @(posedge env.clock_vif.clk);
    env.apb.vif.psel <= 1'b1;
    env.apb.vif.penable <= 1'b0;
    env.apb.vif.pwrite <= 1'b0;
    env.apb.vif.paddr <= 16'(REG_BLOCK_ID);
    @(posedge env.clock_vif.clk);
    env.apb.vif.penable <= 1'b1;
    reset_request = 1;
    forget_everything();

    // Every output quiet for each cycle of reset
    for (int i = 0; i < 16; i++) begin
      @(posedge env.clock_vif.clk);
      if (i == 0) env.apb.drive_idle();
      quiet_in_reset(i, loud);
    end
    foreach (loud[i]) tb_error(loud[i]);
    tb_check(loud.size() == 0, "outputs quiet in reset");

    // First cycle after reset on APB and s_axi
    env.apb.lock.put();
    @(posedge env.clock_vif.clk);
    reset_request = 0;
    first_read = trv_cpu_req::make_read(8'h01, (48'd1 << 15), 4);
    first_write = trv_cpu_req::make_write(8'h02, (48'd2 << 15) + 48'h3C, pattern(3, 1));
    env.model.shadow[2].int_line = pattern_byte(3, 0);
    fork
      env.apb.access(0, 16'(REG_BLOCK_ID), 0, 4'h0, value, error, 1);
      begin
        #1;
        drive_now(first_read);
        drive_now(first_write);
      end
    join
    tb_check(value == 32'h5452_5643 && !error,
             $sformatf("BLOCK_ID read in the first cycle after reset gives %08x", value));
    env.cycles(100);
    tb_check(first_read.done && first_write.done, "s_axi access in the first cycle after reset lost");
    tb_check(first_read.addr_cycle != 0 && first_write.addr_cycle != 0, "first-cycle address never taken");

    // Reset state, then bring-up and traffic
    for (int p = 0; p < PORTS; p++) begin
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h0, $sformatf("port %0d LINK_STATUS after reset", p),
                     32'h31);
      env.reg_expect(port_reg(p, REG_LINK_CTRL), 32'h0, $sformatf("port %0d LINK_CTRL after reset", p));
      env.reg_expect(port_reg(p, REG_ERR_STATUS), 32'h0, $sformatf("port %0d ERR_STATUS after reset", p));
      env.reg_expect(port_reg(p, REG_MEM_BASE), 32'hFFF, $sformatf("port %0d MEM_BASE after reset", p));
      tb_check(env.dll[p].vif.link_disable === 1'b1, $sformatf("port %0d link_disable low after reset", p));
    end
    env.reg_expect(REG_ECAM_BASE, 32'h0, "ECAM_BASE after reset");
    env.cpu_issue(trv_cpu_req::make_read(8'h03, (48'd2 << 15) + 48'h3C, 4));
    env.drain(4000);

    env.bring_up(4'b1111);
    for (int p = 0; p < PORTS; p++) port_traffic_queue(p, 10, 90 + p);
    env.drain(40000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Sample the outputs of the cycle just ended, rst_n low in all of it
  function void quiet_in_reset(int index, ref string loud[$]);
    string when;
    when = $sformatf("reset cycle %0d:", index);
    foreach (env.dll[p]) begin
      if (env.dll[p].vif.rx_ready !== 1'b0) loud.push_back($sformatf("%s port %0d s_rx_ready", when, p));
      if (env.dll[p].vif.tx_valid !== 1'b0) loud.push_back($sformatf("%s port %0d m_tx_valid", when, p));
      if (env.dll[p].vif.rxfc_ph_inc !== 0 || env.dll[p].vif.rxfc_pd_inc !== 0 ||
          env.dll[p].vif.rxfc_nph_inc !== 0 || env.dll[p].vif.rxfc_npd_inc !== 0)
        loud.push_back($sformatf("%s port %0d credit increment", when, p));
      if (env.dll[p].vif.link_disable !== 1'b1)
        loud.push_back($sformatf("%s port %0d link_disable low", when, p));
      if (env.dll[p].vif.irq_err !== 1'b0 || env.dll[p].vif.irq_intx !== 4'h0)
        loud.push_back($sformatf("%s port %0d interrupt", when, p));
    end
    foreach (env.mem[m]) begin
      if (env.mem[m].vif.awvalid !== 1'b0 || env.mem[m].vif.wvalid !== 1'b0 ||
          env.mem[m].vif.arvalid !== 1'b0)
        loud.push_back($sformatf("%s m_axi%0d valid", when, m));
      if (env.mem[m].vif.bready !== 1'b0 || env.mem[m].vif.rready !== 1'b0)
        loud.push_back($sformatf("%s m_axi%0d ready", when, m));
    end
    if (env.cpu.vif.awready !== 1'b0 || env.cpu.vif.wready !== 1'b0 || env.cpu.vif.arready !== 1'b0)
      loud.push_back($sformatf("%s s_axi ready", when));
    if (env.cpu.vif.bvalid !== 1'b0 || env.cpu.vif.rvalid !== 1'b0)
      loud.push_back($sformatf("%s s_axi valid", when));
    if (env.apb.vif.pready !== 1'b0) loud.push_back($sformatf("%s s_apb_pready", when));
  endfunction

  // Start an s_axi request in the current cycle, bypassing the driver's delay
  function void drive_now(trv_cpu_req req);
    virtual trv_cpu_if vif;
    vif = env.cpu.vif;
    env.sb.cpu_request(req);
    env.cpu.issue(req);
    if (req.write) begin
      env.cpu.aw_on = 1;
      env.cpu.w_on = 1;
      env.cpu.w_beat = 0;
      vif.awid <= req.id;
      vif.awaddr <= req.addr;
      vif.awlen <= req.len;
      vif.awsize <= req.size;
      vif.awburst <= req.burst;
      vif.awlock <= 1'b0;
      vif.awcache <= 4'b0011;
      vif.awprot <= 3'b000;
      vif.awvalid <= 1'b1;
      vif.wdata <= req.wdata[0];
      vif.wstrb <= req.wstrb[0];
      vif.wlast <= (req.beats() == 1);
      vif.wvalid <= 1'b1;
    end else begin
      env.cpu.ar_on = 1;
      vif.arid <= req.id;
      vif.araddr <= req.addr;
      vif.arlen <= req.len;
      vif.arsize <= req.size;
      vif.arburst <= req.burst;
      vif.arlock <= 1'b0;
      vif.arcache <= 4'b0011;
      vif.arprot <= 3'b000;
      vif.arvalid <= 1'b1;
    end
  endfunction

  // Models start again from nothing, as the block does
  function void forget_everything();
    env.model = new();
    env.sb = new(env.model);
    foreach (env.dll[p]) begin
      env.sb.dll[p] = env.dll[p];
      env.dll[p].rx_queue.delete();
      env.dll[p].rx_sent.delete();
      env.dll[p].tx_got.delete();
      env.dll[p].tx_dws.delete();
      env.dll[p].tx_in_tlp = 0;
      env.dll[p].return_due.delete();
      env.dll[p].return_class.delete();
      env.dll[p].return_data.delete();
      env.next_tag[p] = 0;
    end
    foreach (env.mem[m]) begin
      env.sb.mem[m] = env.mem[m];
      env.mem[m].aw_queue.delete();
      env.mem[m].aw_cycles.delete();
      env.mem[m].w_data.delete();
      env.mem[m].w_strb.delete();
      env.mem[m].w_last.delete();
      env.mem[m].w_cycles.delete();
      foreach (env.mem[m].b_pending[id]) env.mem[m].b_pending[id].delete();
      foreach (env.mem[m].r_pending[id]) env.mem[m].r_pending[id].delete();
      env.mem[m].writes_out = 0;
      env.mem[m].reads_out = 0;
      env.mem[m].write_log.delete();
      env.mem[m].read_log.delete();
    end
    env.sb.cpu = env.cpu;
    env.cpu.aw_queue.delete();
    env.cpu.w_queue.delete();
    env.cpu.ar_queue.delete();
    env.cpu.b_wait.delete();
    env.cpu.r_wait.delete();
    env.cpu.done_queue.delete();
    env.cpu.outstanding = 0;
    env.cpu.w_beat = 0;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task start_monitor();
    if (monitor_started) return;
    monitor_started = 1;
    fork
      monitor();
    join_none
  endtask

  task monitor();
    bit was_up[PORTS];
    bit was_disabled[PORTS];
    forever begin
      @(posedge env.clock_vif.clk);
      foreach (env.dll[p]) begin
        if (env.dll[p].vif.tx_valid === 1'b1) last_tx_valid[p] = cycle;
        if (env.dll[p].vif.tx_valid === 1'b1 && env.dll[p].vif.tx_ready === 1'b1 &&
            (env.dll[p].vif.tx_sop === 1'b1 || !(env.dll[p].vif.tx_eop && env.dll[p].vif.tx_nullify)))
          last_tx_cross[p] = cycle;
        if (was_up[p] && env.dll[p].vif.link_up !== 1'b1 && link_fall[p] == 0) link_fall[p] = cycle;
        was_up[p] = env.dll[p].vif.link_up === 1'b1;
        if (!was_disabled[p] && env.dll[p].vif.link_disable === 1'b1) disable_rise[p] = cycle;
        was_disabled[p] = env.dll[p].vif.link_disable === 1'b1;
      end
    end
  endtask

  function longint port_beats(int port);
    return env.dll[port].rx_beats_total + env.dll[port].tx_beats_total;
  endfunction

  task wait_requests(int port, int count);
    int waited;
    waited = 0;
    while (env.sb.np_seen[port].size() < count && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.sb.np_seen[port].size() >= count,
             $sformatf("port %0d sent %0d of %0d requests", port, env.sb.np_seen[port].size(), count));
  endtask

  task port_status(int port, output int state, output bit [5:0] cause);
    bit [31:0] value;
    env.reg_read(port_reg(port, REG_LINK_STATUS), value);
    state = int'(value[5:4]);
    cause = value[13:8];
  endtask

  task wait_contained(int port, int limit, output bit saw_containing);
    int state;
    bit [5:0] cause;
    longint start_cycle;
    start_cycle = cycle;
    saw_containing = 0;
    do begin
      port_status(port, state, cause);
      if (state == STATE_CONTAINING) saw_containing = 1;
    end while (state != STATE_CONTAINED && cycle - start_cycle < longint'(limit));
    tb_check(state == STATE_CONTAINED, $sformatf("port %0d state %0d, never CONTAINED", port, state));
  endtask

  task check_contained_regs(int port, bit [5:0] cause, bit [31:0] events);
    bit [31:0] status;
    env.reg_expect(port_reg(port, REG_LINK_STATUS), 32'(cause) << 8,
                   $sformatf("port %0d LINK_STATUS contained", port), 32'h3F30);
    env.reg_expect(port_reg(port, REG_LINK_CTRL), 32'h0, $sformatf("port %0d LINK_CTRL contained", port));
    env.reg_read(port_reg(port, REG_ERR_STATUS), status);
    tb_check(status[EV_CONTAIN] && (status & events) == events,
             $sformatf("port %0d ERR_STATUS %05x, expected CONTAIN and %05x", port, status, events));
    tb_check(env.dll[port].vif.link_disable === 1'b1, $sformatf("port %0d link_disable low", port));
  endtask

  function void check_quiet(int port, longint trigger);
    tb_check(last_tx_valid[port] < trigger + 3,
             $sformatf("port %0d m_tx_valid high %0d cycles after the trigger", port,
                       last_tx_valid[port] - trigger));
  endfunction

  // Everything owed by the port is now owed as an error answer
  function void owe_error(int port);
    env.model.running[port] = 0;
    for (int i = env.sb.resp_queue.size() - 1; i >= 0; i--) begin
      if (env.sb.resp_queue[i].port == port) begin
        env.sb.resp_queue.delete(i);
        env.sb.resp_due.delete(i);
      end
    end
    env.dll[port].rx_queue.delete();
    foreach (env.sb.obr_wait[port][i]) begin
      trv_cpu_req req;
      req = env.sb.obr_wait[port][i].req;
      if (req.done) continue;
      req.exp_known = 1;
      req.last_cpl = null;
      req.note = "answered by containment";
      if (env.sb.obr_wait[port][i].kind == DEC_MEM) begin
        req.exp_resp = env.model.error_resp(port);
        req.exp_all_ones = env.model.active[port].err_mode;
      end else begin
        req.exp_resp = `TRV_AXI_RESP_OKAY;
        req.exp_all_ones = !req.write;
      end
    end
  endfunction

  // Once contained, inbound work of the port that never happened is dropped
  function void forget_port(int port);
    env.sb.rd_wait[port].delete();
    env.sb.peer_wait[port].delete();
    env.sb.obw_wait[port].delete();
    env.sb.obr_wait[port].delete();
    env.sb.np_seen[port].delete();
    foreach (env.sb.obr_tag[port][i]) env.sb.obr_tag[port][i] = null;
    for (int m = 0; m < MASTERS; m++) begin
      foreach (env.sb.wr_wait[m][port][i]) begin
        trv_ib_write write;
        write = env.sb.wr_wait[m][port][i];
        write.route = ROUTE_DROP;
        for (int b = 0; b < write.tlp.length_dws() * 4; b++)
          if (write.tlp.byte_enabled(b)) env.model.host.delete(write.tlp.addr + 64'(b));
      end
      env.sb.wr_wait[m][port].delete();
    end
    for (int pin = 0; pin < 4; pin++) begin
      env.sb.intx_wait[port][pin].delete();
      env.sb.intx_level[port][pin] = 0;
    end
  endfunction

  task release_port(int port);
    longint took;
    env.reg_write(port_reg(port, REG_LINK_CTRL), 32'd1);
    env.wait_link(port, 1);
    env.cycles(4);
    env.commit(4'(1 << port), took);
    env.reg_expect(port_reg(port, REG_LINK_STATUS), 32'h11,
                   $sformatf("port %0d LINK_STATUS after release", port), 32'h31);
  endtask

  // Inbound and s_axi traffic on one port, queued without waiting
  function void port_traffic_queue(int port, int count, int seed);
    for (int n = 0; n < count; n++) begin
      bit [63:0] addr;
      bit [47:0] window;
      addr = DMA_BASE + (64'(port) << 24) + 64'h90_0000 + 64'(seed % 24) * 64'h4_0000 +
          64'(n) * 64'h1000;
      env.ib_send(port, trv_tlp::mem_write(addr + 64'h10, pattern(seed + n, 200), device_rid(port),
                                           env.tag(port)));
      env.ib_send(port, trv_tlp::mem_read(addr + 64'h40, 100, device_rid(port), env.tag(port)));
      window = 48'(mem_window(port)) + 48'h100_0000 + 48'(seed) * 48'h2_0000 + 48'(n) * 48'h1000;
      env.cpu_issue(trv_cpu_req::make_write(8'(n % 4), window + 48'h20, pattern(seed * 3 + n, 96)));
      env.cpu_issue(trv_cpu_req::make_read(8'(4 + n % 4), window + 48'h800, 4 + 60 * (n % 3)));
    end
  endfunction

  task port_traffic(int port, int count, int seed);
    port_traffic_queue(port, count, seed);
    env.drain(30000);
  endtask

  static function byte_queue_t pattern(int seed, int count);
    byte_queue_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(pattern_byte(seed, i));
    return bytes;
  endfunction
endclass

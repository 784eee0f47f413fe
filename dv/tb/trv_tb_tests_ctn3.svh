// ============================================================================
// trv_tb_tests_ctn3.svh : link enabled again before a late link-down
// ============================================================================

class trv_tests_ctn3;
  trv_env       env;
  trv_tests_cr  cr;
  trv_tests_ctn ctn;

  localparam int VICTIM       = 2;
  localparam int DOWN_DELAY   = 200;
  localparam int WINDOW_PH    = 4;
  localparam int WINDOW_PD    = 160;
  localparam int WINDOW_NPH   = 4;
  localparam int WINDOW_NPD   = 16;
  localparam int CUT_WRITES   = 6;
  localparam int PROBES       = 8;
  localparam int RATE_SPAN    = 1000;
  localparam int HISTORY      = 8192;
  localparam int RETURN_DELAY = 60;

  // Transmit credit returns held back while the window is counted
  localparam int RETURN_HELD  = 1000000;

  // Link of the victim at the pins
  longint link_falls[$];
  longint link_rises[$];
  longint disable_rises[$];
  longint beats_seen[PORTS][HISTORY];

  // s_axi traffic
  bit         axi_on;
  bit         axi_port_on[PORTS];
  trv_cpu_req axi_open[PORTS][$];
  int         axi_sent[PORTS];

  function new(trv_env env_handle);
    env = env_handle;
    cr = new(env_handle);
    ctn = cr.ctn;
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "ctn_reenable_link_late": return 200000;
      default:                  return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_ctn3 tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "ctn_reenable_link_late": reenable_link_late();
      default:                  handled = 0;
    endcase
  endtask

  // ==========================================================================
  // Monitors and traffic
  // ==========================================================================
  task link_monitor();
    bit was_up;
    bit was_disabled;
    forever begin
      @(posedge env.clock_vif.clk);
      if (env.dll[VICTIM].vif.link_up === 1'b1 && !was_up) link_rises.push_back(cycle);
      if (env.dll[VICTIM].vif.link_up !== 1'b1 && was_up) link_falls.push_back(cycle);
      if (env.dll[VICTIM].vif.link_disable === 1'b1 && !was_disabled) disable_rises.push_back(cycle);
      was_up = env.dll[VICTIM].vif.link_up === 1'b1;
      was_disabled = env.dll[VICTIM].vif.link_disable === 1'b1;
      for (int p = 0; p < PORTS; p++) beats_seen[p][cycle%HISTORY] = ctn.port_beats(p);
    end
  endtask

  function longint beats_at(int port, longint at);
    return beats_seen[port][at%HISTORY];
  endfunction

  // Reads and writes on s_axi toward every port that is on, up to four of
  // each port open at a time, reads clear of the writes
  task axi_feed();
    while (axi_on) begin
      for (int p = 0; p < PORTS; p++) begin
        trv_cpu_req req;
        bit [47:0] window;
        int n;
        for (int i = axi_open[p].size() - 1; i >= 0; i--) if (axi_open[p][i].done) axi_open[p].delete(i);
        if (!axi_port_on[p] || axi_open[p].size() >= 4) continue;
        n = axi_sent[p]++;
        window = 48'(mem_window(p));
        if (n % 2 == 0)
          req = trv_cpu_req::make_write(8'(8 * p + n % 8), window + 48'h200_0000 + 48'(n % 256) * 48'h1000 +
                                        48'h20, trv_tests_ctn::pattern(n + p, rand_range(64, 256)));
        else
          req = trv_cpu_req::make_read(8'(8 * p + n % 8), window + 48'h280_0000 + 48'(n % 256) * 48'h1000 +
                                       48'h40, rand_range(4, 256));
        env.cpu_issue(req);
        axi_open[p].push_back(req);
      end
      env.cycles(16);
    end
  endtask

  task wait_axi_done(int port, int limit);
    int waited;
    bit open;
    waited = 0;
    do begin
      open = 0;
      foreach (axi_open[port][i]) open |= !axi_open[port][i].done;
      if (open) env.cycles(4);
      waited += 4;
    end while (open && waited < limit);
    tb_check(!open, $sformatf("port %0d s_axi requests not answered within %0d cycles", port, limit));
  endtask

  // Nothing of the victim left on its receive stream or owed by memory
  task wait_port_quiet(int port, int limit);
    int waited;
    int left;
    waited = 0;
    do begin
      left = env.sb.rd_wait[port].size();
      for (int m = 0; m < MASTERS; m++) left += env.sb.wr_wait[m][port].size();
      if (!env.dll[port].rx_idle()) left++;
      if (left > 0) env.cycles(8);
      waited += 8;
    end while (left > 0 && waited < limit);
    tb_check(left == 0, $sformatf("port %0d still had %0d inbound items after %0d cycles", port, left, limit));
  endtask

  // Headers of one class taken by the link partner since a given count
  function int headers_sent(int port, int tlp_class, longint from);
    return int'(env.dll[port].tx_hdr_used[tlp_class] - from);
  endfunction

  task wait_headers(int port, int tlp_class, longint from, int count, int limit);
    int waited;
    waited = 0;
    while (headers_sent(port, tlp_class, from) < count && waited < limit) begin
      env.cycles(1);
      waited++;
    end
  endtask

  // Returns held back so far arrive now
  function void release_returns(int port);
    foreach (env.dll[port].return_due[i]) env.dll[port].return_due[i] = cycle + 1;
    env.dll[port].credit_return_delay = RETURN_DELAY;
  endfunction

  // ==========================================================================
  // ctn_reenable_link_late
  // ==========================================================================
  // The DLL of port 2 keeps its link up for 200 cycles after link_disable
  // rises. A malformed TLP contains the port while an MWr toward it is cut
  // with its credits consumed. Software sets LINK_CTRL.EN again and commits
  // as soon as the port reads CONTAINED. Ports 0, 1 and 3 stream throughout.
  task reenable_link_late();
    int mps[PORTS];
    longint took;
    longint trigger;
    longint contained_cycle;
    longint enable_cycle;
    longint up_cycle;
    longint commit_cycle;
    longint fall;
    longint rise;
    trv_cpu_req cut_writes[$];
    trv_cpu_req probes[$];
    trv_tlp malformed;
    bit [31:0] value;
    bit [31:0] status;
    int state;
    int polls;
    int up_at_contained;
    int nullified_before;
    longint used_before;
    int sent;
    int waited;

    // Victim link partner with small finite windows, given again at link-up
    env.dll[VICTIM].set_finite_credits(WINDOW_PH, WINDOW_PD, WINDOW_NPH, WINDOW_NPD);
    env.dll[VICTIM].advertise_at_link_up();
    env.dll[VICTIM].down_delay = DOWN_DELAY;
    env.dll[VICTIM].tx_across_down = 1;
    cr.start_monitor();
    fork
      link_monitor();
    join_none

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(VICTIM, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_MALFORMED));
    env.commit(4'(1 << VICTIM), took);
    env.reg_write(port_reg(VICTIM, REG_ERR_STATUS), 32'h1_FFFF);

    // Traffic on all four ports
    for (int p = 0; p < PORTS; p++) begin
      cr.start_feed(p);
      axi_port_on[p] = 1;
    end
    axi_on = 1;
    fork
      axi_feed();
    join_none
    env.cycles(4000);

    // Victim quiet but for writes of 512 bytes toward it
    cr.feed_on[VICTIM] = 0;
    axi_port_on[VICTIM] = 0;
    wait_axi_done(VICTIM, 4000);
    wait_port_quiet(VICTIM, 8000);
    env.cycles(2 * RETURN_DELAY);
    nullified_before = env.dll[VICTIM].nullified;
    for (int i = 0; i < CUT_WRITES; i++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_write(8'(8'h40 + i), 48'(mem_window(VICTIM)) + 48'h300_0000 + 48'(i) * 48'h1000,
                                    trv_tests_ctn::pattern(60 + i, 512));
      env.cpu_issue(req);
      cut_writes.push_back(req);
    end

    // Link partner stops taking beats inside the first MWr
    waited = 0;
    while (!env.dll[VICTIM].tx_in_tlp && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    env.dll[VICTIM].tx_hold = 1;
    waited = 0;
    while (cut_writes[CUT_WRITES-1].done == 0 && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    foreach (cut_writes[i])
      tb_check(cut_writes[i].done, $sformatf("write %0d toward port %0d never answered before the trigger", i,
                                             VICTIM));
    tb_check(env.dll[VICTIM].tx_in_tlp && env.dll[VICTIM].vif.tx_valid === 1'b1 &&
             env.dll[VICTIM].tx_dws.size() > 0 && env.dll[VICTIM].tx_dws[0][30] &&
             env.dll[VICTIM].tx_dws[0][28:24] == 5'd0,
             $sformatf("port %0d holds no MWr in progress at the trigger", VICTIM));
    $display("ctn_reenable_link_late: MWr held after %0d of its DWs, %0d posted headers used since link-up",
             env.dll[VICTIM].tx_dws.size(), env.dll[VICTIM].tx_hdr_used[CLASS_P]);

    // Malformed TLP, cycle 0 is its eop beat taken
    malformed = trv_tlp::mem_write(DMA_BASE + (64'(VICTIM) << 24) + 64'hF0_0FC0, trv_tests_ctn::pattern(5, 128),
                                   device_rid(VICTIM), env.tag(VICTIM));
    malformed.port = VICTIM;
    env.sb.expect_inbound(VICTIM, malformed);
    env.dll[VICTIM].rx_queue.push_front(malformed);
    waited = 0;
    while (malformed.last_cycle == 0 && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(malformed.last_cycle != 0, "malformed TLP never left the DLL model");
    if (malformed.last_cycle == 0) return;
    trigger = malformed.last_cycle;
    ctn.owe_error(VICTIM);
    waited = 0;
    while (env.dll[VICTIM].tx_in_tlp && waited < 200) begin
      env.cycles(1);
      waited++;
    end
    figure("ctn_reenable_link_late.cut_tlps", real'(env.dll[VICTIM].nullified - nullified_before), "TLPs",
           "(the held MWr, nullified)");
    tb_check(env.dll[VICTIM].nullified - nullified_before == 1 && !env.dll[VICTIM].tx_in_tlp,
             $sformatf("port %0d ended %0d TLPs nullified after the trigger, expected the held MWr", VICTIM,
                       env.dll[VICTIM].nullified - nullified_before));

    // Software polls the state and enables the link at once on CONTAINED
    polls = 0;
    up_at_contained = 0;
    do begin
      env.reg_read(port_reg(VICTIM, REG_LINK_STATUS), value);
      state = int'(value[5:4]);
      polls++;
      if (state == trv_tests_ctn::STATE_CONTAINED && (value[0] || env.dll[VICTIM].link_up)) up_at_contained++;
    end while (state != trv_tests_ctn::STATE_CONTAINED && cycle - trigger < 8000);
    contained_cycle = cycle;
    tb_check(state == trv_tests_ctn::STATE_CONTAINED,
             $sformatf("port %0d state %0d, never CONTAINED", VICTIM, state));
    env.dll[VICTIM].tx_hold = 0;
    env.reg_write(port_reg(VICTIM, REG_LINK_CTRL), 32'd1);
    enable_cycle = cycle;
    ctn.forget_port(VICTIM);
    figure("ctn_reenable_link_late.contained_with_link_up", real'(up_at_contained), "reads",
           "(0, CONTAINED only once link_up is low)");
    tb_check(value[0] == 1'b0, $sformatf("port %0d LINK_STATUS %08x reads CONTAINED with UP set", VICTIM, value));
    tb_check(up_at_contained == 0,
             $sformatf("port %0d read CONTAINED while the link_up of its DLL was high", VICTIM));
    tb_check(value[13:8] == 6'(1 << trv_tests_ctn::TRIG_MALFORMED),
             $sformatf("port %0d CAUSE %02x, expected the malformed TLP", VICTIM, value[13:8]));

    // Bring-up, link_up polled by software, then the commit
    waited = 0;
    do begin
      env.reg_read(port_reg(VICTIM, REG_LINK_STATUS), value);
      waited++;
    end while (!value[0] && waited < 1000);
    up_cycle = cycle;
    tb_check(value[0], $sformatf("port %0d link_up never read high after LINK_CTRL.EN", VICTIM));
    commit_cycle = cycle;
    env.commit(4'(1 << VICTIM), took);
    env.reg_expect(port_reg(VICTIM, REG_LINK_STATUS), 32'h11,
                   $sformatf("port %0d LINK_STATUS after the commit", VICTIM), 32'h31);
    env.reg_read(port_reg(VICTIM, REG_ERR_STATUS), status);
    tb_check(status[trv_tests_ctn::EV_CONTAIN] && status[trv_tests_ctn::EV_MALFORMED],
             $sformatf("port %0d ERR_STATUS %05x, expected MALFORMED and CONTAIN", VICTIM, status));

    // Link went down and up again between the trigger and the commit
    fall = 0;
    rise = 0;
    foreach (link_falls[i]) if (fall == 0 && link_falls[i] > trigger) fall = link_falls[i];
    foreach (link_rises[i]) if (rise == 0 && fall != 0 && link_rises[i] > fall) rise = link_rises[i];
    $display("ctn_reenable_link_late: trigger %0d, link_disable up %0d, link down %0d, CONTAINED read by %0d after %0d polls, EN %0d, link up %0d, UP read by %0d, commit %0d",
             trigger, (disable_rises.size() > 0) ? disable_rises[$] : 0, fall, contained_cycle, polls, enable_cycle,
             rise, up_cycle, commit_cycle);
    tb_check(fall != 0, $sformatf("port %0d link_up never fell after the trigger", VICTIM));
    tb_check(rise != 0 && rise < commit_cycle,
             $sformatf("port %0d link_up did not rise again before the commit at %0d", VICTIM, commit_cycle));
    tb_check(fall == 0 || fall < contained_cycle,
             $sformatf("port %0d read CONTAINED by %0d, before its link fell at %0d", VICTIM, contained_cycle, fall));
    if (fall != 0 && disable_rises.size() > 0) begin
      figure("ctn_reenable_link_late.link_down_after_disable", real'(fall - disable_rises[$]), "cycles",
             $sformatf("(DLL holds the link %0d)", DOWN_DELAY));
      tb_check(fall - disable_rises[$] > DOWN_DELAY,
               $sformatf("port %0d link fell %0d cycles after link_disable rose, the DLL holds it %0d", VICTIM,
                         fall - disable_rises[$], DOWN_DELAY));
    end
    if (fall != 0)
      figure("ctn_reenable_link_late.contained_after_link_down", real'(contained_cycle - fall), "cycles",
             "(CONTAINED read)");
    if (rise != 0) figure("ctn_reenable_link_late.link_up_before_commit", real'(commit_cycle - rise), "cycles", "");

    // Other ports, equal spans before and after the trigger
    while (cycle < trigger + RATE_SPAN + 1) env.cycles(1);
    for (int p = 0; p < PORTS; p++) begin
      longint moved_before;
      longint moved_after;
      if (p == VICTIM) continue;
      moved_before = beats_at(p, trigger) - beats_at(p, trigger - RATE_SPAN);
      moved_after = beats_at(p, trigger + RATE_SPAN) - beats_at(p, trigger);
      figure($sformatf("ctn_reenable_link_late.beats_p%0d", p), real'(moved_after), "beats",
             $sformatf("(%0d in the %0d cycles before the trigger)", moved_before, RATE_SPAN));
      tb_check(moved_after > 0, $sformatf("port %0d moved no beat in the %0d cycles after the trigger", p, RATE_SPAN));
    end

    // Posted window, all returns held
    env.dll[VICTIM].credit_return_delay = RETURN_HELD;
    used_before = env.dll[VICTIM].tx_hdr_used[CLASS_P];
    for (int i = 0; i < PROBES; i++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_write(8'(8'h48 + i), 48'(mem_window(VICTIM)) + 48'h380_0000 + 48'(i) * 48'h1000,
                                    trv_tests_ctn::pattern(80 + i, 64));
      env.cpu_issue(req);
      probes.push_back(req);
    end
    env.cycles(1500);
    sent = headers_sent(VICTIM, CLASS_P, used_before);
    figure("ctn_reenable_link_late.posted_window", real'(sent), "TLPs",
           $sformatf("(advertised %0d)", WINDOW_PH));
    tb_check(sent == WINDOW_PH, $sformatf("port %0d sent %0d MWr on a posted window of %0d after the recovery",
                                          VICTIM, sent, WINDOW_PH));
    release_returns(VICTIM);
    foreach (probes[i]) wait_done(probes[i], 4000);
    wait_headers(VICTIM, CLASS_P, used_before, PROBES, 4000);
    tb_check(headers_sent(VICTIM, CLASS_P, used_before) == PROBES,
             $sformatf("port %0d sent %0d of %0d MWr once the credits returned", VICTIM,
                       headers_sent(VICTIM, CLASS_P, used_before), PROBES));

    // Non-posted window, all returns held
    env.cycles(2 * RETURN_DELAY);
    probes.delete();
    env.dll[VICTIM].credit_return_delay = RETURN_HELD;
    used_before = env.dll[VICTIM].tx_hdr_used[CLASS_NP];
    for (int i = 0; i < PROBES; i++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_read(8'(8'h50 + i), 48'(mem_window(VICTIM)) + 48'h390_0000 + 48'(i) * 48'h1000, 64);
      env.cpu_issue(req);
      probes.push_back(req);
    end
    env.cycles(1500);
    sent = headers_sent(VICTIM, CLASS_NP, used_before);
    figure("ctn_reenable_link_late.non_posted_window", real'(sent), "TLPs",
           $sformatf("(advertised %0d)", WINDOW_NPH));
    tb_check(sent == WINDOW_NPH, $sformatf("port %0d sent %0d MRd on a non-posted window of %0d after the recovery",
                                           VICTIM, sent, WINDOW_NPH));
    release_returns(VICTIM);
    foreach (probes[i]) wait_done(probes[i], 4000);
    tb_check(headers_sent(VICTIM, CLASS_NP, used_before) == PROBES,
             $sformatf("port %0d sent %0d of %0d MRd once the credits returned", VICTIM,
                       headers_sent(VICTIM, CLASS_NP, used_before), PROBES));

    // Traffic on the victim again, then everything drains
    cr.start_feed(VICTIM);
    axi_port_on[VICTIM] = 1;
    env.cycles(4000);
    for (int p = 0; p < PORTS; p++) cr.feed_on[p] = 0;
    axi_on = 0;
    env.drain(60000);
    env.cycles(2 * RETURN_DELAY);
    for (int p = 0; p < PORTS; p++) begin
      cr.check_pins(p, "at the end", (p == VICTIM) ? "ctn_reenable_link_late.end" : "");
      env.check_credits(p);
    end
    env.check_host_memory();
    $display("ctn_reenable_link_late: %0d writes, %0d reads, %0d completions, %0d outbound TLPs, %0d s_axi responses checked",
             env.sb.writes_checked, env.sb.reads_checked, env.sb.cpls_checked, env.sb.ob_tlps_checked,
             env.sb.cpu_checked);
  endtask

  task wait_done(trv_cpu_req req, int limit);
    int waited;
    waited = 0;
    while (!req.done && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    tb_check(req.done, $sformatf("%s at %h never answered", req.kind(), req.addr));
  endtask
endclass

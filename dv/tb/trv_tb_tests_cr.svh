// ============================================================================
// trv_tb_tests_cr.svh : receive credits of discarded TLPs
// ============================================================================

class trv_tests_cr;
  trv_env       env;
  trv_tests_ctn ctn;

  localparam int TRIG_FATAL    = 0;
  localparam int EV_P2P_DROP   = 5;
  localparam int FEED_DEPTH    = 6;
  localparam int SETTLE        = 2000;

  // Credits seen at the pins since the last rise of link_up
  longint consumed[PORTS][4];
  longint returned[PORTS][4];
  longint up_cycles[PORTS];
  bit     advertised_seen[PORTS][4];
  bit     over_flagged[PORTS][4];
  longint sop_cycles[PORTS][$];
  longint link_fall[PORTS];
  bit     monitor_started;

  // Background traffic of one port, and its peer writes per phase of the
  // target as the reference model routes them
  bit     feed_on[PORTS];
  int     feed_sent[PORTS];
  int     peer_target;
  int     phase;
  int     peer_copied[4];
  int     peer_dropped[4];

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env_handle);
    peer_target = -1;
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "r12_peer_write_contained":  return 150000;
      "r12_message_before_commit": return 120000;
      default:                     return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_cr tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "r12_peer_write_contained":  peer_write_contained();
      "r12_message_before_commit": message_before_commit();
      default:                     handled = 0;
    endcase
  endtask

  // ==========================================================================
  // Credit monitor
  // ==========================================================================
  task start_monitor();
    if (monitor_started) return;
    monitor_started = 1;
    ctn.start_monitor();
    fork
      credit_monitor();
    join_none
  endtask

  task credit_monitor();
    forever begin
      @(posedge env.clock_vif.clk);
      foreach (env.dll[p]) begin
        virtual trv_dll_if vif;
        longint increment[4];
        vif = env.dll[p].vif;
        if (vif.link_up !== 1'b1) begin
          if (up_cycles[p] != 0) link_fall[p] = cycle;
          up_cycles[p] = 0;
          continue;
        end

        // Counts restart at each rise of link_up
        if (up_cycles[p] == 0) begin
          for (int c = 0; c < 4; c++) begin
            consumed[p][c] = 0;
            returned[p][c] = 0;
            advertised_seen[p][c] = 0;
            over_flagged[p][c] = 0;
          end
        end

        if (vif.rx_valid === 1'b1 && vif.rx_ready === 1'b1 && vif.rx_sop === 1'b1) begin
          count_consumed(p, vif.rx_data[31:0]);
          sop_cycles[p].push_back(cycle);
          if (sop_cycles[p].size() > 64) void'(sop_cycles[p].pop_front());
        end

        increment[FC_PH] = longint'(vif.rxfc_ph_inc);
        increment[FC_PD] = longint'(vif.rxfc_pd_inc);
        increment[FC_NPH] = longint'(vif.rxfc_nph_inc);
        increment[FC_NPD] = longint'(vif.rxfc_npd_inc);
        for (int c = 0; c < 4; c++) begin
          returned[p][c] += increment[c];

          // Full advertisement in one increment right after the rise
          if (!advertised_seen[p][c] && (increment[c] != 0 || up_cycles[p] > 1)) begin
            advertised_seen[p][c] = 1;
            tb_check(increment[c] == longint'(ADVERTISED[c]) && up_cycles[p] <= 1,
                     $sformatf("port %0d %s first increment after link_up rose is %0d in cycle %0d, expected %0d in cycle 0 or 1",
                               p, class_name(c), increment[c], up_cycles[p], ADVERTISED[c]));
          end

          if (returned[p][c] > consumed[p][c] + longint'(ADVERTISED[c]) && !over_flagged[p][c]) begin
            over_flagged[p][c] = 1;
            tb_error($sformatf("port %0d %s returned %0d credits for %0d consumed and %0d advertised", p,
                               class_name(c), returned[p][c], consumed[p][c], ADVERTISED[c]));
          end
        end
        up_cycles[p]++;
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

  static function string class_name(int fc_class);
    case (fc_class)
      FC_PH:   return "PH";
      FC_PD:   return "PD";
      FC_NPH:  return "NPH";
      default: return "NPD";
    endcase
  endfunction

  // Every class at its advertised total, counted at the pins
  function void check_pins(int port, string when, string figure_name = "");
    tb_check(env.dll[port].vif.link_up === 1'b1,
             $sformatf("port %0d link_up low %s, its credits cannot be counted", port, when));
    for (int c = 0; c < 4; c++) begin
      longint held;
      held = returned[port][c] - consumed[port][c];
      if (figure_name != "")
        figure($sformatf("%s.p%0d_%s", figure_name, port, class_name(c)), real'(held), "credits",
               $sformatf("(advertised %0d)", ADVERTISED[c]));
      tb_check(held == longint'(ADVERTISED[c]),
               $sformatf("port %0d %s %s: %0d returned for %0d consumed leaves %0d of %0d advertised", port,
                         class_name(c), when, returned[port][c], consumed[port][c], held,
                         ADVERTISED[c]));
    end
  endfunction

  // ==========================================================================
  // Traffic helpers
  // ==========================================================================
  task wait_rx_idle(int port, int limit, output bit idle);
    int waited;
    waited = 0;
    while (!env.dll[port].rx_idle() && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    idle = env.dll[port].rx_idle();
  endtask

  // Writes, reads and peer writes of a source port, writes and reads alone
  // on the target
  function void send_feed(int port);
    bit [63:0] base;
    int n;
    int kind;
    n = feed_sent[port]++;
    base = DMA_BASE + (64'(port) << 24) + 64'h20_0000 + 64'(n % 512) * 64'h1000;
    kind = (peer_target >= 0 && port != peer_target) ? int'($urandom % 4) : 2 + int'($urandom % 2);
    case (kind)
      0, 1: begin
        bit [63:0] addr;
        addr = mem_window(peer_target) + 64'h10_0000 + 64'(n % 1024) * 64'h1000 + 64'($urandom % 16) * 64'h10;
        env.ib_send(port, trv_tlp::mem_write(addr, trv_tests_ctn::pattern(n, rand_range(16, 192)),
                                             device_rid(port), env.tag(port), 3'b010));
        if (env.sb.wr_hist[port][$].route == ROUTE_PEER) peer_copied[phase]++;
        else peer_dropped[phase]++;
      end
      2:
      env.ib_send(port, trv_tlp::mem_write(base + 64'($urandom % 8) * 64'h40,
                                           trv_tests_ctn::pattern(n + 3, rand_range(4, 256)), device_rid(port),
                                           env.tag(port), 3'b010));
      default:
      env.ib_send(port, trv_tlp::mem_read(base + 64'h800, rand_range(4, 512), device_rid(port),
                                          env.tag(port)));
    endcase
  endfunction

  task feed(int port);
    while (feed_on[port]) begin
      while (env.dll[port].rx_queue.size() < FEED_DEPTH) send_feed(port);
      env.cycles(2);
    end
  endtask

  task start_feed(int port);
    feed_on[port] = 1;
    fork
      feed(port);
    join_none
  endtask

  // Writes received before a trigger still reach memory, also once the port
  // reads CONTAINED, as ctn_random allows
  task wait_writes(int port);
    int waited;
    int left;
    waited = 0;
    do begin
      left = 0;
      for (int m = 0; m < MASTERS; m++) left += env.sb.wr_wait[m][port].size();
      if (left > 0) env.cycles(8);
      waited += 8;
    end while (left > 0 && waited < 4000);
    tb_check(left == 0, $sformatf("port %0d has %0d writes received before its trigger never seen on m_axi",
                                  port, left));
  endtask

  // Messages and a posted write that reach a port which is not RUNNING, sent
  // past the scoreboard because none of them may have an effect
  function void send_unregistered(int port, int rounds);
    for (int r = 0; r < rounds; r++) begin
      trv_tlp tlps[$];
      trv_tlp vendor;
      tlps.push_back(trv_tlp::message(`TRV_MSG_PM_PME, device_rid(port)));
      tlps.push_back(trv_tlp::message(`TRV_MSG_ERR_COR, device_rid(port)));
      tlps.push_back(trv_tlp::message(`TRV_MSG_ASSERT_INTA, device_rid(port), 3'b100));
      tlps.push_back(trv_tlp::message(8'h7F, device_rid(port), 3'b000));
      vendor = trv_tlp::message(8'h7E, device_rid(port), 3'b000);
      vendor.fmt = `TRV_FMT_4DW_DATA;
      vendor.length = 10'd1;
      vendor.data = trv_tests_ctn::pattern(r, 4);
      tlps.push_back(vendor);
      tlps.push_back(trv_tlp::mem_write(DMA_BASE + (64'(port) << 24) + 64'hA0_0000 + 64'(r) * 64'h1000,
                                        trv_tests_ctn::pattern(r + 7, 256), device_rid(port), env.tag(port)));
      tlps.shuffle();
      foreach (tlps[i]) env.dll[port].send(tlps[i]);
    end
  endfunction

  // ==========================================================================
  // r12_peer_write_contained
  // ==========================================================================
  // Port 0 writes into the memory window of port 1 while port 1 runs, while
  // ERR_FATAL contains it and while it stays CONTAINED. Port 1 sends its own
  // writes up to the moment its link goes down. Its link partner stops taking
  // TLPs shortly before, so that peer writes already routed toward it are
  // queued at the trigger. Reads held long by the memory keep port 1
  // CONTAINING for a while.
  task peer_write_contained();
    localparam int SOURCE = 0;
    localparam int TARGET = 1;
    longint took;
    longint trigger;
    trv_tlp fatal;
    bit saw_containing;
    bit idle;
    bit [31:0] status;
    int cut;
    int waited;
    int peers_before;
    int peers_queued;

    start_monitor();
    env.bring_up(4'b1111);
    env.dll[TARGET].tx_across_down = 1;
    env.reg_write(port_reg(SOURCE, REG_PORT_CTRL), env.model.shadow[SOURCE].port_ctrl() | 32'h400);
    env.reg_write(port_reg(TARGET, REG_TRIG_EN), 32'(1 << TRIG_FATAL));
    env.commit(4'(1 << SOURCE | 1 << TARGET), took);
    env.reg_write(port_reg(SOURCE, REG_ERR_STATUS), 32'h1_FFFF);
    peer_target = TARGET;

    // Both ports streaming, peer writes copied
    peers_before = env.sb.ob_tlps_checked;
    start_feed(SOURCE);
    start_feed(TARGET);
    env.cycles(3000);
    tb_check(env.sb.ob_tlps_checked > peers_before,
             $sformatf("port %0d carried no peer write before the trigger", TARGET));
    env.reg_read(port_reg(SOURCE, REG_ERR_STATUS), status);
    tb_check(!status[EV_P2P_DROP], $sformatf("port %0d ERR_STATUS %05x, P2P_DROP while port %0d runs", SOURCE,
                                             status, TARGET));

    // ERR_FATAL, then writes of port 1 that the link-down cuts
    foreach (env.mem[m]) env.mem[m].r_latency = 2500;
    env.cycles(200);
    feed_on[TARGET] = 0;
    wait_rx_idle(TARGET, 4000, idle);
    tb_check(idle, $sformatf("port %0d receive queue never drained before the trigger", TARGET));
    env.dll[TARGET].tx_hold = 1;
    env.cycles(300);
    link_fall[TARGET] = 0;
    fatal = trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(TARGET));
    env.ib_send(TARGET, fatal);
    for (int n = 0; n < 8; n++)
      env.dll[TARGET].send(trv_tlp::mem_write(DMA_BASE + (64'(TARGET) << 24) + 64'hC0_0000 + 64'(n) * 64'h1000,
                                              trv_tests_ctn::pattern(n, 256), device_rid(TARGET),
                                              env.tag(TARGET)));
    waited = 0;
    while (fatal.last_cycle == 0 && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(fatal.last_cycle != 0, "ERR_FATAL never left the DLL model");
    if (fatal.last_cycle == 0) return;
    trigger = fatal.last_cycle;
    env.model.running[TARGET] = 0;
    phase = 1;
    peers_queued = 0;
    foreach (env.sb.peer_wait[TARGET][i]) begin
      longint taken;
      taken = env.sb.peer_wait[TARGET][i].last_cycle;
      if (taken != 0 && taken < trigger) peers_queued++;
    end

    waited = 0;
    while (env.dll[TARGET].link_up && waited < 2000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(!env.dll[TARGET].link_up, $sformatf("port %0d link never went down after ERR_FATAL", TARGET));
    env.dll[TARGET].rx_queue.delete();
    env.cycles(2);
    cut = 0;
    foreach (sop_cycles[TARGET][i]) if (sop_cycles[TARGET][i] > trigger) cut++;
    $display("r12_peer_write_contained: trigger at %0d, link down at %0d, %0d TLPs of port %0d started in between",
             trigger, link_fall[TARGET], cut, TARGET);
    tb_check(cut > 0, $sformatf("no TLP of port %0d started between ERR_FATAL and its link-down", TARGET));
    $display("r12_peer_write_contained: %0d peer writes taken by port %0d before the trigger not yet sent on port %0d",
             peers_queued, SOURCE, TARGET);
    tb_check(peers_queued > 0, $sformatf("no peer write toward port %0d queued in the block at the trigger", TARGET));

    // Port 1 CONTAINED with its writes before the trigger done
    ctn.wait_contained(TARGET, 12000, saw_containing);
    phase = 2;
    tb_check(saw_containing, $sformatf("port %0d never read CONTAINING", TARGET));
    env.sb.peer_wait[TARGET].delete();
    env.sb.rd_wait[TARGET].delete();
    foreach (env.mem[m]) env.mem[m].r_latency = 400;
    wait_writes(TARGET);

    // Peer writes toward the contained port
    env.cycles(3000);
    feed_on[SOURCE] = 0;
    for (int i = 0; i < 3; i++)
      $display("r12_peer_write_contained: port %0d %s: %0d peer writes expected copied, %0d dropped", SOURCE,
               (i == 0) ? "before the trigger" : (i == 1) ? "while CONTAINING" : "while CONTAINED",
               peer_copied[i], peer_dropped[i]);
    tb_check(peer_dropped[1] > 0 && peer_dropped[2] > 0,
             $sformatf("port %0d sent %0d peer writes while port %0d was CONTAINING and %0d while CONTAINED", SOURCE,
                       peer_dropped[1], TARGET, peer_dropped[2]));
    wait_rx_idle(SOURCE, 20000, idle);
    env.cycles(SETTLE);
    check_pins(SOURCE, $sformatf("with port %0d CONTAINED", TARGET), "r12_peer_write_contained.contained");
    if (!idle) begin
      tb_error($sformatf("port %0d kept %0d TLPs it had no credits to send", SOURCE,
                         env.dll[SOURCE].rx_queue.size()));
      return;
    end
    env.drain(30000);
    env.check_credits(SOURCE);
    env.reg_read(port_reg(SOURCE, REG_ERR_STATUS), status);
    tb_check(status[EV_P2P_DROP], $sformatf("port %0d ERR_STATUS %05x, no P2P_DROP while port %0d is contained",
                                            SOURCE, status, TARGET));

    // Release, counts restart at the rise of link_up
    env.dll[TARGET].tx_hold = 0;
    ctn.release_port(TARGET);
    env.cycles(SETTLE);
    check_pins(SOURCE, "after the release", "r12_peer_write_contained.released");
    check_pins(TARGET, "after the release", "r12_peer_write_contained.released");

    // Traffic on both ports after the release
    phase = 3;
    start_feed(SOURCE);
    ctn.port_traffic_queue(TARGET, 8, 3);
    env.cycles(3000);
    feed_on[SOURCE] = 0;
    env.drain(40000);
    tb_check(peer_copied[3] > 0 && peer_dropped[3] == 0,
             $sformatf("port %0d sent %0d peer writes after the release of port %0d, %0d of them predicted dropped",
                       SOURCE, peer_copied[3] + peer_dropped[3], TARGET, peer_dropped[3]));
    env.cycles(SETTLE);
    for (int p = 0; p < PORTS; p++) begin
      check_pins(p, "at the end");
      env.check_credits(p);
    end
    env.check_host_memory();
  endtask

  // ==========================================================================
  // r12_message_before_commit
  // ==========================================================================
  // Port 2 takes messages and a posted write between link-up and the commit,
  // at its first bring-up and again after ERR_FATAL contained it.
  task message_before_commit();
    localparam int PORT = 2;
    longint took;
    bit saw_containing;
    trv_tlp fatal;
    int pending;

    start_monitor();
    env.bring_up(4'b1011);
    env.dll[PORT].tx_across_down = 1;
    env.configure_port(PORT);
    early_traffic_commit(PORT, "at bring-up", 0);

    // Contained by ERR_FATAL behind a one-beat write. WREADY held low keeps
    // that write owed to m_axi past CONTAINED and across the release.
    env.reg_write(port_reg(PORT, REG_TRIG_EN), 32'(1 << TRIG_FATAL));
    env.commit(4'(1 << PORT), took);
    ctn.port_traffic(PORT, 6, 11);
    foreach (env.mem[m]) env.mem[m].w_ready_pct = 0;
    env.ib_send(PORT, trv_tlp::mem_write(DMA_BASE + (64'(PORT) << 24) + 64'hB0_0000,
                                         trv_tests_ctn::pattern(40, 64), device_rid(PORT), env.tag(PORT)));
    fatal = trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(PORT));
    env.ib_send(PORT, fatal);
    ctn.wait_sent(PORT);
    ctn.owe_error(PORT);
    ctn.wait_contained(PORT, 6000, saw_containing);
    pending = 0;
    for (int m = 0; m < MASTERS; m++) pending += env.sb.wr_wait[m][PORT].size();
    $display("r12_message_before_commit: %0d writes received before ERR_FATAL still owed to m_axi at CONTAINED",
             pending);
    tb_check(pending > 0, $sformatf("port %0d had no write left at CONTAINED, none is disposed of after the release",
                                    PORT));

    // Released before that write leaves, its credits must not add to the new
    // advertisement
    early_traffic_commit(PORT, "at recovery", 1);
    env.check_host_memory();
  endtask

  task early_traffic_commit(int port, string when, int round);
    longint took;
    bit idle;
    bit [31:0] value;

    env.reg_write(port_reg(port, REG_INTX_INT_EN), 32'hF);
    env.reg_write(port_reg(port, REG_LINK_CTRL), 32'd1);
    env.wait_link(port, 1);

    // Discarded while the port is not RUNNING
    send_unregistered(port, 3);
    wait_rx_idle(port, 4000, idle);
    tb_check(idle, $sformatf("port %0d kept TLPs sent before the commit %s", port, when));
    env.cycles(SETTLE);
    env.reg_expect(port_reg(port, REG_LINK_STATUS), 32'h01,
                   $sformatf("port %0d CONTAINED with link_up before the commit %s", port, when), 32'h31);
    env.reg_read(port_reg(port, REG_INTX_STATUS), value);
    tb_check(value[3:0] == 4'h0, $sformatf("port %0d INTX_STATUS %x after Assert_INTA before the commit %s", port,
                                           value[3:0], when));

    env.commit(4'(1 << port), took);
    env.reg_expect(port_reg(port, REG_LINK_STATUS), 32'h11, $sformatf("port %0d RUNNING %s", port, when), 32'h31);
    check_pins(port, $sformatf("after the commit %s", when),
               $sformatf("r12_message_before_commit.round%0d", round));
    env.check_credits(port);
    foreach (env.mem[m]) env.mem[m].w_ready_pct = 90;

    // Normal traffic, messages included
    ctn.port_traffic_queue(port, 8, 5 + round);
    env.ib_send(port, trv_tlp::message(`TRV_MSG_ASSERT_INTA, device_rid(port), 3'b100));
    env.ib_send(port, trv_tlp::message(`TRV_MSG_PM_PME, device_rid(port)));
    env.ib_send(port, trv_tlp::message(`TRV_MSG_DEASSERT_INTA, device_rid(port), 3'b100));
    env.drain(30000);
    env.cycles(SETTLE);
    check_pins(port, $sformatf("after traffic %s", when));
    env.check_credits(port);
  endtask
endclass

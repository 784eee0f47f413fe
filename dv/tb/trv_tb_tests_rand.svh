// ============================================================================
// trv_tb_tests_rand.svh : random traffic and random containment tests
// ============================================================================

class trv_tests_rand;
  trv_env       env;
  trv_tests_ctn ctn;

  // Traffic
  int           mps[PORTS];
  bit           rcb[PORTS];
  bit [63:0]    write_next[PORTS];
  bit [63:0]    msi_next[PORTS];
  bit           paused[PORTS];
  int           issued;

  // Containment under traffic
  int           victim;
  int           trigger_kind;
  longint       t_low;
  longint       t_high;
  trv_cpu_req   owed[$];
  trv_cpu_req   late[$];

  localparam int RANDOM_TIMEOUT = 40000;
  localparam int RANDOM_STALL   = 1000;

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env);
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "main_mix":        return 600000;
      "main_mix_errors": return 600000;
      "ctn_random":      return 900000;
      "commit_random":   return 600000;
      default:           return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "main_mix":        main_mix(0);
      "main_mix_errors": main_mix(1);
      "ctn_random":      ctn_random();
      "commit_random":   commit_random();
      default:           handled = 0;
    endcase
  endtask

  // ==========================================================================
  // main_mix and main_mix_errors
  // ==========================================================================
  task main_mix(bit errors);
    setup(errors);
    traffic(2400);
    finish(errors ? "main_mix_errors" : "main_mix");
  endtask

  task setup(bit errors);
    longint took;

    mps = '{1, 2, 2, 1};
    rcb = '{0, 1, 0, 1};
    env.dll[1].set_finite_credits(4, 40, 2, 2);
    env.bring_up(4'b1111, mps, rcb);
    foreach (env.mem[m]) begin
      env.mem[m].b_latency = 300;
      env.mem[m].r_latency = 400;
      env.mem[m].jitter = 200;
      env.mem[m].aw_ready_pct = 70;
      env.mem[m].w_ready_pct = 75;
      env.mem[m].ar_ready_pct = 70;
      env.mem[m].b_valid_pct = 70;
      env.mem[m].r_valid_pct = 75;
    end
    foreach (env.dll[p]) begin
      env.dll[p].rx_rate_num = (p == 3) ? 50 : 100;
      env.dll[p].tx_rate_num = (p == 2) ? 60 : 100;
      write_next[p] = DMA_BASE + (64'(p) << 24);
      msi_next[p] = MSI_ADDR + 64'(p) * 64'h4000;
    end
    env.cpu.valid_pct = 70;
    env.cpu.ready_pct = 60;
    env.sb.split_pct = 50;
    for (int p = 0; p < PORTS; p++) env.reg_write(port_reg(p, REG_INTX_INT_EN), 32'hF);
    if (!errors) return;

    // Backpressure drawn per seed
    foreach (env.mem[m]) begin
      env.mem[m].aw_ready_pct = rand_range(40, 100);
      env.mem[m].w_ready_pct = rand_range(40, 100);
      env.mem[m].ar_ready_pct = rand_range(40, 100);
      env.mem[m].b_valid_pct = rand_range(40, 100);
      env.mem[m].r_valid_pct = rand_range(40, 100);
    end
    foreach (env.dll[p]) begin
      env.dll[p].rx_rate_num = rand_range(40, 100);
      env.dll[p].tx_rate_num = rand_range(40, 100);
    end
    env.cpu.valid_pct = rand_range(40, 100);
    env.cpu.ready_pct = rand_range(40, 100);

    // Error responses on both memory masters and from the devices, and each
    // port's own error mode
    foreach (env.mem[m]) begin
      env.mem[m].bresp_error_pct = 3;
      env.mem[m].rresp_error_pct = 3;
    end
    env.sb.cpl_error_pct = 3;
    env.sb.poison_pct = 3;
    for (int p = 0; p < PORTS; p++) env.configure_port(p, mps[p], rcb[p], 0, chance(50));
    env.commit(4'b1111, took);
  endtask

  // Inbound and s_axi traffic on every port that is not paused
  task traffic(int count);
    bit inbound_only;
    bit outbound_only;
    inbound_only = $test$plusargs("MIX_INBOUND_ONLY");
    outbound_only = $test$plusargs("MIX_OUTBOUND_ONLY");
    issued = 0;
    for (int n = 0; n < count; n++) begin
      int p;
      int kind;
      p = rand_range(0, PORTS - 1);
      kind = rand_range(0, 99);
      if (error_count > 0) break;
      if (paused[p] || (inbound_only && kind >= 63) || (outbound_only && kind < 63)) continue;
      if (kind < 35) begin
        // Inbound write to fresh memory
        int size;
        bit [2:0] attr;
        size = chance(50) ? 256 : rand_range(1, 256);
        if (int'(write_next[p][11:0]) + size > 4096) write_next[p] = (write_next[p] | 64'hFFF) + 1;
        if (int'(write_next[p][1:0]) + size > (128 << mps[p])) size = (128 << mps[p]) - int'(write_next[p][1:0]);
        attr = {chance(10), chance(30), 1'b0};
        env.ib_send(p, trv_tlp::mem_write(write_next[p], pattern(n, size),
                                          device_rid(p, rand_range(0, 3)), env.tag(p), attr));
        write_next[p] += 64'(size + rand_range(0, 70));
      end else if (kind < 55) begin
        // Inbound read of written or never written memory
        int size;
        bit [63:0] addr;
        bit [63:0] written;
        size = chance(40) ? 512 : rand_range(1, 512);
        written = write_next[p] - DMA_BASE - (64'(p) << 24);
        if (chance(60) && written > 64'(size))
          addr = DMA_BASE + (64'(p) << 24) + 64'(rand_range(0, int'(written) - size));
        else addr = DMA_BASE + (64'(p) << 24) + 64'h80_0000 + 64'(rand_range(0, 'h8_0000));
        if (int'(addr[11:0]) + size > 4096) addr = addr - 64'(size);
        env.ib_send(p, trv_tlp::mem_read(addr, size, device_rid(p, rand_range(0, 3)), env.tag(p),
                                         {chance(10), chance(20), 1'b0}));
      end else if (kind < 58) begin
        env.ib_send(p, trv_tlp::mem_read(write_next[p] - 64'd8, 0, device_rid(p), env.tag(p)));
      end else if (kind < 61) begin
        // MSI write behind the data
        env.ib_send(p, trv_tlp::mem_write(msi_next[p], pattern(n, 4), device_rid(p), env.tag(p)));
        msi_next[p] += 64'h104;
      end else if (kind < 63) begin
        int pin;
        pin = rand_range(0, 3);
        env.ib_send(p, trv_tlp::message(env.sb.intx_level[p][pin] ? 8'(`TRV_MSG_DEASSERT_INTA + pin) :
                                        8'(`TRV_MSG_ASSERT_INTA + pin), device_rid(p), 3'b100));
      end else if (kind < 75) begin
        int size;
        bit [47:0] addr;
        size = rand_range(1, 512);
        addr = 48'(chance(50) ? mem_window(p) : pref_window(p)) + 48'(n) * 48'h1000 +
            48'(rand_range(0, 4096 - size));
        env.cpu_issue(trv_cpu_req::make_write(8'(rand_range(0, 15)), addr, pattern(n, size)));
      end else if (kind < 92) begin
        int size;
        bit [47:0] addr;
        size = chance(30) ? 4 : rand_range(1, 512);
        addr = 48'(chance(50) ? mem_window(p) : pref_window(p)) + 48'(n) * 48'h1000 +
            48'(rand_range(0, 4096 - size));
        if (size <= 4) addr[1:0] = 0;
        env.cpu_issue(trv_cpu_req::make_read(8'(rand_range(0, 15)), addr, size));
      end else if (kind < 96) begin
        env.cpu_issue(trv_cpu_req::make_read(8'(rand_range(0, 15)),
                                             ECAM_ADDR + (48'(sec_bus(p)) << 20) + 48'(4 * rand_range(0, 63)), 4));
      end else begin
        env.cpu_issue(trv_cpu_req::make_read(8'(rand_range(0, 15)),
                                             ECAM_ADDR + (48'(p) << 15) + 48'(4 * rand_range(0, 28)), 4));
      end


      // Keep the queues of the models bounded
      issued++;
      if (issued % 16 == 0) begin
        int waited;
        waited = 0;
        while (env.sb.open_items() > 160 && waited < 20000) begin
          env.cycles(8);
          waited += 8;
        end
        env.cycles(rand_range(0, 40));
      end
    end
  endtask

  task finish(string name);
    // A failed run only reports what is left open
    env.drain((error_count > 0) ? 5000 : 100000);
    env.sb.report_ghosts();
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
    foreach (env.mem[m]) begin
      figure($sformatf("%s.max_writes_out_m%0d", name, m), real'(env.mem[m].max_writes_out),
             "writes", "(limit 128)");
      figure($sformatf("%s.max_reads_out_m%0d", name, m), real'(env.mem[m].max_reads_out), "reads",
             "(limit 64)");
    end
    $display("%s: %0d writes, %0d reads, %0d completions, %0d outbound TLPs, %0d s_axi responses, %0d INTx changes checked",
             name, env.sb.writes_checked, env.sb.reads_checked, env.sb.cpls_checked,
             env.sb.ob_tlps_checked, env.sb.cpu_checked, env.sb.intx_checked);
    $display("%s: %0d RRESP error completions, %0d UR or CA completions sent, %0d poisoned", name,
             env.sb.rresp_error_cpls, env.sb.error_cpls_sent, env.sb.poisoned_sent);
  endtask

  // ==========================================================================
  // commit_random
  // ==========================================================================
  // Commits of unchanged shadow sets at random times under main_mix traffic
  task commit_random();
    setup(1);
    fork
      traffic(2400);
      begin
        for (int n = 0; n < 8; n++) begin
          longint took;
          bit [PORTS-1:0] mask;
          env.cycles(rand_range(500, 3000));
          mask = 4'(rand_range(1, 15));
          env.commit(mask, took);
          $display("commit_random: commit of ports %b at cycle %0d took %0d cycles", mask, cycle,
                   took);
        end
      end
    join
    finish("commit_random");
  endtask

  // ==========================================================================
  // ctn_random
  // ==========================================================================
  task ctn_random();
    longint took;
    int trigger_item;

    victim = rand_range(0, PORTS - 1);
    trigger_kind = rand_range(trv_tests_ctn::TRIG_FATAL, trv_tests_ctn::TRIG_LINKDOWN);
    trigger_item = rand_range(300, 1800);
    setup(1);
    $display("ctn_random: port %0d takes %s after %0d requests", victim,
             trv_tests_ctn::trigger_name(trigger_kind), trigger_item);

    // The chosen trigger enabled on its port, with a short timer where it has one
    if (trigger_kind == trv_tests_ctn::TRIG_CTO)
      env.reg_write(port_reg(victim, REG_COMPLETION_TIMEOUT), 32'(RANDOM_TIMEOUT));
    if (trigger_kind == trv_tests_ctn::TRIG_TXSTALL)
      env.reg_write(port_reg(victim, REG_STALL_TIMEOUT), 32'(RANDOM_STALL));
    if (trigger_kind != trv_tests_ctn::TRIG_LINKDOWN)
      env.reg_write(port_reg(victim, REG_TRIG_EN), 32'(1 << trigger_kind));
    env.commit(4'(1 << victim), took);
    ctn.start_monitor();
    env.dll[victim].tx_across_down = 1;

    fork
      traffic(2400);
      contain_and_release(trigger_item);
    join
    finish("ctn_random");
  endtask

  task contain_and_release(int trigger_item);
    bit saw_containing;
    longint contained_cycle;
    longint quiet;
    int waited;

    while (issued < trigger_item && env.dll[victim].vif.link_disable !== 1'b1) env.cycles(1);
    tb_check(env.dll[victim].vif.link_disable !== 1'b1,
             $sformatf("port %0d left RUNNING at cycle %0d, before its trigger", victim, cycle));
    fire();

    // Contained, with the cutoff bounded by the rise of link_disable
    ctn.wait_contained(victim, 4 * RANDOM_TIMEOUT, saw_containing);
    contained_cycle = cycle;
    if (t_high == 0) t_high = ctn.disable_rise[victim];
    tb_check(t_high >= t_low, $sformatf("port %0d link_disable rose at %0d, before the trigger at %0d",
                                        victim, t_high, t_low));
    quiet = (ctn.last_tx_cross[victim] > t_high) ? ctn.last_tx_cross[victim] - t_high : 0;
    $display("ctn_random: trigger in cycles %0d to %0d, last transmit beat %0d cycles after, CONTAINED by %0d",
             t_low, t_high, quiet, contained_cycle);
    tb_check(quiet <= 3, $sformatf("port %0d transmitted a beat %0d cycles after the trigger", victim,
                                   quiet));
    ctn.check_contained_regs(victim, 6'(1 << trigger_kind), trv_tests_ctn::trigger_event(trigger_kind));

    // Writes received before the cutoff still reach memory
    waited = 0;
    while (writes_due(victim) && waited < 4000) begin
      env.cycles(8);
      waited += 8;
    end
    env.cycles(100);
    env.sb.contain_port(victim, t_low, t_high);
    forget_rest(victim);
    settle_late();

    // Every request the port owed answered exactly once
    waited = 0;
    while (owed_open() > 0 && waited < 20000) begin
      env.cycles(8);
      waited += 8;
    end
    tb_check(owed_open() == 0,
             $sformatf("port %0d still owes %0d s_axi requests", victim, owed_open()));
    foreach (owed[i]) tb_check(owed[i].done, $sformatf("port %0d request %0d never answered", victim, i));

    // Release and resume
    restore_link(victim);
    release_victim();
    env.reg_expect(port_reg(victim, REG_LINK_STATUS), 32'h11,
                   $sformatf("port %0d LINK_STATUS after release", victim), 32'h31);
    env.sb.intx_cleared[victim] = 0;
    paused[victim] = 0;
    $display("ctn_random: port %0d released at cycle %0d", victim, cycle);
  endtask

  // The requests still queued are registered while the commit is pending,
  // because the first one taken after the commit can reach the port within
  // a few cycles, well before the commit is seen done on APB.
  task release_victim();
    bit [31:0] pending;
    int polls;
    env.reg_write(port_reg(victim, REG_LINK_CTRL), 32'd1);
    env.wait_link(victim, 1);
    env.cycles(4);
    env.reg_write(REG_COMMIT, 32'(1 << victim));
    env.cycles(1);
    env.model.commit(victim, env.dll[victim].link_up);
    register_late();
    env.sb.auto_respond[victim] = 1;

    polls = 0;
    do begin
      env.reg_read(REG_COMMIT, pending);
      polls++;
    end while (pending[victim] && polls < 200);
    tb_check(!pending[victim], $sformatf("commit of port %0d never completed", victim));
  endtask

  // Start the trigger and set the bounds of its cycle
  task fire();
    trv_cpu_req req;
    longint start_cycle;
    bit finite;
    int waited;

    paused[victim] = 1;
    t_high = 0;
    case (trigger_kind)
      trv_tests_ctn::TRIG_FATAL, trv_tests_ctn::TRIG_NONFATAL, trv_tests_ctn::TRIG_MALFORMED: begin
        trv_tlp tlp;
        if (trigger_kind == trv_tests_ctn::TRIG_MALFORMED)
          tlp = trv_tlp::mem_write(DMA_BASE + (64'(victim) << 24) + 64'hF0_0FC0, pattern(5, 128),
                                   device_rid(victim), env.tag(victim));
        else
          tlp = trv_tlp::message((trigger_kind == trv_tests_ctn::TRIG_FATAL) ? `TRV_MSG_ERR_FATAL :
                                 `TRV_MSG_ERR_NONFATAL, device_rid(victim));
        tlp.port = victim;
        env.sb.expect_inbound(victim, tlp);
        env.dll[victim].rx_queue.push_front(tlp);
        waited = 0;
        while (tlp.last_cycle == 0 && waited < 20000) begin
          env.cycles(1);
          waited++;
        end
        tb_check(tlp.last_cycle != 0, "trigger TLP never left the DLL model");
        t_low = tlp.last_cycle;
        t_high = t_low;
        owe();
      end
      trv_tests_ctn::TRIG_CTO: begin
        hold_completions();
        req = trv_cpu_req::make_read(8'h3F, 48'(mem_window(victim)) + 48'h3F_0000, 64);
        env.cpu_issue(req);
        waited = 0;
        while (req.addr_cycle == 0 && waited < 20000) begin
          env.cycles(1);
          waited++;
        end
        t_low = req.addr_cycle;
        foreach (env.sb.cpu_open[i]) begin
          if (request_port(env.sb.cpu_open[i]) == victim && env.sb.cpu_open[i].addr_cycle != 0 &&
              env.sb.cpu_open[i].addr_cycle < t_low)
            t_low = env.sb.cpu_open[i].addr_cycle;
        end
        t_low += longint'(RANDOM_TIMEOUT);
        while (cycle < t_low) env.cycles(1);
        owe();
      end
      trv_tests_ctn::TRIG_TXSTALL: begin
        hold_completions();
        start_cycle = cycle;
        finite = !env.dll[victim].txfc_inf[0];
        ctn.starve_posted(victim);
        env.cpu_issue(trv_cpu_req::make_write(8'h3E, 48'(mem_window(victim)) + 48'h3F_1000,
                                              pattern(11, 64)));
        t_low = finite ? start_cycle : start_cycle + longint'(RANDOM_STALL);
        while (cycle < t_low) env.cycles(1);
        owe();
      end
      default: begin
        ctn.link_fall[victim] = 0;
        env.dll[victim].pulled = 1;
        waited = 0;
        while (ctn.link_fall[victim] == 0 && waited < 1000) begin
          env.cycles(1);
          waited++;
        end
        t_low = ctn.link_fall[victim];
        t_high = t_low;
        owe();
      end
    endcase
  endtask

  // The device stops answering, so no completion of the port arrives late
  function void hold_completions();
    env.sb.auto_respond[victim] = 0;
    for (int i = env.sb.resp_queue.size() - 1; i >= 0; i--) begin
      if (env.sb.resp_queue[i].port == victim) begin
        env.sb.resp_queue.delete(i);
        env.sb.resp_due.delete(i);
      end
    end
  endfunction

  // Requests whose completions all reached the DLL model, and writes not yet
  // answered, may be answered either way. The rest owe the error response.
  function void owe();
    owed.delete();
    late.delete();
    foreach (env.sb.cpu_open[i]) begin
      trv_cpu_req req;
      trv_decode_e decoded;
      int target;
      bit waiting;
      req = env.sb.cpu_open[i];
      decoded = env.model.decode(req.addr, target);
      if (decoded == DEC_ROOT_HEADER && target == victim && !req.write && req.addr[11:2] == 10'h14)
        req.exp_bytes.delete({16'd0, req.addr[47:2], 2'b11});
      if (req.done || target != victim || decoded == DEC_ROOT_HEADER || decoded == DEC_LOCAL) continue;

      // Still queued in the CPU model, so its address may arrive in the
      // trigger window, while contained, or after the release
      if (req.addr_cycle == 0) begin
        late.push_back(req);
        if (req.write && decoded == DEC_MEM) begin
          env.sb.either_req.push_back(req);
          env.sb.either_resp.push_back(env.model.error_resp(victim));
          env.sb.either_ones.push_back(0);
        end
        continue;
      end
      owed.push_back(req);
      waiting = 0;
      foreach (env.sb.obr_wait[victim][k]) waiting |= env.sb.obr_wait[victim][k].req == req;
      if (waiting) continue;
      env.sb.either_req.push_back(req);
      env.sb.either_resp.push_back((decoded == DEC_MEM) ? env.model.error_resp(victim) :
                                   `TRV_AXI_RESP_OKAY);
      env.sb.either_ones.push_back((decoded == DEC_MEM) ? env.model.active[victim].err_mode :
                                   !req.write);
    end
    env.sb.intx_cleared[victim] = 1;
    env.sb.auto_respond[victim] = 0;
    ctn.owe_error(victim);
  endfunction

  function int owed_open();
    int count;
    count = 0;
    foreach (owed[i]) if (!owed[i].done) count++;
    return count;
  endfunction

  // A memory write whose address came after cycle 3 of the trigger, or has
  // not come yet, sends no TLP and takes the error response.
  function void settle_late();
    bit [1:0] error;
    error = env.model.error_resp(victim);
    foreach (late[i]) begin
      trv_cpu_req req;
      int target;
      req = late[i];
      if (!req.write || env.model.decode(req.addr, target) != DEC_MEM) continue;
      if (req.addr_cycle != 0 && req.addr_cycle < t_high + 3) continue;
      if (req.done) begin
        tb_check(req.resp == error,
                 $sformatf("port %0d write at %h accepted at cycle %0d answered %0d, expected %0d",
                           victim, req.addr, req.addr_cycle, req.resp, error));
        continue;
      end
      for (int k = env.sb.either_req.size() - 1; k >= 0; k--) begin
        if (env.sb.either_req[k] == req) begin
          env.sb.either_req.delete(k);
          env.sb.either_resp.delete(k);
          env.sb.either_ones.delete(k);
        end
      end
      req.exp_resp = error;
      req.note = "port not running";
    end
  endfunction

  // Requests still unanswered at the release reach a running port. One that
  // was accepted before may still be parked behind its ID and leave after the
  // release, or may have left earlier and takes the error response.
  function void register_late();
    int count;
    count = 0;
    foreach (late[i]) begin
      trv_cpu_req req;
      trv_decode_e decoded;
      int target;
      bit parked;
      req = late[i];
      if (req.done) continue;
      count++;
      decoded = env.model.decode(req.addr, target);
      parked = req.addr_cycle != 0;
      env.sb.forget_request(req);
      req.exp_known = 0;
      req.exp_resp = `TRV_AXI_RESP_OKAY;
      req.exp_bytes.delete();
      req.exp_all_ones = 0;
      req.last_cpl = null;
      req.port = 0;
      env.sb.cpu_request(req);
      if (!parked) continue;
      env.sb.either_req.push_back(req);
      env.sb.either_resp.push_back((decoded == DEC_MEM) ? env.model.error_resp(victim) :
                                   `TRV_AXI_RESP_OKAY);
      env.sb.either_ones.push_back((decoded == DEC_MEM) ? env.model.active[victim].err_mode :
                                   !req.write);
    end
    $display("ctn_random: %0d of %0d queued requests reach port %0d after its release", count,
             late.size(), victim);
    late.delete();
  endfunction

  // Writes of the port received before the latest possible cutoff and not
  // yet seen on a master
  function bit writes_due(int port);
    for (int m = 0; m < MASTERS; m++) begin
      foreach (env.sb.wr_wait[m][port][i]) begin
        longint taken;
        taken = env.sb.wr_wait[m][port][i].tlp.last_cycle;
        if (taken != 0 && taken < t_high + 3) return 1;
      end
    end
    return 0;
  endfunction

  function void forget_rest(int port);
    env.sb.peer_wait[port].delete();
    env.sb.obw_wait[port].delete();
    env.sb.obr_wait[port].delete();
    env.sb.np_seen[port].delete();
    foreach (env.sb.obr_tag[port][i]) env.sb.obr_tag[port][i] = null;
    for (int pin = 0; pin < 4; pin++) begin
      env.sb.intx_wait[port][pin].delete();
      env.sb.intx_level[port][pin] = 0;
    end
  endfunction

  function int request_port(trv_cpu_req req);
    int target;
    trv_decode_e decoded;
    decoded = env.model.decode(req.addr, target);
    if (decoded == DEC_ROOT_HEADER || decoded == DEC_LOCAL) return -1;
    return target;
  endfunction

  // Link partner as at bring-up, with no credit return left over
  function void restore_link(int port);
    env.dll[port].pulled = 0;
    env.dll[port].return_due.delete();
    env.dll[port].return_class.delete();
    env.dll[port].return_data.delete();
    if (port == 1) env.dll[port].set_finite_credits(4, 40, 2, 2);
    else env.dll[port].txfc_inf = 6'h3F;
  endfunction

  static function byte_queue_t pattern(int seed, int count);
    byte_queue_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(pattern_byte(seed, i));
    return bytes;
  endfunction
endclass

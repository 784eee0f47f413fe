// ============================================================================
// trv_tb_tests_probe.svh : containment overlaps, commits and link flaps
// ============================================================================

class trv_tests_probe;
  trv_env        env;
  trv_tests_rand mix;
  trv_tests_rand second;

  // DLL of a victim keeps its link up this long after link_disable rises
  localparam int DOWN_DELAY     = 150;
  localparam int COMMIT_DELAY   = 300;

  // A pending COMMIT bit clears by the end of the second cycle after the
  // write, so the first read behind the write must already show it clear
  localparam int COMMIT_READS   = 1;

  // Rounds of the link flap test and its read latency, long enough that
  // reads of one link session are still out when the next one starts
  localparam int FLAP_ROUNDS    = 6;
  localparam int FLAP_LATENCY   = 1200;
  localparam int FLAP_B_LATENCY = 1000;
  localparam int FENCE_WRITES   = 4;

  // Requests each port owes when links are pulled together, and the
  // containment answer bound
  localparam int HUNG_READS     = 32;
  localparam int ALL_DOWN_READS = 8;
  localparam int ANSWER_LIMIT   = 100;

  // A hung drive takes more reads than it has tags, and each of them
  // times out after this many cycles
  localparam int HUNG_PERIOD     = 3000;
  localparam int OVER_TAGS       = 8;
  localparam int HEALTHY_READS   = 24;

  // One write held at memory this long while a port takes the split
  // completions of 32 reads of 512 bytes
  localparam int FLOOD_B_LATENCY = 500;
  localparam int FLOOD_READS     = 32;

  // Commits placed around a trigger of the committed port
  localparam int ALIGNED_ROUNDS = 9;

  // Commit checks
  int     commits;
  int     late_commits;
  longint worst_commit;
  bit     storm_stop;

  function new(trv_env env_handle);
    env = env_handle;
    mix = new(env_handle);
    second = new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "probe_multi_contain":  return 900000;
      "probe_commit_contain": return 600000;
      "probe_link_flap":      return 900000;
      default:                return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_probe tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "probe_multi_contain":  multi_contain();
      "probe_commit_contain": commit_contain();
      "probe_link_flap":      link_flap();
      default:                handled = 0;
    endcase
  endtask

  // ==========================================================================
  // probe_multi_contain
  // ==========================================================================
  // Two ports are contained within a few cycles of each other under the
  // random mix, each with its own trigger, while the other two keep
  // streaming. The DLL of the first victim holds its link up after
  // link_disable rises and then loses it, a surprise link-down while the
  // port is CONTAINING, which must not add to CAUSE or start a second
  // containment. Both ports are released together. Directed phases follow:
  // two links pulled in one cycle, all four pulled in one cycle, tag
  // exhaustion on a hung drive, and a completion flood on a port back from
  // containment.
  task multi_contain();
    longint took;
    int trigger_item;
    int offset;
    int first_kinds[5];
    int second_kinds[4];

    // The completion timeout is left out, because the reads its port hangs
    // on hold their IDs for 40000 cycles and park the other victim's
    // requests of those IDs beyond any answer bound the test could state.
    first_kinds = '{trv_tests_ctn::TRIG_FATAL, trv_tests_ctn::TRIG_NONFATAL, trv_tests_ctn::TRIG_MALFORMED,
                    trv_tests_ctn::TRIG_TXSTALL, trv_tests_ctn::TRIG_LINKDOWN};
    second_kinds = '{trv_tests_ctn::TRIG_FATAL, trv_tests_ctn::TRIG_NONFATAL,
                     trv_tests_ctn::TRIG_MALFORMED, trv_tests_ctn::TRIG_LINKDOWN};
    mix.victim = rand_range(0, PORTS - 1);
    second.victim = (mix.victim + rand_range(1, PORTS - 1)) % PORTS;
    mix.trigger_kind = first_kinds[rand_range(0, 4)];
    second.trigger_kind = second_kinds[rand_range(0, 3)];
    trigger_item = rand_range(300, 1200);
    offset = rand_range(0, 6);
    mix.setup(1);
    $display("probe_multi_contain: port %0d takes %s and port %0d takes %s %0d cycles later, after %0d requests",
             mix.victim, trv_tests_ctn::trigger_name(mix.trigger_kind), second.victim,
             trv_tests_ctn::trigger_name(second.trigger_kind), offset, trigger_item);

    arm_trigger(mix);
    arm_trigger(second);
    env.commit(4'((1 << mix.victim) | (1 << second.victim)), took);
    if (mix.trigger_kind != trv_tests_ctn::TRIG_LINKDOWN) env.dll[mix.victim].down_delay = DOWN_DELAY;

    fork
      mix.traffic(2400);
      mix.contain_and_release(trigger_item);
      begin
        while (mix.issued < trigger_item) env.cycles(1);
        mix.paused[second.victim] = 1;
        env.cycles(offset);
        second.issued = 1 << 30;
        second.contain_and_release(0);
        mix.paused[second.victim] = 0;
      end
      pull_while_containing(mix);
    join
    env.dll[mix.victim].down_delay = 0;
    mix.finish("probe_multi_contain");
    if (error_count > 0) return;

    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.cpl_error_pct = 0;
    env.sb.poison_pct = 0;
    foreach (env.mem[m]) begin
      env.mem[m].jitter = 60;
      env.mem[m].aw_ready_pct = 100;
      env.mem[m].w_ready_pct = 100;
      env.mem[m].ar_ready_pct = 100;
      env.mem[m].b_valid_pct = 100;
      env.mem[m].r_valid_pct = 100;
      env.mem[m].bresp_error_pct = 0;
      env.mem[m].rresp_error_pct = 0;
    end
    double_flush();
    if (error_count > 0) return;
    all_ports_down();
    if (error_count > 0) return;
    tag_exhaustion();
    completion_flood();
  endtask

  // --------------------------------------------------------------------------
  // Two links pulled in one cycle
  // --------------------------------------------------------------------------
  // Each of the two ports owes 32 reads of one beat that its device never
  // answers. Both are answered within 100 cycles of the link-down, while
  // the other two ports keep their DMA and s_axi traffic.
  task double_flush();
    int pair[2];
    trv_cpu_req reads[2][$];
    longint worst;
    bit saw_containing;
    int waited;

    pair[0] = rand_range(0, PORTS - 1);
    pair[1] = (pair[0] + rand_range(1, PORTS - 1)) % PORTS;
    $display("probe_multi_contain: ports %0d and %0d lose their links in one cycle with %0d reads owed each",
             pair[0], pair[1], HUNG_READS);
    foreach (pair[k]) begin
      env.sb.auto_respond[pair[k]] = 0;
      env.dll[pair[k]].tx_across_down = 1;
      for (int i = 0; i < HUNG_READS; i++) begin
        trv_cpu_req req;
        req = trv_cpu_req::make_read(8'(8'h40 + 8'(k) * 8'h20 + 8'(i)),
                                     48'(mem_window(pair[k])) + 48'h5_0000 + 48'(i) * 48'h40, 4);
        env.cpu_issue(req);
        reads[k].push_back(req);
      end
    end
    for (int p = 0; p < PORTS; p++)
      if (p != pair[0] && p != pair[1]) mix.ctn.port_traffic_queue(p, 24, 110 + p);
    waited = 0;
    while ((env.sb.np_seen[pair[0]].size() < HUNG_READS || env.sb.np_seen[pair[1]].size() < HUNG_READS) &&
           waited < 20000) begin
      env.cycles(1);
      waited++;
    end
    foreach (pair[k])
      tb_check(env.sb.np_seen[pair[k]].size() == HUNG_READS,
               $sformatf("port %0d sent %0d of its %0d reads", pair[k], env.sb.np_seen[pair[k]].size(),
                         HUNG_READS));

    // Pull both at one edge
    foreach (pair[k]) begin
      mix.ctn.link_fall[pair[k]] = 0;
      env.dll[pair[k]].pulled = 1;
      env.sb.intx_cleared[pair[k]] = 1;
      mix.ctn.owe_error(pair[k]);
    end
    env.cycles(4);
    tb_check(mix.ctn.link_fall[pair[0]] == mix.ctn.link_fall[pair[1]] && mix.ctn.link_fall[pair[0]] != 0,
             $sformatf("links fell at cycles %0d and %0d", mix.ctn.link_fall[pair[0]],
                       mix.ctn.link_fall[pair[1]]));
    env.cycles(ANSWER_LIMIT + 200);

    worst = 0;
    foreach (pair[k]) begin
      foreach (reads[k][i]) begin
        longint answered;
        if (!reads[k][i].done) begin
          tb_error($sformatf("port %0d read %0d (id %02x) not answered %0d cycles after its link-down",
                             pair[k], i, reads[k][i].id, cycle - mix.ctn.link_fall[pair[k]]));
          continue;
        end
        answered = reads[k][i].resp_cycle - mix.ctn.link_fall[pair[k]];
        if (answered > worst) worst = answered;
        tb_check(answered <= ANSWER_LIMIT,
                 $sformatf("port %0d read %0d (id %02x) answered %0d cycles after its link-down", pair[k],
                           i, reads[k][i].id, answered));
      end
    end
    figure("probe_multi_contain.double_flush", real'(worst), "cycles",
           $sformatf("(2 x %0d reads answered, limit %0d)", HUNG_READS, ANSWER_LIMIT));

    foreach (pair[k]) begin
      mix.ctn.wait_contained(pair[k], 4000, saw_containing);
      mix.ctn.check_contained_regs(pair[k], 6'(1 << trv_tests_ctn::TRIG_LINKDOWN), 0);
      mix.ctn.forget_port(pair[k]);
      mix.restore_link(pair[k]);
    end
    foreach (pair[k]) begin
      mix.ctn.release_port(pair[k]);
      env.sb.auto_respond[pair[k]] = 1;
      env.sb.intx_cleared[pair[k]] = 0;
      mix.ctn.port_traffic_queue(pair[k], 8, 120 + k);
    end
    env.drain(60000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // --------------------------------------------------------------------------
  // Every link pulled in one cycle
  // --------------------------------------------------------------------------
  // DMA writes and reads are in flight on all four ports and each port owes
  // s_axi reads. Writes taken before the cutoff must still reach memory,
  // every s_axi read is answered once with the error response, and all
  // four ports come back.
  task all_ports_down();
    trv_cpu_req reads[PORTS][$];
    longint fall;
    longint worst;
    bit saw_containing;
    int waited;
    bit due;

    $display("probe_multi_contain: every link pulled in one cycle");
    for (int p = 0; p < PORTS; p++) begin
      env.sb.auto_respond[p] = 0;
      env.dll[p].tx_across_down = 1;
      for (int i = 0; i < ALL_DOWN_READS; i++) begin
        trv_cpu_req req;
        req = trv_cpu_req::make_read(8'(8'h80 + 8'(p) * 8'h10 + 8'(i)),
                                     48'(mem_window(p)) + 48'h6_0000 + 48'(i) * 48'h40, 4 << (i % 4));
        env.cpu_issue(req);
        reads[p].push_back(req);
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int n = 0; n < 12; n++) begin
        bit [63:0] addr;
        addr = DMA_BASE + (64'(p) << 24) + 64'hA0_0000 + 64'(n) * 64'h800;
        env.ib_send(p, trv_tlp::mem_write(addr + 64'h20, trv_tests_rand::pattern(200 + 16 * p + n, 256),
                                          device_rid(p), env.tag(p)));
        if (n % 3 == 0)
          env.ib_send(p, trv_tlp::mem_read(addr + 64'h400, 512, device_rid(p), env.tag(p)));
      end
    end
    waited = 0;
    while (waited < 20000) begin
      bit all_sent;
      all_sent = 1;
      for (int p = 0; p < PORTS; p++) all_sent &= env.sb.np_seen[p].size() == ALL_DOWN_READS;
      if (all_sent) break;
      env.cycles(1);
      waited++;
    end
    env.cycles(rand_range(0, 150));

    for (int p = 0; p < PORTS; p++) begin
      mix.ctn.link_fall[p] = 0;
      env.dll[p].pulled = 1;
      env.sb.intx_cleared[p] = 1;
      mix.ctn.owe_error(p);
    end
    env.cycles(4);
    fall = mix.ctn.link_fall[0];
    for (int p = 1; p < PORTS; p++)
      tb_check(mix.ctn.link_fall[p] == fall, $sformatf("port %0d link fell at %0d, port 0 at %0d", p,
                                                       mix.ctn.link_fall[p], fall));

    // Writes taken before the cutoff still reach memory
    waited = 0;
    do begin
      due = 0;
      for (int p = 0; p < PORTS; p++) begin
        for (int m = 0; m < MASTERS; m++) begin
          foreach (env.sb.wr_wait[m][p][i]) begin
            longint taken;
            taken = env.sb.wr_wait[m][p][i].tlp.last_cycle;
            if (taken != 0 && taken < fall + 3) due = 1;
          end
        end
      end
      if (due) begin
        env.cycles(8);
        waited += 8;
      end
    end while (due && waited < 4000);
    env.cycles(100);
    for (int p = 0; p < PORTS; p++) env.sb.contain_port(p, fall, fall);

    worst = 0;
    for (int p = 0; p < PORTS; p++) begin
      foreach (reads[p][i]) begin
        if (!reads[p][i].done) begin
          tb_error($sformatf("port %0d read %0d (id %02x) never answered after every link fell", p, i,
                             reads[p][i].id));
          continue;
        end
        if (reads[p][i].resp_cycle - fall > worst) worst = reads[p][i].resp_cycle - fall;
      end
    end
    figure("probe_multi_contain.all_down_flush", real'(worst), "cycles",
           $sformatf("(4 x %0d reads answered, limit %0d)", ALL_DOWN_READS, ANSWER_LIMIT));
    tb_check(worst <= ANSWER_LIMIT,
             $sformatf("reads owed by the four ports answered %0d cycles after the link-down", worst));

    for (int p = 0; p < PORTS; p++) begin
      mix.ctn.wait_contained(p, 4000, saw_containing);
      mix.ctn.check_contained_regs(p, 6'(1 << trv_tests_ctn::TRIG_LINKDOWN), 0);
      mix.ctn.forget_port(p);
      mix.restore_link(p);
    end
    for (int p = 0; p < PORTS; p++) begin
      mix.ctn.release_port(p);
      env.sb.auto_respond[p] = 1;
      env.sb.intx_cleared[p] = 0;
      mix.ctn.port_traffic_queue(p, 8, 130 + p);
    end
    env.drain(60000);
    env.sb.report_ghosts();
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Enables the chosen trigger with the short timers of the random tests
  task arm_trigger(trv_tests_rand victim_tests);
    int port;
    int kind;
    port = victim_tests.victim;
    kind = victim_tests.trigger_kind;
    if (kind == trv_tests_ctn::TRIG_CTO)
      env.reg_write(port_reg(port, REG_COMPLETION_TIMEOUT), 32'(trv_tests_rand::RANDOM_TIMEOUT));
    if (kind == trv_tests_ctn::TRIG_TXSTALL)
      env.reg_write(port_reg(port, REG_STALL_TIMEOUT), 32'(trv_tests_rand::RANDOM_STALL));
    if (kind != trv_tests_ctn::TRIG_LINKDOWN)
      env.reg_write(port_reg(port, REG_TRIG_EN), 32'(1 << kind));
    victim_tests.ctn.start_monitor();
    env.dll[port].tx_across_down = 1;
  endtask

  // Surprise link-down of a port that is CONTAINING with its link still up
  task pull_while_containing(trv_tests_rand victim_tests);
    int port;
    int state;
    bit [5:0] cause;
    port = victim_tests.victim;
    if (victim_tests.trigger_kind == trv_tests_ctn::TRIG_LINKDOWN) return;
    while (env.dll[port].vif.link_disable !== 1'b1) env.cycles(1);
    env.cycles(rand_range(10, 60));
    if (!env.dll[port].link_up) return;
    victim_tests.ctn.link_fall[port] = 0;
    env.dll[port].pulled = 1;
    $display("probe: port %0d link pulled at cycle %0d while CONTAINING", port, cycle);
    env.cycles(20);
    victim_tests.ctn.port_status(port, state, cause);
    tb_check(state != trv_tests_ctn::STATE_RUNNING,
             $sformatf("port %0d RUNNING after its link was pulled while CONTAINING", port));
    tb_check(cause == 6'(1 << victim_tests.trigger_kind),
             $sformatf("port %0d CAUSE %02x after a link-down while CONTAINING, expected %02x", port,
                       cause, 6'(1 << victim_tests.trigger_kind)));
  endtask

  // --------------------------------------------------------------------------
  // Tag exhaustion on a hung drive
  // --------------------------------------------------------------------------
  // The drive of one port stops answering with its link up and its
  // completion timeout trigger off. Software sends it 40 reads, eight more
  // than it has tags, and then reads of the other ports with IDs that owe
  // it nothing. Those reads must not wait for its timeouts. The 32 reads
  // that hold tags time out with the error response, the device then
  // answers again, and the eight that waited for a tag are answered
  // normally. The completions of the timed-out tags arrive late, half of
  // them while their tags are reused, and every one is unexpected.
  task tag_exhaustion();
    int port;
    longint took;
    trv_cpu_req hung[$];
    trv_cpu_req healthy[$];
    trv_ob_read timed_out[$];
    longint slowest;
    bit [31:0] count;
    int waited;
    int done;
    int late;

    port = rand_range(0, PORTS - 1);
    $display("probe_multi_contain: port %0d hangs with %0d reads for its %0d tags", port, 32 + OVER_TAGS, 32);
    env.reg_write(port_reg(port, REG_COMPLETION_TIMEOUT), 32'(HUNG_PERIOD));
    env.reg_write(port_reg(port, REG_TRIG_EN), 32'd0);
    env.commit(4'(1 << port), took);
    env.reg_write(port_reg(port, REG_CNT_UNEXP_CPL), 32'd0);
    env.sb.split_pct = 30;
    env.sb.auto_respond[port] = 0;

    for (int i = 0; i < 32 + OVER_TAGS; i++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_read(8'(8'h20 + 8'(i)), 48'(mem_window(port)) + 48'h8_0000 + 48'(i) * 48'h40, 4);
      env.cpu_issue(req);
      hung.push_back(req);
    end
    for (int j = 0; j < HEALTHY_READS; j++) begin
      trv_cpu_req req;
      int other;
      other = (port + 1 + j % (PORTS - 1)) % PORTS;
      req = trv_cpu_req::make_read(8'(8'h60 + 8'(j)), 48'(mem_window(other)) + 48'h9_0000 + 48'(j) * 48'h1000,
                                   64);
      env.cpu_issue(req);
      healthy.push_back(req);
    end

    // The first 32 reach the drive, and time out
    waited = 0;
    while (env.sb.np_seen[port].size() < 32 && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.sb.np_seen[port].size() == 32,
             $sformatf("port %0d sent %0d reads to its hung drive, expected one for each of 32 tags", port,
                       env.sb.np_seen[port].size()));
    while (env.sb.np_seen[port].size() > 0) begin
      trv_ob_read read;
      read = env.sb.np_seen[port].pop_front();
      read.req.exp_known = 1;
      read.req.exp_resp = env.model.error_resp(port);
      read.req.exp_all_ones = env.model.active[port].err_mode;
      read.req.note = "completion timeout";
      timed_out.push_back(read);
    end
    env.cycles(HUNG_PERIOD / 2);

    // Reads of the other ports do not wait for the hung drive
    done = 0;
    foreach (healthy[j]) done += healthy[j].done;
    tb_check(done == HEALTHY_READS,
             $sformatf("%0d of %0d reads of the other ports answered %0d cycles after they were issued, beside the hung port %0d",
                       done, HEALTHY_READS, cycle - healthy[0].issue_cycle, port));

    waited = 0;
    do begin
      done = 0;
      foreach (timed_out[i]) done += timed_out[i].req.done;
      env.cycles(8);
      waited += 8;
    end while (done < 32 && waited < 4 * HUNG_PERIOD);
    tb_check(done == 32, $sformatf("%0d of the 32 reads holding tags answered by their timeout", done));
    foreach (timed_out[i]) begin
      trv_cpu_req req;
      req = timed_out[i].req;
      tb_check(!req.done || (req.resp_cycle - req.addr_cycle >= longint'(HUNG_PERIOD)),
               $sformatf("read id %02x timed out %0d cycles after its address, period %0d", req.id,
                         req.resp_cycle - req.addr_cycle, HUNG_PERIOD));
      mix.ctn.drop_read(port, timed_out[i]);
    end

    // Late completions, half before and half after the waiting reads go out
    env.sb.auto_respond[port] = 1;
    late = 0;
    while (late < 16) late_completion(port, timed_out[late++]);
    waited = 0;
    while (env.sb.obr_wait[port].size() > 0 && waited < 4 * HUNG_PERIOD) begin
      env.cycles(1);
      waited++;
      if (waited % 100 == 0 && late < 32) late_completion(port, timed_out[late++]);
    end
    tb_check(env.sb.obr_wait[port].size() == 0,
             $sformatf("port %0d answered %0d of the %0d reads that waited for a tag", port,
                       OVER_TAGS - env.sb.obr_wait[port].size(), OVER_TAGS));
    while (late < 32) late_completion(port, timed_out[late++]);
    env.drain(40000);
    slowest = 0;
    foreach (healthy[j])
      if (healthy[j].done && healthy[j].resp_cycle - healthy[j].issue_cycle > slowest)
        slowest = healthy[j].resp_cycle - healthy[j].issue_cycle;
    figure("probe_multi_contain.healthy_beside_hung", real'(slowest), "cycles",
           $sformatf("(slowest read of the other ports, at most %0d expected, timeout %0d)", HUNG_PERIOD / 2,
                     HUNG_PERIOD));
    foreach (hung[i]) tb_check(hung[i].done, $sformatf("read id %02x to the hung port never answered", hung[i].id));
    env.reg_read(port_reg(port, REG_CNT_UNEXP_CPL), count);
    tb_check(count == 32, $sformatf("port %0d counted %0d unexpected completions, 32 arrived late", port, count));
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // The answer of a timed-out read, as its drive would send it late
  function void late_completion(int port, trv_ob_read read);
    byte_queue_t bytes;
    if (read.sent == null) return;
    for (int b = 0; b < 4; b++) bytes.push_back(8'(8'hA0 + b));
    env.sb.inject(port, trv_tlp::completion(read.sent, device_rid(port), `TRV_CPL_SC, 4,
                                            7'(read.sent.addr[6:0]), bytes));
  endfunction

  // --------------------------------------------------------------------------
  // Completion flood behind a slow write
  // --------------------------------------------------------------------------
  // A port just back from containment writes once, and the B of that write
  // takes 500 cycles. Its 32 tags then carry reads of 512 bytes, each
  // answered in eight completions of 64 bytes, which must all wait for the
  // write. The link must deliver them without the completion queue running
  // out of room, and every read is answered after the B.
  task completion_flood();
    int port;
    trv_cpu_req reads[$];
    trv_tlp write;
    longint b_seen;
    int waited;
    int answered;

    port = rand_range(0, PORTS - 1);
    $display("probe_multi_contain: port %0d takes %0d split reads behind a write held %0d cycles", port,
             FLOOD_READS, FLOOD_B_LATENCY);
    foreach (env.mem[m]) begin
      env.mem[m].b_latency = FLOOD_B_LATENCY;
      env.mem[m].jitter = 0;
    end
    env.sb.split_pct = 100;
    write = trv_tlp::mem_write(DMA_BASE + (64'(port) << 24) + 64'hE0_0000, trv_tests_rand::pattern(400, 64),
                               device_rid(port), env.tag(port));
    env.ib_send(port, write);
    waited = 0;
    while (write.last_cycle == 0 && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    env.cycles(50);
    for (int i = 0; i < FLOOD_READS; i++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_read(8'(8'hC0 + 8'(i)), 48'(mem_window(port)) + 48'h7_0000 + 48'(i) * 48'h1000,
                                   512);
      env.cpu_issue(req);
      reads.push_back(req);
    end
    waited = 0;
    do begin
      answered = 0;
      foreach (reads[i]) answered += reads[i].done;
      env.cycles(16);
      waited += 16;
    end while (answered < FLOOD_READS && waited < FLOOD_B_LATENCY + 20000);
    tb_check(answered == FLOOD_READS,
             $sformatf("port %0d answered %0d of %0d split reads", port, answered, FLOOD_READS));
    b_seen = 0;
    foreach (env.sb.wr_hist[port][i])
      if (env.sb.wr_hist[port][i].tlp == write && env.sb.wr_hist[port][i].seen != null)
        b_seen = env.sb.wr_hist[port][i].seen.b_cycle;
    tb_check(b_seen != 0, "the held write never had its B");
    foreach (reads[i])
      tb_check(!reads[i].done || reads[i].first_resp_cycle > b_seen,
               $sformatf("port %0d read %0d answered at %0d, before the B of the write at %0d", port, i,
                         reads[i].first_resp_cycle, b_seen));

    foreach (env.mem[m]) begin
      env.mem[m].b_latency = 300;
      env.mem[m].jitter = 60;
    end
    env.drain(40000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // probe_commit_contain
  // ==========================================================================
  // Commits of the running ports follow each other under the random mix
  // while one port is contained. Its DLL keeps the link up after
  // link_disable rises, and during that time the contained port itself is
  // committed together with a running one. Every commit must be done by the
  // first COMMIT read behind its write, and the commit of the CONTAINING
  // port must not release it.
  task commit_contain();
    longint took;
    int trigger_item;
    int kinds[4];

    kinds = '{trv_tests_ctn::TRIG_FATAL, trv_tests_ctn::TRIG_NONFATAL,
              trv_tests_ctn::TRIG_MALFORMED, trv_tests_ctn::TRIG_LINKDOWN};
    mix.victim = rand_range(0, PORTS - 1);
    mix.trigger_kind = kinds[rand_range(0, 3)];
    trigger_item = rand_range(300, 600);
    mix.setup(1);
    $display("probe_commit_contain: port %0d takes %s after %0d requests", mix.victim,
             trv_tests_ctn::trigger_name(mix.trigger_kind), trigger_item);
    arm_trigger(mix);
    env.commit(4'(1 << mix.victim), took);
    env.dll[mix.victim].down_delay = COMMIT_DELAY;

    storm_stop = 0;
    fork
      begin
        mix.traffic(2400);
        storm_stop = 1;
      end
      begin
        mix.contain_and_release(trigger_item);
        aligned_rounds();
      end
      commit_storm();
      commit_containing();
    join
    env.dll[mix.victim].down_delay = 0;
    figure("probe_commit_contain.worst_commit", real'(worst_commit), "cycles",
           "(write to COMMIT until its bits read clear)");
    $display("probe_commit_contain: %0d commits, %0d still pending at the first read", commits,
             late_commits);
    tb_check(commits > 4, $sformatf("only %0d commits ran beside the traffic", commits));
    mix.finish("probe_commit_contain");
  endtask

  // The port committed with another one while an error message or a
  // malformed TLP of its own arrives, with its eop taken from the cycle of
  // the commit pulse to some 15 cycles after it. It must be contained every
  // time.
  task aligned_rounds();
    longint took;
    int kinds[3];
    kinds = '{trv_tests_ctn::TRIG_FATAL, trv_tests_ctn::TRIG_NONFATAL, trv_tests_ctn::TRIG_MALFORMED};
    if (error_count > 0) return;
    env.reg_write(port_reg(mix.victim, REG_TRIG_EN),
                  32'((1 << kinds[0]) | (1 << kinds[1]) | (1 << kinds[2])));
    env.commit(4'(1 << mix.victim), took);
    for (int round = 0; round < ALIGNED_ROUNDS; round++) begin
      mix.trigger_kind = kinds[round % 3];
      aligned_round(round);
      if (error_count > 0) break;
    end
  endtask

  task aligned_round(int delay);
    int port;
    int other;
    int waited;
    longint write_done;
    port = mix.victim;
    other = (port + 2) % PORTS;
    mix.paused[port] = 1;
    waited = 0;
    while (!env.dll[port].rx_idle() && waited < 20000) begin
      env.cycles(1);
      waited++;
    end
    write_done = 0;
    fork
      timed_commit(4'((1 << port) | (1 << other)), 4'(1 << other), "beside a trigger of its port");
      begin
        // Setup phase of this COMMIT write
        while (!(env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b0 && env.apb.vif.pwrite === 1'b1 &&
                 env.apb.vif.paddr == 16'(REG_COMMIT) && env.apb.vif.pwdata[port] === 1'b1))
          env.cycles(1);
        fork
          begin
            while (!(env.apb.vif.penable === 1'b1 && env.apb.vif.pready === 1'b1)) env.cycles(1);
            write_done = cycle;
          end
        join_none
        env.cycles(delay);
        mix.contain_and_release(0);
      end
    join
    $display("probe_commit_contain: %s taken %0d cycles from the COMMIT write",
             trv_tests_ctn::trigger_name(mix.trigger_kind), mix.t_low - write_done);
  endtask

  // Unchanged shadow sets of running ports committed at random gaps
  task commit_storm();
    while (!storm_stop) begin
      bit [PORTS-1:0] mask;
      env.cycles(rand_range(20, 400));
      if (storm_stop) break;
      mask = 4'(rand_range(1, 15)) & ~4'(1 << mix.victim);
      if (mask == 0) continue;
      timed_commit(mask, mask, "beside the containment");
    end
  endtask

  // The contained port committed with one running port, while CONTAINING
  task commit_containing();
    int port;
    int other;
    int state;
    int after;
    bit [5:0] cause;
    bit [31:0] value;
    port = mix.victim;
    other = (port + 1) % PORTS;
    while (env.dll[port].vif.link_disable !== 1'b1) env.cycles(1);
    env.cycles(rand_range(5, 80));
    mix.ctn.port_status(port, state, cause);
    $display("probe_commit_contain: port %0d committed in state %0d, link_up %0d, at cycle %0d", port,
             state, env.dll[port].link_up, cycle);
    timed_commit(4'((1 << port) | (1 << other)), 4'(1 << other), "of a port leaving RUNNING");
    mix.ctn.port_status(port, after, cause);
    tb_check(after != trv_tests_ctn::STATE_RUNNING,
             $sformatf("port %0d RUNNING after a commit in state %0d, before CONTAINED", port, state));
    env.reg_read(port_reg(port, REG_LINK_CTRL), value);
    tb_check(value[0] == 1'b0, $sformatf("port %0d LINK_CTRL.EN set after its commit while contained", port));
  endtask

  // Write COMMIT, check the bound at the first read behind it, then wait
  // for the bits as software does
  task timed_commit(bit [PORTS-1:0] mask, bit [PORTS-1:0] model_mask, string when);
    bit [31:0] pending;
    longint written;
    int polls;
    env.reg_write(REG_COMMIT, 32'(mask));
    written = cycle;
    commits++;
    polls = 0;
    do begin
      env.reg_read(REG_COMMIT, pending);
      polls++;
      if (polls == COMMIT_READS && (pending & 32'(mask)) != 0) begin
        late_commits++;
        tb_error($sformatf("commit of ports %b %s still pending %0d cycles after the write (COMMIT reads %b)",
                           mask, when, cycle - written, pending[PORTS-1:0]));
      end
    end while ((pending & 32'(mask)) != 0 && polls < 2000);
    tb_check((pending & 32'(mask)) == 0,
             $sformatf("commit of ports %b %s never completed", mask, when));
    if (cycle - written > worst_commit) worst_commit = cycle - written;
    for (int p = 0; p < PORTS; p++)
      if (model_mask[p]) env.model.commit(p, env.dll[p].link_up);
  endtask

  // ==========================================================================
  // probe_link_flap
  // ==========================================================================
  // One port loses its link again and again under the random mix, each
  // time released as soon as it reads CONTAINED, some rounds right after the
  // previous release. Memory reads take long enough that reads of one link
  // session are still on m_axi when the next session starts, and no ARID
  // may be presented again while its read is outstanding. Each link-down
  // comes right behind writes to a fence page, which the port reads back
  // as soon as it runs again, while their B responses may still be due.
  task link_flap();
    int item;
    mix.victim = rand_range(0, PORTS - 1);
    mix.trigger_kind = trv_tests_ctn::TRIG_LINKDOWN;
    mix.setup(0);
    foreach (env.mem[m]) begin
      env.mem[m].r_latency = FLAP_LATENCY;
      env.mem[m].b_latency = FLAP_B_LATENCY;
      env.mem[m].jitter = 400;
      env.mem[m].unique_arid = 1;
    end
    arm_trigger(mix);
    $display("probe_link_flap: port %0d loses its link %0d times", mix.victim, FLAP_ROUNDS);

    fork
      mix.traffic(2400);
      begin
        item = 150;
        for (int round = 0; round < FLAP_ROUNDS; round++) begin
          longint start_cycle;
          start_cycle = cycle;
          while (mix.issued < item && mix.issued < 2400) env.cycles(1);
          fence_writes(round);
          mix.contain_and_release(0);
          fence_reads(round);
          $display("probe_link_flap: round %0d done at cycle %0d, %0d cycles", round, cycle,
                   cycle - start_cycle);
          item = mix.issued + (chance(40) ? 0 : rand_range(20, 250));
          if (error_count > 0) break;
        end
      end
    join
    mix.finish("probe_link_flap");
    env.sb.report_ghosts();
    foreach (env.mem[m])
      tb_check(env.mem[m].arid_reuse_faults == 0,
               $sformatf("m_axi%0d presented %0d ARIDs of reads still outstanding", m,
                         env.mem[m].arid_reuse_faults));
  endtask

  function bit [63:0] fence_page(int round);
    return DMA_BASE + (64'(mix.victim) << 24) + 64'hC0_0000 + 64'(round) * 64'h1000;
  endfunction

  // Writes whose eop is taken just before the link-down
  task fence_writes(int round);
    trv_tlp writes[$];
    int waited;
    bit taken;
    for (int k = 0; k < FENCE_WRITES; k++) begin
      trv_tlp tlp;
      tlp = trv_tlp::mem_write(fence_page(round) + 64'(k) * 64'h100,
                               trv_tests_rand::pattern(300 + 8 * round + k, 256), device_rid(mix.victim),
                               env.tag(mix.victim));
      env.ib_send(mix.victim, tlp);
      writes.push_back(tlp);
    end
    waited = 0;
    do begin
      taken = 1;
      foreach (writes[k]) taken &= writes[k].last_cycle != 0;
      if (!taken) begin
        env.cycles(1);
        waited++;
      end
    end while (!taken && waited < 20000);
    tb_check(taken, $sformatf("fence writes of round %0d never left the DLL model", round));
  endtask

  // The fence page read back in the next link session, and a flush
  function void fence_reads(int round);
    for (int k = 0; k < FENCE_WRITES; k += 2)
      env.ib_send(mix.victim, trv_tlp::mem_read(fence_page(round) + 64'(k) * 64'h100, 512,
                                                device_rid(mix.victim), env.tag(mix.victim)));
    env.ib_send(mix.victim, trv_tlp::mem_read(fence_page(round), 0, device_rid(mix.victim),
                                              env.tag(mix.victim)));
  endfunction
endclass

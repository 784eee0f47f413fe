// ============================================================================
// trv_tb_tests_ctn4.svh : flush answers that share R
// ============================================================================

class trv_tests_ctn4;
  trv_env       env;
  trv_tests_ctn ctn;
  trv_tests_out out;

  localparam int TAGS         = 32;
  localparam int R_BUDGET     = 64;
  localparam int ANSWER_LIMIT = 100;
  localparam int ANSWER_WAIT  = 2000;

  // Port 1 answers one long narrow read while port 2 and then port 1 are
  // pulled, each with reads of a drive that stopped answering
  localparam int       LONG_PORT      = 1;
  localparam int       FIRST_PORT     = 2;
  localparam int       LONG_HUNG      = 16;
  localparam bit [7:0] LONG_ID        = 8'h10;
  localparam int       LONG_BEATS     = R_BUDGET - LONG_HUNG;
  localparam int       PULL_AT_BEAT   = 10;
  localparam int       OFFSETS[4]     = '{5, 15, 30, 60};
  localparam int       PAUSE_OFFSET   = 15;
  localparam int       PAUSE_AT       = 4;
  localparam int       PAUSE_CYCLES   = 6;
  localparam int       DRIVE_DELAY    = 200;

  // One port holds a full R budget in 32 reads
  localparam int       FLUSH_PORT     = 1;
  localparam int       WIDE_BEATS     = R_BUDGET - (TAGS - 1);

  localparam bit [47:0] HUNG_AREA     = 48'h22_0000;
  localparam bit [47:0] LONG_AREA     = 48'h26_0000;
  localparam bit [47:0] AFTER_AREA    = 48'h3E_0000;

  string test_name;

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env_handle);
    out = new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "ctn_paused_port_contained": return 120000;
      "ctn_multi_beat_flush":      return 60000;
      "ctn_four_ports_at_once":    return 60000;
      default:                     return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_ctn4 tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    test_name = name;
    case (name)
      "ctn_paused_port_contained": paused_port_contained();
      "ctn_multi_beat_flush":      multi_beat_flush();
      "ctn_four_ports_at_once":    four_ports_at_once();
      default:                     handled = 0;
    endcase
  endtask

  // ==========================================================================
  // ctn_paused_port_contained
  // ==========================================================================
  // A read of 384 bytes of port 1 in 48 beats of 8 bytes is on R. Port 2
  // holds 32 reads and port 1 another 16 that their drives never answer.
  // Port 2 is pulled 10 beats into the long answer, so its flush answers
  // pause it, and port 1 is pulled 5, 15, 30 or 60 cycles later, one round
  // each. The last round holds RREADY low for 6 cycles inside the pause.
  // The drive answers the long read after 200 cycles, once the other reads
  // are out. Every read is answered once with a whole burst, the long one
  // with its data, the others with the error response of their port, and
  // both ports reach CONTAINED.
  task paused_port_contained();
    bit finished;
    start();
    env.sb.resp_delay_min = DRIVE_DELAY;
    env.sb.resp_delay_max = DRIVE_DELAY;
    foreach (OFFSETS[k]) begin
      paused_round(OFFSETS[k], 0, finished);
      if (!finished) return;
    end
    paused_round(PAUSE_OFFSET, 1, finished);
  endtask

  task paused_round(int offset, bit pause, output bit finished);
    trv_cpu_req first_reads[$];
    trv_cpu_req long_hung[$];
    trv_cpu_req long_read;
    trv_ob_read long_entry;
    longint first_fall;
    longint long_fall;
    longint slack;
    int inside_count;
    string round_name;

    finished = 0;
    round_name = $sformatf("o%0d", offset);
    if (pause) round_name = {round_name, "_paused"};
    $display("%s: port %0d pulled %0d cycles after port %0d, RREADY %s", test_name, LONG_PORT, offset, FIRST_PORT,
             pause ? string'("low in the pause") : string'("high"));
    env.sb.auto_respond[FIRST_PORT] = 0;
    env.sb.auto_respond[LONG_PORT] = 0;

    // Long narrow read, answered by the drive
    long_read = new();
    long_read.write = 0;
    long_read.id = LONG_ID;
    long_read.addr = 48'(mem_window(LONG_PORT)) + LONG_AREA;
    long_read.size = 3'd3;
    long_read.len = 8'(LONG_BEATS - 1);
    env.cpu_issue(long_read);
    ctn.wait_requests(LONG_PORT, 1);
    long_entry = null;
    foreach (env.sb.np_seen[LONG_PORT][i])
      if (env.sb.np_seen[LONG_PORT][i].req == long_read) long_entry = env.sb.np_seen[LONG_PORT][i];
    tb_check(long_entry != null, $sformatf("long read of port %0d never reached its drive", LONG_PORT));
    if (long_entry == null) return;
    env.sb.respond(LONG_PORT, long_entry);

    // Reads the drives keep. Those of port 1 come after the long read
    // because each port answers its reads in request order.
    for (int i = 0; i < TAGS; i++) first_reads.push_back(hung_read(FIRST_PORT, 8'(8'h40 + i), i));
    for (int i = 0; i < LONG_HUNG; i++) long_hung.push_back(hung_read(LONG_PORT, 8'(8'h60 + i), i));
    ctn.wait_requests(FIRST_PORT, TAGS);
    ctn.wait_requests(LONG_PORT, LONG_HUNG + 1);
    tb_check(long_read.first_resp_cycle == 0,
             $sformatf("long read answered from %0d, before the reads behind it were sent", long_read.first_resp_cycle));

    // Port 2 pulled inside the long answer
    wait_beats(long_read, PULL_AT_BEAT);
    if (long_read.rdata.size() < PULL_AT_BEAT) return;
    pull(FIRST_PORT);
    wait_fall(FIRST_PORT, first_fall);

    // RREADY low while the flush answers of port 2 wait
    slack = 0;
    if (pause) begin
      fork
        begin
          env.cycles(PAUSE_AT);
          env.cpu.ready_pct = 0;
          env.cycles(PAUSE_CYCLES);
          env.cpu.ready_pct = 100;
        end
      join_none
      slack = longint'(PAUSE_CYCLES) + 1;
    end

    // Port 1 pulled with its long answer still owed or in progress
    while (cycle < first_fall + longint'(offset)) env.cycles(1);
    pull(LONG_PORT);
    wait_fall(LONG_PORT, long_fall);

    // Every read answered, the flush answers within the bound
    foreach (first_reads[i]) out.wait_done(first_reads[i], ANSWER_WAIT);
    foreach (long_hung[i]) out.wait_done(long_hung[i], ANSWER_WAIT);
    out.wait_done(long_read, ANSWER_WAIT);
    foreach (first_reads[i]) check_flushed(first_reads[i], FIRST_PORT, first_fall, slack);
    foreach (long_hung[i]) check_flushed(long_hung[i], LONG_PORT, long_fall, slack);
    if (!long_read.done) return;
    inside_count = 0;
    foreach (first_reads[i]) inside_count += first_reads[i].done && first_reads[i].resp_cycle < long_read.resp_cycle;
    foreach (long_hung[i]) inside_count += long_hung[i].done && long_hung[i].resp_cycle < long_read.resp_cycle;
    $display("%s: long answer from %0d to %0d, port %0d pulled at %0d and port %0d at %0d, %0d flush answers inside",
             test_name, long_read.first_resp_cycle, long_read.resp_cycle, FIRST_PORT, first_fall, LONG_PORT, long_fall,
             inside_count);
    figure($sformatf("%s.%s_inside", test_name, round_name), real'(inside_count), "reads",
           $sformatf("(of %0d flush answers, before the last of %0d beats)", TAGS + LONG_HUNG, LONG_BEATS));
    figure($sformatf("%s.%s_p%0d_last", test_name, round_name, FIRST_PORT),
           real'(last_answer(first_reads) - first_fall), "cycles", $sformatf("(after its link-down, target at most %0d)",
           ANSWER_LIMIT));
    figure($sformatf("%s.%s_p%0d_last", test_name, round_name, LONG_PORT),
           real'(last_answer(long_hung) - long_fall), "cycles", $sformatf("(after its link-down, target at most %0d)",
           ANSWER_LIMIT));
    ctn.check_quiet(FIRST_PORT, first_fall);
    ctn.check_quiet(LONG_PORT, long_fall);

    // Both ports contained, released and used again
    release_pulled(FIRST_PORT);
    release_pulled(LONG_PORT);
    finished = 1;
  endtask

  function longint last_answer(trv_cpu_req reqs[$]);
    longint last;
    last = 0;
    foreach (reqs[i]) if (reqs[i].done && reqs[i].resp_cycle > last) last = reqs[i].resp_cycle;
    return last;
  endfunction

  // Returns once the read has taken that many R beats
  task wait_beats(trv_cpu_req req, int beats);
    int waited;
    waited = 0;
    while (req.rdata.size() < beats && !req.done && waited < ANSWER_WAIT) begin
      env.cycles(1);
      waited++;
    end
    tb_check(req.rdata.size() >= beats,
             $sformatf("read id %02x at %h took %0d R beats in %0d cycles, %0d awaited", req.id, req.addr,
                       req.rdata.size(), waited, beats));
  endtask

  // ==========================================================================
  // ctn_multi_beat_flush
  // ==========================================================================
  // Port 1 holds 31 reads of one beat and one read of 33 beats of 8 bytes,
  // its whole R budget of 64 beats, and its drive never answers. ERR_FATAL
  // and, in a second round, a surprise link-down contain the port. The last
  // RLAST of the flush must come within 100 cycles of the trigger.
  task multi_beat_flush();
    longint took;
    start();
    env.reg_write(port_reg(FLUSH_PORT, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_FATAL));
    env.commit(4'(1 << FLUSH_PORT), took);
    for (int round = 0; round < 2; round++) begin
      bit finished;
      multi_beat_round(round == 1, finished);
      if (!finished) return;
    end
  endtask

  task multi_beat_round(bit link_down, output bit finished);
    trv_cpu_req reads[$];
    trv_cpu_req wide;
    longint trigger;
    longint last;

    finished = 0;
    env.sb.auto_respond[FLUSH_PORT] = 0;
    wide = new();
    wide.write = 0;
    wide.id = 8'h1F;
    wide.addr = 48'(mem_window(FLUSH_PORT)) + LONG_AREA;
    wide.size = 3'd3;
    wide.len = 8'(WIDE_BEATS - 1);
    env.cpu_issue(wide);
    reads.push_back(wide);
    for (int i = 0; i < TAGS - 1; i++) reads.push_back(hung_read(FLUSH_PORT, 8'(i), i));
    ctn.wait_requests(FLUSH_PORT, TAGS);

    // Trigger, cycle 0 at the pins
    if (link_down) begin
      pull(FLUSH_PORT);
      wait_fall(FLUSH_PORT, trigger);
    end else begin
      trv_tlp fatal;
      int waited;
      fatal = trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(FLUSH_PORT));
      fatal.port = FLUSH_PORT;
      env.sb.expect_inbound(FLUSH_PORT, fatal);
      env.dll[FLUSH_PORT].rx_queue.push_front(fatal);
      waited = 0;
      while (fatal.last_cycle == 0 && waited < ANSWER_WAIT) begin
        env.cycles(1);
        waited++;
      end
      tb_check(fatal.last_cycle != 0, "ERR_FATAL never left the DLL model");
      if (fatal.last_cycle == 0) return;
      trigger = fatal.last_cycle;
      ctn.owe_error(FLUSH_PORT);
    end

    // Last RLAST of the flush
    foreach (reads[i]) out.wait_done(reads[i], ANSWER_WAIT);
    last = 0;
    foreach (reads[i]) if (reads[i].done && reads[i].resp_cycle - trigger > last) last = reads[i].resp_cycle - trigger;
    figure($sformatf("%s.%s_last_rlast", test_name, link_down ? "link_down" : "err_fatal"), real'(last), "cycles",
           $sformatf("(%0d reads, %0d R beats, target at most %0d)", TAGS, R_BUDGET, ANSWER_LIMIT));
    tb_check(last <= longint'(ANSWER_LIMIT),
             $sformatf("%s: last of %0d reads (%0d R beats) answered %0d cycles after the trigger, target %0d",
                       link_down ? "link-down" : "ERR_FATAL", TAGS, R_BUDGET, last, ANSWER_LIMIT));
    ctn.check_quiet(FLUSH_PORT, trigger);
    if (link_down) release_pulled(FLUSH_PORT);
    else release_fatal(FLUSH_PORT);
    finished = 1;
  endtask

  // ==========================================================================
  // ctn_four_ports_at_once
  // ==========================================================================
  // Each port holds 32 reads of 4 bytes that its drive never answers, and
  // every link goes down in the same cycle. The last answer of each port
  // is measured against the 100 cycles of the containment target.
  task four_ports_at_once();
    trv_cpu_req reads[PORTS][$];
    longint fall;

    start();
    for (int p = 0; p < PORTS; p++) begin
      env.sb.auto_respond[p] = 0;
      for (int i = 0; i < TAGS; i++) reads[p].push_back(hung_read(p, 8'(p * TAGS + i), i));
    end
    for (int p = 0; p < PORTS; p++) ctn.wait_requests(p, TAGS);

    // Every link down in one cycle
    for (int p = 0; p < PORTS; p++) pull(p);
    wait_fall(0, fall);
    for (int p = 1; p < PORTS; p++)
      tb_check(ctn.link_fall[p] == fall,
               $sformatf("link of port %0d fell at %0d, that of port 0 at %0d", p, ctn.link_fall[p], fall));

    // Last answer of each port
    for (int p = 0; p < PORTS; p++) foreach (reads[p][i]) out.wait_done(reads[p][i], ANSWER_WAIT);
    for (int p = 0; p < PORTS; p++) begin
      longint last;
      last = 0;
      foreach (reads[p][i])
        if (reads[p][i].done && reads[p][i].resp_cycle - fall > last) last = reads[p][i].resp_cycle - fall;
      figure($sformatf("%s.p%0d_last_answer", test_name, p), real'(last), "cycles",
             $sformatf("(after the link-down, target at most %0d)", ANSWER_LIMIT));
      tb_check(last <= longint'(ANSWER_LIMIT),
               $sformatf("port %0d: last of %0d reads answered %0d cycles after the link-down of all four ports, target %0d",
                         p, TAGS, last, ANSWER_LIMIT));
      ctn.check_quiet(p, fall);
    end
    for (int p = 0; p < PORTS; p++) release_pulled(p);
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task start();
    env.bring_up(4'b1111);
    ctn.start_monitor();
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    foreach (env.dll[p]) env.dll[p].tx_across_down = 1;
  endtask

  function trv_cpu_req hung_read(int port, bit [7:0] id, int index);
    trv_cpu_req req;
    req = trv_cpu_req::make_read(id, 48'(mem_window(port)) + HUNG_AREA + 48'(index * 64), 4);
    env.cpu_issue(req);
    req.note = $sformatf("read kept by the drive of port %0d", port);
    return req;
  endfunction

  // Surprise link-down at the next edge. link_up is driven here as well
  // because the DLL model may already have stepped this edge.
  function void pull(int port);
    ctn.link_fall[port] = 0;
    env.dll[port].pulled = 1;
    env.dll[port].vif.link_up <= 1'b0;
    ctn.owe_error(port);
  endfunction

  // First cycle with link_up low, seen at the pins
  task wait_fall(int port, output longint fall);
    int waited;
    waited = 0;
    while (ctn.link_fall[port] == 0 && waited < 10) begin
      env.cycles(1);
      waited++;
    end
    fall = ctn.link_fall[port];
    tb_check(fall != 0, $sformatf("link of port %0d never fell", port));
  endtask

  function void check_flushed(trv_cpu_req req, int port, longint fall, longint slack);
    tb_check(req.done && req.resp_cycle - fall <= longint'(ANSWER_LIMIT) + slack,
             $sformatf("read id %02x of port %0d %s, limit %0d", req.id, port,
                       req.done ? $sformatf("answered %0d cycles after its link-down", req.resp_cycle - fall) :
                       $sformatf("not answered %0d cycles after its link-down", cycle - fall),
                       longint'(ANSWER_LIMIT) + slack));
  endfunction

  task release_pulled(int port);
    bit saw_containing;
    ctn.wait_contained(port, 4000, saw_containing);
    ctn.check_contained_regs(port, 6'(1 << trv_tests_ctn::TRIG_LINKDOWN), 0);
    reopen(port);
  endtask

  task release_fatal(int port);
    bit saw_containing;
    ctn.wait_contained(port, 4000, saw_containing);
    ctn.check_contained_regs(port, 6'(1 << trv_tests_ctn::TRIG_FATAL), 32'(1 << trv_tests_ctn::EV_ERR_FATAL));
    env.reg_write(port_reg(port, REG_ERR_STATUS), 32'h1_FFFF);
    reopen(port);
  endtask

  // A read through the port once it runs again
  task reopen(int port);
    trv_cpu_req after;
    ctn.forget_port(port);
    ctn.restore_link(port);
    ctn.release_port(port);
    env.sb.auto_respond[port] = 1;
    after = trv_cpu_req::make_read(8'(8'hF0 + port), 48'(mem_window(port)) + AFTER_AREA, 64);
    env.cpu_issue(after);
    out.wait_done(after, ANSWER_WAIT);
    env.drain(20000);
    env.check_credits(port);
  endtask
endclass

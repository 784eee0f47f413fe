// ============================================================================
// trv_tb_tests_hung2.svh : IDs that owe answers from a hung drive
// ============================================================================

class trv_tests_hung2;
  trv_env        env;
  trv_tests_hung base;
  trv_tests_ctn  ctn;
  trv_tests_out  out;

  // Hung and healthy port of each round
  localparam int ROUNDS         = 2;
  localparam int HUNG_PORT[2]   = '{0, 3};
  localparam int OTHER_PORT[2]  = '{2, 1};

  // One request of each owing ID, and the spacing of the two bursts
  localparam int OWING_IDS      = 8;
  localparam int OWED_GAP       = 2;
  localparam int PARKED_GAP     = 4;
  localparam int FRESH_DELAY    = 50;

  // Requests that owe nothing, answered well inside the completion timeout
  localparam int FRESH_READS    = 4;
  localparam int FRESH_WRITES   = 4;
  localparam int FRESH_LIMIT    = 150;
  localparam int ADDRESS_PROMPT = 16;

  // Containment flush behind a long local answer
  localparam int FLUSH_PORT     = 1;
  localparam int TAGS           = 32;
  localparam int ANSWER_LIMIT   = 100;
  localparam int LOCAL_WAIT     = 2000;
  localparam bit [7:0]  LONG_ID   = 8'd40;
  localparam bit [47:0] NO_WINDOW = 48'h0000_2000_0000;

  localparam bit [47:0] PARKED_AREA = 48'h38_0000;

  trv_cpu_req owed[$];
  trv_cpu_req parked[$];
  trv_ob_read parked_sent[$];
  string      test_name;

  function new(trv_env env_handle);
    env = env_handle;
    base = new(env_handle);
    ctn = new(env_handle);
    out = new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "probe_hung_owed_reads":          return 60000;
      "probe_hung_owed_config_writes":  return 60000;
      "ctn_flush_behind_long_r":        return 40000;
      "ctn_flush_behind_long_r_narrow": return 40000;
      default:                          return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_hung2 tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    test_name = name;
    base.test_name = name;
    case (name)
      "probe_hung_owed_reads":          hung_owed(0);
      "probe_hung_owed_config_writes":  hung_owed(1);
      "ctn_flush_behind_long_r":        flush_behind_long_r(0);
      "ctn_flush_behind_long_r_narrow": flush_behind_long_r(1);
      default:                          handled = 0;
    endcase
  endtask

  // ==========================================================================
  // probe_hung_owed_reads, probe_hung_owed_config_writes
  // ==========================================================================
  // IDs 0 to 7 each hold a tag of a hung port and then send one request to
  // a healthy port, which must park behind the answer its ID owes. The
  // parked eight fill the class of the hung port, so the address channels
  // stay free for requests of other IDs, which are answered at their normal
  // latency. Each round uses another pair of ports.
  task hung_owed(bit config_writes);
    base.start();
    for (int round = 0; round < ROUNDS; round++)
      owed_round(HUNG_PORT[round], OTHER_PORT[round], config_writes);
  endtask

  task owed_round(int hung, int other, bit config_writes);
    owed.delete();
    parked.delete();
    parked_sent.delete();
    base.hung.delete();
    base.healthy.delete();
    base.holders[hung].delete();
    base.waiting[hung].delete();
    base.seen[hung].delete();
    $display("%s: port %0d hangs, port %0d takes the requests of the owing IDs", test_name, hung, other);

    // Owed answers of the hung port
    base.hang(hung, 0);
    for (int id = 0; id < OWING_IDS; id++) begin
      if (config_writes) owed.push_back(base.hung_config_write(hung, 8'(id), 'h40 + 4 * id));
      else owed.push_back(base.hung_read(hung, 8'(id), id * 64, 4));
      base.holders[hung].push_back(owed[$]);
      env.cycles(OWED_GAP);
    end
    wait_sent(hung, OWING_IDS);

    // Same IDs toward the healthy port
    for (int id = 0; id < OWING_IDS; id++) begin
      if (config_writes) park_config_write(other, 8'(id), 'h100 + 4 * id);
      else park_read(other, 8'(id), id * 'h100);
      env.cycles(PARKED_GAP);
    end
    env.cycles(FRESH_DELAY);

    // Other IDs, owing nothing
    for (int j = 0; j < FRESH_READS; j++) base.healthy_read(other, 8'(50 + j), j * 'h1000, 64);
    base.header_read(hung, 8'd60, 'h18);
    for (int j = 0; j < FRESH_WRITES; j++) base.doorbell(other, 8'(70 + j), j * 'h100 + 'h40, 4);
    check_fresh();
    foreach (parked[i]) base.check_prompt(parked[i], $sformatf("%s behind its owed answer", parked[i].kind()));

    // Owed answers, then the parked requests
    base.wait_answered(owed, 3 * trv_tests_hung::PERIOD, "request of the hung port");
    base.wait_answered(parked, 3 * trv_tests_hung::PERIOD, "request parked behind the hung port");
    base.wait_answered(base.healthy, 3 * trv_tests_hung::PERIOD, "request beside the owing IDs");
    figure($sformatf("%s.p%0d_fresh_slowest", test_name, other), real'(slowest_fresh()), "cycles",
           $sformatf("(issue to answer, bound %0d)", FRESH_LIMIT));
    check_parked(hung, other);
    base.finish_hung();
  endtask

  function longint slowest_fresh();
    longint slowest;
    slowest = 0;
    foreach (base.healthy[j])
      if (base.healthy[j].done && base.healthy[j].resp_cycle - base.healthy[j].issue_cycle > slowest)
        slowest = base.healthy[j].resp_cycle - base.healthy[j].issue_cycle;
    return slowest;
  endfunction

  task wait_sent(int port, int count);
    int waited;
    waited = 0;
    while (base.seen[port].size() < count && waited < 2000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(base.seen[port].size() == count,
             $sformatf("hung port %0d took %0d requests, expected %0d", port, base.seen[port].size(), count));
  endtask

  function void park_read(int port, bit [7:0] id, int offset);
    trv_cpu_req req;
    req = trv_cpu_req::make_read(id, 48'(mem_window(port)) + PARKED_AREA + 48'(offset), 64);
    env.cpu_issue(req);
    keep_parked(port, req);
  endfunction

  function void park_config_write(int port, bit [7:0] id, int config_offset);
    trv_cpu_req req;
    req = trv_cpu_req::make_write(id, ECAM_ADDR + (48'(sec_bus(port)) << 20) + 48'(config_offset),
                                  out.bytes_of(config_offset + int'(id), 4));
    env.cpu_issue(req);
    keep_parked(port, req);
  endfunction

  // The scoreboard entry of the request, to find its TLP later
  function void keep_parked(int port, trv_cpu_req req);
    trv_ob_read entry;
    if (env.sb.obr_wait[port].size() > 0) entry = env.sb.obr_wait[port][$];
    tb_check(entry != null && entry.req == req,
             $sformatf("%s id %02x at %h is no request of port %0d in the model", req.kind(), req.id, req.addr, port));
    parked.push_back(req);
    parked_sent.push_back(entry);
    base.waiting[base.hung[0]].push_back(req);
  endfunction

  // Requests of other IDs: address taken at once, answer and doorbell MWr
  // within the fixed bound of their issue
  task check_fresh();
    int waited;
    int open;
    waited = 0;
    do begin
      open = 0;
      foreach (base.healthy[j]) open += !base.healthy[j].done || base.doorbell_open(base.healthy[j]);
      if (open > 0) begin
        env.cycles(1);
        waited++;
      end
    end while (open > 0 && waited < FRESH_LIMIT);

    foreach (base.healthy[j]) begin
      trv_cpu_req req;
      longint latency;
      req = base.healthy[j];
      base.check_prompt(req, $sformatf("%s beside the owing IDs", req.kind()), 0);
      latency = req.done ? req.resp_cycle - req.issue_cycle : cycle - req.issue_cycle;
      tb_check(req.done && latency <= longint'(FRESH_LIMIT),
               $sformatf("%s id %02x at %h (%s) %s %0d cycles after issue, bound %0d", req.kind(), req.id, req.addr,
                         req.note, req.done ? "answered" : "still open", latency, FRESH_LIMIT));
      tb_check(!base.doorbell_open(req),
               $sformatf("write id %02x at %h answered but its MWr not seen on the link %0d cycles after issue",
                         req.id, req.addr, cycle - req.issue_cycle));
    end
  endtask

  // A parked request leaves only after the answer its ID owed, so its TLP
  // follows that answer, and its own answer is checked by the scoreboard
  function void check_parked(int hung, int other);
    longint earliest;
    earliest = base.earliest_expiry(hung);
    foreach (parked[i]) begin
      trv_cpu_req req;
      trv_ob_read entry;
      req = parked[i];
      entry = parked_sent[i];
      if (entry == null || !req.done || !owed[i].done) continue;
      tb_check(owed[i].resp_cycle >= earliest,
               $sformatf("%s id %02x of hung port %0d answered at %0d, before its timeout could expire at %0d",
                         owed[i].kind(), owed[i].id, hung, owed[i].resp_cycle, earliest));
      tb_check(entry.sent != null && entry.sent.present_cycle >= owed[i].first_resp_cycle,
               $sformatf("%s id %02x to port %0d sent %s, while its ID still owed the answer of port %0d given at %0d",
                         req.kind(), req.id, other,
                         (entry.sent == null) ? "never" : $sformatf("at %0d", entry.sent.present_cycle), hung,
                         owed[i].first_resp_cycle));
    end
  endfunction

  // ==========================================================================
  // ctn_flush_behind_long_r, ctn_flush_behind_long_r_narrow
  // ==========================================================================
  // The drive of a port holds all 32 tags with reads it never answers. A
  // 4 KB read that no window decodes gets its local SLVERR answer on R, and
  // the link of the port goes down right after the first beat of it. The
  // flush answers of the 32 reads must reach R within 100 cycles of the
  // link-down, so they take R between the beats of the long answer, which
  // must still end whole. The narrow case sends the 4 KB as 256 beats of
  // 16 bytes.
  task flush_behind_long_r(bit narrow);
    trv_cpu_req holders[$];
    trv_cpu_req long_read;
    trv_cpu_req after;
    int kind_port;
    longint link_down;
    longint first_beat;
    longint first_answer;
    longint last_answer;
    int between;
    bit saw_containing;

    env.bring_up(4'b1111);
    ctn.start_monitor();
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.auto_respond[FLUSH_PORT] = 0;
    env.dll[FLUSH_PORT].tx_across_down = 1;

    // Every tag held
    for (int id = 0; id < TAGS; id++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_read(8'(id), 48'(mem_window(FLUSH_PORT)) + 48'h20_0000 + 48'(id * 64), 4);
      env.cpu_issue(req);
      out.expect_error(req, FLUSH_PORT);
      req.note = "read of the pulled port";
      holders.push_back(req);
    end
    ctn.wait_requests(FLUSH_PORT, TAGS);
    tb_check(env.sb.np_seen[FLUSH_PORT].size() == TAGS,
             $sformatf("port %0d took %0d reads, expected %0d", FLUSH_PORT, env.sb.np_seen[FLUSH_PORT].size(), TAGS));

    // Long local answer
    long_read = new();
    long_read.write = 0;
    long_read.id = LONG_ID;
    long_read.addr = NO_WINDOW;
    long_read.size = narrow ? 3'd4 : 3'd6;
    long_read.len = narrow ? 8'd255 : 8'd63;
    tb_check(env.model.decode(NO_WINDOW, kind_port) == DEC_DECERR, $sformatf("%h decodes in the model", NO_WINDOW));
    env.cpu_issue(long_read);
    tb_check(long_read.exp_resp == `TRV_AXI_RESP_SLVERR,
             $sformatf("model expects response %0d for a read of %0d beats of %0d bytes", long_read.exp_resp,
                       long_read.beats(), 1 << long_read.size));
    wait_first_beat(long_read, LOCAL_WAIT, first_beat);
    if (first_beat == 0) return;

    // Surprise link-down in the cycle after the first beat. link_up is also
    // driven here because the DLL model may already have stepped this edge.
    ctn.link_fall[FLUSH_PORT] = 0;
    env.dll[FLUSH_PORT].pulled = 1;
    env.dll[FLUSH_PORT].vif.link_up <= 1'b0;
    ctn.owe_error(FLUSH_PORT);
    while (ctn.link_fall[FLUSH_PORT] == 0) env.cycles(1);
    link_down = ctn.link_fall[FLUSH_PORT];
    tb_check(!long_read.done,
             $sformatf("long answer ended at %0d, before link-down at %0d", long_read.resp_cycle, link_down));

    // Flush answers within the bound
    env.cycles(ANSWER_LIMIT + 1 - int'(cycle - link_down));
    foreach (holders[i]) begin
      trv_cpu_req req;
      req = holders[i];
      tb_check(req.done && req.resp_cycle - link_down <= longint'(ANSWER_LIMIT),
               $sformatf("read id %02x of port %0d %s, limit %0d", req.id, FLUSH_PORT,
                         req.done ? $sformatf("answered %0d cycles after link-down", req.resp_cycle - link_down) :
                         $sformatf("not answered %0d cycles after link-down", cycle - link_down), ANSWER_LIMIT));
    end

    // Long answer whole, its beats and RLAST checked by the CPU model and
    // the scoreboard
    out.wait_done(long_read, long_read.beats() + 4 * LOCAL_WAIT);
    foreach (holders[i])
      if (!holders[i].done) out.wait_done(holders[i], LOCAL_WAIT);
    first_answer = 0;
    last_answer = 0;
    between = 0;
    foreach (holders[i]) begin
      trv_cpu_req req;
      req = holders[i];
      if (!req.done) continue;
      if (first_answer == 0 || req.resp_cycle < first_answer) first_answer = req.resp_cycle;
      if (req.resp_cycle > last_answer) last_answer = req.resp_cycle;
      if (req.resp_cycle < long_read.resp_cycle) between++;
    end
    $display("%s: long answer from %0d to %0d, link down at %0d, flush answers from %0d to %0d", test_name,
             first_beat, long_read.resp_cycle, link_down, first_answer, last_answer);
    figure($sformatf("%s.last_flush_answer", test_name), real'(last_answer - link_down), "cycles",
           $sformatf("(after link-down, limit %0d)", ANSWER_LIMIT));
    figure($sformatf("%s.answers_inside_long", test_name), real'(between), "reads",
           $sformatf("(of %0d, answered before the last of %0d beats)", TAGS, long_read.beats()));
    ctn.check_quiet(FLUSH_PORT, link_down);
    if (error_count > 0) return;

    // Release and one read through the port
    ctn.wait_contained(FLUSH_PORT, 4000, saw_containing);
    ctn.check_contained_regs(FLUSH_PORT, 6'(1 << trv_tests_ctn::TRIG_LINKDOWN), 0);
    ctn.forget_port(FLUSH_PORT);
    ctn.restore_link(FLUSH_PORT);
    ctn.release_port(FLUSH_PORT);
    env.sb.auto_respond[FLUSH_PORT] = 1;
    after = trv_cpu_req::make_read(8'hF1, 48'(mem_window(FLUSH_PORT)) + 48'h3F_0000, 64);
    env.cpu_issue(after);
    out.wait_done(after, 2000);
    env.drain(20000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Returns in the edge that takes the first R beat of the read
  task wait_first_beat(trv_cpu_req req, int limit, output longint taken);
    virtual trv_cpu_if vif;
    int waited;
    vif = env.cpu.vif;
    taken = 0;
    waited = 0;
    while (taken == 0 && waited < limit) begin
      env.cycles(1);
      waited++;
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rid == req.id) taken = cycle;
    end
    tb_check(taken != 0, $sformatf("read id %02x at %h got no R beat within %0d cycles", req.id, req.addr, limit));
  endtask
endclass

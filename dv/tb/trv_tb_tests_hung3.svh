// ============================================================================
// trv_tb_tests_hung3.svh : full wait classes and held posted B responses
// ============================================================================

class trv_tests_hung3;
  trv_env        env;
  trv_tests_hung base;
  trv_tests_out  out;

  // Hung port, the healthy port its waiting IDs owe, and the ports beside
  localparam int HUNG_PORT      = 3;
  localparam int OWED_PORT      = 0;
  localparam int LATE_PORT      = 1;
  localparam int FRESH_PORTS[2] = '{1, 2};
  localparam int TAGS           = 32;

  // IDs of the tag holders, the owing IDs and the requests after them
  localparam int       HOLDER_FIRST = 20;
  localparam int       OWING_IDS    = 8;
  localparam bit [7:0] LATE_ID      = 8'd9;
  localparam int       FRESH_FIRST  = 60;
  localparam int       FRESH_COUNT  = 4;
  localparam int       OWING_GAP    = 4;
  localparam int       FRESH_LIMIT  = 150;
  localparam int       OWED_LIMIT   = 2000;

  localparam bit [47:0] OWED_AREA   = 48'h34_0000;

  // Held posted writes behind a configuration write answered on demand
  localparam int       SLOW_PORT    = 0;
  localparam int       POSTED_PORT  = 1;
  localparam bit [7:0] JOIN_ID      = 8'h31;
  localparam int       RUN          = 6;
  localparam int       SWEEP        = 4;
  localparam int       HOLD_CYCLES  = 60;
  localparam int       ANSWER_DELAY = 10;
  localparam int       ROUND_LIMIT  = 4000;

  localparam bit [47:0] POSTED_AREA = 48'h18_0000;

  string test_name;

  function new(trv_env env_handle);
    env = env_handle;
    base = new(env_handle);
    out = new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "probe_hung_owed_then_full":               return 60000;
      "probe_hung_owed_then_full_config_writes": return 60000;
      "ob_held_posted_join_edge":                return 60000;
      default:                                   return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_hung3 tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    test_name = name;
    base.test_name = name;
    case (name)
      "probe_hung_owed_then_full":               owed_then_full(0);
      "probe_hung_owed_then_full_config_writes": owed_then_full(1);
      "ob_held_posted_join_edge":                held_join_edge();
      default:                                   handled = 0;
    endcase
  endtask

  // ==========================================================================
  // probe_hung_owed_then_full, probe_hung_owed_then_full_config_writes
  // ==========================================================================
  // Port 3 hangs with all 32 tags held. IDs 1 to 8 each send a request to
  // healthy port 0 and one to port 3 right behind it, which parks in the
  // class of port 0 because its ID owes port 0, and keeps that entry while
  // it waits for a tag. ID 9 then sends a request to port 0 and one to port
  // 1, which again counts against the full class of port 0 and may hold its
  // address channel, but only until the answer of port 0 to ID 9 is given.
  // IDs 60 to 63 follow toward ports 1 and 2 and owe nothing.
  task owed_then_full(bit config_writes);
    trv_cpu_req owed[$];
    trv_cpu_req late_owed;
    trv_cpu_req late;
    trv_ob_read late_entry;
    trv_cpu_req late_pair[$];
    longint hold_end;
    longint slowest;
    longint held;

    base.start();
    base.hang(HUNG_PORT, 0);

    // Every tag of the hung port
    for (int i = 0; i < TAGS; i++) begin
      bit [7:0] id;
      id = 8'(HOLDER_FIRST + i);
      base.holders[HUNG_PORT].push_back(config_writes ? base.hung_config_write(HUNG_PORT, id, 'h40 + 4 * i) :
                                        base.hung_read(HUNG_PORT, id, i * 64, 4));
    end
    base.wait_tags(HUNG_PORT);

    // Owed answer of port 0, then the hung port
    for (int id = 1; id <= OWING_IDS; id++) begin
      owed.push_back(owed_request(OWED_PORT, 8'(id), id, config_writes));
      base.waiting[HUNG_PORT].push_back(config_writes ? base.hung_config_write(HUNG_PORT, 8'(id), 'h100 + 4 * id) :
                                        base.hung_read(HUNG_PORT, 8'(id), 'h1000 + id * 64, 4));
      env.cycles(OWING_GAP);
    end
    base.wait_answered(owed, OWED_LIMIT, "request of port 0 ahead of the hung port");
    foreach (base.waiting[HUNG_PORT][i])
      base.check_prompt(base.waiting[HUNG_PORT][i], $sformatf("%s %0d parked against port %0d",
                        base.waiting[HUNG_PORT][i].kind(), i, OWED_PORT));

    // ID 9 behind its own answer of port 0, then IDs that owe nothing
    late_owed = owed_request(OWED_PORT, LATE_ID, OWING_IDS + 1, config_writes);
    late = owed_request(LATE_PORT, LATE_ID, OWING_IDS + 2, config_writes);
    late_entry = env.sb.obr_wait[LATE_PORT][$];
    tb_check(late_entry != null && late_entry.req == late,
             $sformatf("%s id %02x is no request of port %0d in the model", late.kind(), LATE_ID, LATE_PORT));
    for (int j = 0; j < FRESH_COUNT; j++) begin
      if (config_writes) base.doorbell(FRESH_PORTS[j % 2], 8'(FRESH_FIRST + j), j * 'h100 + 'h40, 4);
      else base.healthy_read(FRESH_PORTS[j % 2], 8'(FRESH_FIRST + j), j * 'h1000, 64);
    end
    late_pair.push_back(late_owed);
    late_pair.push_back(late);
    base.wait_answered(late_pair, OWED_LIMIT, "request of ID 9");
    base.wait_answered(base.healthy, OWED_LIMIT, "request of an ID owing nothing");
    if (!late_owed.done || !late.done) return;

    // The request of ID 9 to port 1 waits no longer than its ID owes
    hold_end = late_owed.resp_cycle;
    tb_check(late.addr_cycle != 0 && late.addr_cycle <= hold_end + longint'(trv_tests_hung::ADDRESS_PROMPT),
             $sformatf("%s id %02x to port %0d taken at %0d, the owed answer of port %0d given at %0d", late.kind(),
                       LATE_ID, LATE_PORT, late.addr_cycle, OWED_PORT, hold_end));
    tb_check(late_entry != null && late_entry.sent != null && late_entry.sent.present_cycle > late_owed.first_resp_cycle,
             $sformatf("%s id %02x to port %0d sent %s, its answer of port %0d given at %0d", late.kind(), LATE_ID,
                       LATE_PORT, (late_entry == null || late_entry.sent == null) ? "never" :
                       $sformatf("at %0d", late_entry.sent.present_cycle), OWED_PORT, late_owed.first_resp_cycle));
    tb_check(late.resp_cycle - later_of(late.addr_cycle, hold_end) <= base.normal_bound(1),
             $sformatf("%s id %02x to port %0d answered at %0d, taken at %0d and free to go at %0d, bound %0d",
                       late.kind(), LATE_ID, LATE_PORT, late.resp_cycle, late.addr_cycle, hold_end,
                       base.normal_bound(1)));

    // IDs owing nothing wait at most behind the held request, one of them
    // possibly taken into the decoder behind it
    slowest = late.resp_cycle - late.issue_cycle;
    held = late.addr_cycle - late.issue_cycle;
    foreach (base.healthy[j]) begin
      trv_cpu_req req;
      longint taken_by;
      req = base.healthy[j];
      if (!req.done) continue;
      taken_by = later_of(req.issue_cycle, hold_end) + longint'(trv_tests_hung::ADDRESS_PROMPT);
      tb_check(req.addr_cycle != 0 && req.addr_cycle <= taken_by,
               $sformatf("%s id %02x of port %0d taken at %0d, the request of ID 9 ahead of it free to go at %0d",
                         req.kind(), req.id, FRESH_PORTS[j % 2], req.addr_cycle, hold_end));
      tb_check(req.resp_cycle - later_of(req.addr_cycle, hold_end) <= base.normal_bound(FRESH_COUNT + 1),
               $sformatf("%s id %02x of port %0d answered at %0d, taken at %0d, bound %0d", req.kind(), req.id,
                         FRESH_PORTS[j % 2], req.resp_cycle, req.addr_cycle, base.normal_bound(FRESH_COUNT + 1)));
      if (req.resp_cycle - req.issue_cycle > slowest) slowest = req.resp_cycle - req.issue_cycle;
      if (req.addr_cycle - req.issue_cycle > held) held = req.addr_cycle - req.issue_cycle;
    end
    figure($sformatf("%s.id9_owed_answer", test_name), real'(late_owed.resp_cycle - late_owed.issue_cycle), "cycles",
           "(issue to answer of port 0)");
    figure($sformatf("%s.address_held", test_name), real'(held), "cycles",
           $sformatf("(issue to address, ID 9 free to go after %0d)", hold_end - late.issue_cycle));
    figure($sformatf("%s.slowest_answer", test_name), real'(slowest), "cycles",
           $sformatf("(issue to answer of ID 9 and IDs 60 to 63, %0d without a hold)", FRESH_LIMIT));
    foreach (base.healthy[j])
      tb_check(!base.doorbell_open(base.healthy[j]),
               $sformatf("write id %02x answered but its MWr never seen on the link", base.healthy[j].id));

    // Tag holders and parked requests of the hung port, then release
    base.finish_hung();
  endtask

  static function longint later_of(longint first, longint second);
    return (first > second) ? first : second;
  endfunction

  // Request to a healthy port, answered by its drive
  function trv_cpu_req owed_request(int port, bit [7:0] id, int index, bit config_write);
    trv_cpu_req req;
    if (config_write)
      req = trv_cpu_req::make_write(id, ECAM_ADDR + (48'(sec_bus(port)) << 20) + 48'('h200 + 4 * index),
                                    out.bytes_of(index + int'(id), 4));
    else req = trv_cpu_req::make_read(id, 48'(mem_window(port)) + OWED_AREA + 48'(index * 'h100), 4);
    env.cpu_issue(req);
    return req;
  endfunction

  // ==========================================================================
  // ob_held_posted_join_edge
  // ==========================================================================
  // ID 0x31 sends a configuration write to port 0, whose completion the test
  // releases, and six posted writes to port 1, whose B responses are held
  // behind it. A first round measures the cycle of the last held B after
  // the release. Each later round sends one more posted write of the ID,
  // with its AW placed from 4 cycles before to 4 cycles after that B, so
  // that it meets the held entry as it drains. Every write must get
  // exactly one B, in AW order, and its MWr on the link.
  task held_join_edge();
    longint lag;
    longint lead;
    int achieved[$];

    env.bring_up(4'b1111);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.split_pct = 0;
    env.sb.resp_delay_min = ANSWER_DELAY;
    env.sb.resp_delay_max = ANSWER_DELAY;
    env.sb.auto_respond[SLOW_PORT] = 0;

    lag = 0;
    lead = 0;
    join_round(0, 0, 0, lag, lead, achieved);
    $display("%s: last held B %0d cycles after the release, address %0d cycles after issue", test_name, lag, lead);
    for (int offset = -SWEEP; offset <= SWEEP && error_count == 0; offset++)
      join_round(offset + SWEEP + 1, 1, offset, lag, lead, achieved);

    // The sweep crossed the last B
    if (achieved.size() > 0) begin
      int earliest;
      int latest;
      earliest = achieved[0];
      latest = achieved[0];
      foreach (achieved[k]) begin
        if (achieved[k] < earliest) earliest = achieved[k];
        if (achieved[k] > latest) latest = achieved[k];
      end
      figure($sformatf("%s.earliest_offset", test_name), real'(earliest), "cycles", "(AW after the last held B)");
      figure($sformatf("%s.latest_offset", test_name), real'(latest), "cycles", "(AW after the last held B)");
      tb_check(earliest <= -SWEEP + 1 && latest >= SWEEP - 1,
               $sformatf("AW of the added write placed from %0d to %0d cycles after the last held B, asked %0d to %0d",
                         earliest, latest, -SWEEP, SWEEP));
    end
    env.sb.auto_respond[SLOW_PORT] = 1;
    env.drain(5000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  task join_round(int round, bit add, int offset, inout longint lag, inout longint lead, inout int achieved[$]);
    trv_cpu_req config_write;
    trv_cpu_req order[$];
    trv_cpu_req added;
    trv_ob_read pending;
    longint release_cycle;
    longint last_b;
    int config_offset;
    int waited;

    config_offset = 'h10 + 4 * (round % 16);
    config_write = trv_cpu_req::make_write(JOIN_ID, ECAM_ADDR + (48'(sec_bus(SLOW_PORT)) << 20) + 48'(config_offset),
                                           out.bytes_of(round + 1, 4));
    env.cpu_issue(config_write);
    order.push_back(config_write);
    for (int i = 0; i < RUN; i++) order.push_back(posted_write(round * 8 + i));
    out.wait_request(SLOW_PORT, pending);
    if (pending == null) return;

    // Posted TLPs out at once, their B responses held
    waited = 0;
    while (posted_open(order) > 0 && waited < ROUND_LIMIT) begin
      env.cycles(1);
      waited++;
    end
    env.cycles(HOLD_CYCLES);
    tb_check(posted_open(order) == 0,
             $sformatf("round %0d: %0d posted writes of id %02x not seen on port %0d", round, posted_open(order),
                       JOIN_ID, POSTED_PORT));
    foreach (order[i])
      tb_check(!order[i].done && order[i].addr_cycle != 0,
               $sformatf("round %0d: %s %0d of id %02x %s before the configuration write was answered", round,
                         order[i].kind(), i, JOIN_ID, order[i].done ? string'("answered") : string'("not taken on AW")));
    if (round == 0) lead = config_write.addr_cycle - config_write.issue_cycle;

    // Release, and the added write around the last held B
    release_cycle = cycle;
    env.sb.respond(SLOW_PORT, pending);
    if (add) begin
      while (cycle < release_cycle + lag + longint'(offset) - lead) env.cycles(1);
      added = posted_write(round * 8 + RUN);
    end
    foreach (order[i]) out.wait_done(order[i], ROUND_LIMIT);
    if (add) out.wait_done(added, ROUND_LIMIT);
    if (!order[RUN].done) return;
    last_b = order[RUN].resp_cycle;

    // B responses of the ID in AW order, one each
    for (int i = 1; i <= RUN; i++)
      tb_check(order[i].resp_cycle > order[i-1].resp_cycle,
               $sformatf("round %0d: B of write %0d at %0d, write %0d before it at %0d", round, i, order[i].resp_cycle,
                         i - 1, order[i-1].resp_cycle));
    if (!add) begin
      lag = last_b - release_cycle;
      return;
    end
    if (!added.done) return;
    tb_check(added.resp_cycle > last_b,
             $sformatf("round %0d: added write answered at %0d, the last held B at %0d", round, added.resp_cycle, last_b));
    achieved.push_back(int'(added.addr_cycle - last_b));
    $display("%s: round %0d, AW %0d cycles after the last held B, its own B %0d cycles after it", test_name, round,
             added.addr_cycle - last_b, added.resp_cycle - last_b);
    env.cycles(8);
    order.delete();
    order.push_back(added);
    tb_check(posted_open(order) == 0,
             $sformatf("round %0d: added write answered but its MWr never seen on port %0d", round, POSTED_PORT));
  endtask

  function trv_cpu_req posted_write(int index);
    trv_cpu_req req;
    req = trv_cpu_req::make_write(JOIN_ID, 48'(mem_window(POSTED_PORT)) + POSTED_AREA + 48'(index * 64 + 8),
                                  out.bytes_of(index + 3, 16));
    env.cpu_issue(req);
    return req;
  endfunction

  // Posted writes of the list whose MWr is still due on the link
  function int posted_open(trv_cpu_req reqs[$]);
    int open;
    open = 0;
    foreach (reqs[i])
      foreach (env.sb.obw_wait[POSTED_PORT][k]) if (env.sb.obw_wait[POSTED_PORT][k].req == reqs[i]) open++;
    return open;
  endfunction
endclass

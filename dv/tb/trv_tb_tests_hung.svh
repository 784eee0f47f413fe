// ============================================================================
// trv_tb_tests_hung.svh : requests that wait on a hung drive
// ============================================================================

class trv_tests_hung;
  trv_env       env;
  trv_tests_ctn ctn;
  trv_tests_out out;

  // Directed ports
  localparam int HUNG           = 0;
  localparam int HEALTHY        = 1;
  localparam int SECOND_HUNG    = 2;

  // Hung drive, contained by its completion timeout
  localparam int PERIOD         = 6000;
  localparam int TAGS           = 32;
  localparam int ANSWER_LIMIT   = 100;

  // Requests of one port that fit in a side queue, and their spacing
  localparam int CLASS_LIMIT    = 8;
  localparam int CLASS_OWN      = 2;
  localparam int WAIT_GAP       = 4;
  localparam int HEALTHY_DELAY  = 50;

  // MMIO latency targets, and the answer delay of the drive models
  localparam int AR_TO_TLP      = 10;
  localparam int CPL_TO_R       = 8;
  localparam int DRIVE_MIN      = 20;
  localparam int DRIVE_MAX      = 40;

  // Link and R time of one request of the healthy port at 2 cycles a beat:
  // its MRd or MWr, two completions of two beats and one R beat
  localparam int REQUEST_SLACK  = 12;

  // Five requests queued at once take 9 cycles at two in three cycles
  localparam int ADDRESS_PROMPT = 16;

  // Windows of the test requests
  localparam bit [47:0] HUNG_AREA    = 48'h20_0000;
  localparam bit [47:0] HEALTHY_AREA = 48'h30_0000;
  localparam bit [47:0] AFTER_AREA   = 48'h3F_0000;

  int         hung[$];
  trv_cpu_req holders[PORTS][$];
  trv_cpu_req waiting[PORTS][$];
  trv_cpu_req healthy[$];
  trv_ob_read seen[PORTS][$];
  string      test_name;

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env_handle);
    out = new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "probe_hung_reads":         return 40000;
      "probe_hung_config_writes": return 40000;
      "probe_hung_read_limit":    return 40000;
      "probe_two_hung_ports":     return 50000;
      "probe_hung_random":        return 40000;
      "probe_hung_local_ids":     return 40000;
      default:                    return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_hung tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    test_name = name;
    case (name)
      "probe_hung_reads":         hung_reads();
      "probe_hung_config_writes": hung_config_writes();
      "probe_hung_read_limit":    hung_read_limit();
      "probe_two_hung_ports":     two_hung_ports();
      "probe_hung_random":        hung_random();
      "probe_hung_local_ids":     hung_local_ids();
      default:                    handled = 0;
    endcase
  endtask

  // ==========================================================================
  // probe_hung_reads
  // ==========================================================================
  // The drive of port 0 keeps its link up, takes every TLP and never
  // answers. Reads with IDs 0 to 31 take its 32 tags, and eight more reads
  // with IDs 40 to 47 wait for room, the most one port may park. Reads of
  // port 1 and a root port header read owe nothing to port 0, so they must
  // be taken at once and answered at their normal latency. The timeout of
  // port 0 and the containment it starts answer its 40 reads with SLVERR.
  task hung_reads();
    start();
    hang(HUNG, 0);
    for (int i = 0; i < TAGS; i++)
      holders[HUNG].push_back(hung_read(HUNG, 8'(i), i * 64, 4 << (i % 5)));
    wait_tags(HUNG);

    for (int i = 0; i < CLASS_LIMIT; i++) begin
      waiting[HUNG].push_back(hung_read(HUNG, 8'(40 + i), 'h1000 + i * 64, 4));
      env.cycles(WAIT_GAP);
    end
    env.cycles(HEALTHY_DELAY);

    for (int j = 0; j < 4; j++) healthy_read(HEALTHY, 8'(50 + j), j * 'h1000, 64);
    header_read(HUNG, 8'd60, 'h18);
    check_not_held();
    check_healthy(healthy.size());
    finish_hung();
  endtask

  // ==========================================================================
  // probe_hung_config_writes
  // ==========================================================================
  // Configuration writes with IDs 0 to 31 take the tags of hung port 0, and
  // eight more with IDs 40 to 47 wait for a tag with their W beats taken.
  // Doorbells to port 1 with IDs 70 to 73 must then pass on AW and W, reach
  // port 1 as MWr TLPs and get their B at once. Every configuration write
  // is answered OKAY once, by the timeout, the containment flush or, for
  // those parked, locally when they leave the side queue.
  task hung_config_writes();
    start();
    hang(HUNG, 0);
    for (int i = 0; i < TAGS; i++)
      holders[HUNG].push_back(hung_config_write(HUNG, 8'(i), 'h40 + 4 * i));
    wait_tags(HUNG);

    for (int i = 0; i < CLASS_LIMIT; i++) begin
      waiting[HUNG].push_back(hung_config_write(HUNG, 8'(40 + i), 'h100 + 4 * i));
      env.cycles(WAIT_GAP);
    end
    env.cycles(HEALTHY_DELAY);

    for (int j = 0; j < 4; j++) doorbell(HEALTHY, 8'(70 + j), j * 'h100, 4);
    check_not_held();
    check_healthy(healthy.size());
    finish_hung();
  endtask

  // ==========================================================================
  // probe_hung_read_limit
  // ==========================================================================
  // Ten reads wait on hung port 0, two more than its class may park. The
  // ninth stays in the decoder and holds the read address channel, so the
  // reads of port 1 behind it wait until a request of port 0 leaves the
  // side queue, which is no earlier than the first timeout of port 0. They
  // must then be answered once, with their data.
  task hung_read_limit();
    longint earliest;
    int taken_early;

    start();
    hang(HUNG, 0);
    for (int i = 0; i < TAGS; i++)
      holders[HUNG].push_back(hung_read(HUNG, 8'(i), i * 64, 4 << (i % 5)));
    wait_tags(HUNG);

    for (int i = 0; i < CLASS_LIMIT + 2; i++) begin
      waiting[HUNG].push_back(hung_read(HUNG, 8'(40 + i), 'h1000 + i * 64, 4));
      env.cycles(WAIT_GAP);
    end
    env.cycles(HEALTHY_DELAY);

    for (int j = 0; j < 4; j++) healthy_read(HEALTHY, 8'(50 + j), j * 'h1000, 64);
    header_read(HUNG, 8'd60, 'h18);
    env.cycles(ADDRESS_PROMPT);

    // The eight that park and the two in the decoder are taken at once
    for (int i = 0; i < waiting[HUNG].size(); i++)
      check_prompt(waiting[HUNG][i], $sformatf("read %0d waiting on port %0d", i, HUNG));

    // Both readings of the decoder rule hold ID 51, whether two or three
    // reads are taken behind the eight parked ones
    wait_answered(healthy, 3 * PERIOD, "read of port 1 behind the held channel");
    foreach (hung[k]) begin
      wait_answered(holders[hung[k]], 3 * PERIOD, "read holding a tag");
      wait_answered(waiting[hung[k]], 3 * PERIOD, "read waiting for room");
    end
    earliest = earliest_expiry(HUNG);
    taken_early = 0;
    foreach (healthy[j]) if (healthy[j].addr_cycle != 0 && healthy[j].addr_cycle < earliest) taken_early++;
    figure($sformatf("%s.taken_behind_ninth", test_name), real'(1 + taken_early), "reads",
           "(1 or 2, by the reading of the decoder rule)");
    tb_check(healthy[1].addr_cycle >= earliest,
             $sformatf("read id %02x taken on AR at %0d, before port %0d could time out at %0d, with %0d reads of its class parked and the ninth in the decoder",
                       healthy[1].id, healthy[1].addr_cycle, HUNG, earliest, CLASS_LIMIT));
    foreach (healthy[j])
      tb_check(healthy[j].done && healthy[j].resp_cycle >= earliest,
               $sformatf("%s id %02x (%s) answered at %0d, before a request of port %0d could leave its side queue at %0d",
                         healthy[j].kind(), healthy[j].id, healthy[j].note, healthy[j].resp_cycle, HUNG, earliest));
    finish_hung();
  endtask

  // ==========================================================================
  // probe_two_hung_ports
  // ==========================================================================
  // Ports 0 and 2 hang with all their tags taken. Port 0 then parks eight
  // reads, its own two entries and the six shared ones, and port 2 parks
  // two in its own entries. Reads of port 1 must still pass at once.
  task two_hung_ports();
    start();
    hang(HUNG, 0);
    hang(SECOND_HUNG, 0);
    for (int i = 0; i < TAGS; i++) begin
      holders[HUNG].push_back(hung_read(HUNG, 8'(i), i * 64, 4 << (i % 5)));
      holders[SECOND_HUNG].push_back(hung_read(SECOND_HUNG, 8'(8'h80 + i), i * 64, 64 >> (i % 5)));
    end
    wait_tags(HUNG);
    wait_tags(SECOND_HUNG);

    for (int i = 0; i < CLASS_LIMIT; i++) begin
      waiting[HUNG].push_back(hung_read(HUNG, 8'(40 + i), 'h1000 + i * 64, 4));
      env.cycles(WAIT_GAP);
    end
    for (int i = 0; i < CLASS_OWN; i++) begin
      waiting[SECOND_HUNG].push_back(hung_read(SECOND_HUNG, 8'(8'hA0 + i), 'h1000 + i * 64, 8));
      env.cycles(WAIT_GAP);
    end
    env.cycles(HEALTHY_DELAY);

    for (int j = 0; j < 4; j++) healthy_read(HEALTHY, 8'(50 + j), j * 'h1000, 64);
    header_read(SECOND_HUNG, 8'd60, 'h18);
    check_not_held();
    check_healthy(healthy.size());
    finish_hung();
  endtask

  // ==========================================================================
  // probe_hung_random
  // ==========================================================================
  // The reads and configuration writes of the two directed tests, together
  // on one hung port, with the ports, the error mode, the sizes, the IDs
  // and the gaps drawn from the seed. IDs may repeat among the requests of
  // the hung port, and the healthy port and header read use other IDs.
  task hung_random();
    int port;
    int other;
    int header_port;
    bit err_mode;
    int reads;
    int writes;
    int doorbells;
    int healthy_reads;
    int read_ids;
    int write_ids;
    bit [7:0] read_pool[$];
    bit [7:0] write_pool[$];
    int order[$];

    // Any pair but that of the directed tests
    do begin
      port = rand_range(0, PORTS - 1);
      other = rand_range(0, PORTS - 1);
    end while (other == port || (port == HUNG && other == HEALTHY));
    header_port = rand_range(0, PORTS - 1);
    err_mode = chance(50);
    for (int id = 0; id < 256; id++) begin
      read_pool.push_back(8'(id));
      write_pool.push_back(8'(id));
    end
    read_pool.shuffle();
    write_pool.shuffle();
    read_ids = rand_range(12, 40);
    write_ids = rand_range(12, 40);

    start();
    hang(port, err_mode);

    // Tags shared by reads and configuration writes
    reads = 0;
    writes = 0;
    for (int i = 0; i < TAGS; i++) begin
      if (chance(60)) begin
        holders[port].push_back(hung_read(port, read_pool[rand_range(0, read_ids - 1)], i * 256 + rand_range(0, 192),
                                          rand_range(4, 64)));
        reads++;
      end else begin
        holders[port].push_back(hung_config_write(port, write_pool[rand_range(0, write_ids - 1)], 4 * i));
        writes++;
      end
      if (chance(30)) env.cycles(rand_range(1, 3));
    end
    wait_tags(port);

    // Eight of each channel wait, in a random order
    for (int i = 0; i < 2 * CLASS_LIMIT; i++) order.push_back(i % 2);
    order.shuffle();
    foreach (order[k]) begin
      if (order[k] == 0)
        waiting[port].push_back(hung_read(port, read_pool[rand_range(0, read_ids - 1)],
                                          'h8000 + k * 256 + rand_range(0, 192), rand_range(4, 64)));
      else
        waiting[port].push_back(hung_config_write(port, write_pool[rand_range(0, write_ids - 1)], 'h400 + 4 * k));
      env.cycles(rand_range(1, 6));
    end
    env.cycles(rand_range(20, 80));

    // Healthy port, with IDs the hung port does not owe
    healthy_reads = rand_range(2, 4);
    doorbells = rand_range(2, 4);
    for (int j = 0; j < healthy_reads + doorbells; j++) begin
      if (j < healthy_reads)
        healthy_read(other, read_pool[read_ids + j], j * 'h1000 + rand_range(0, 'hFC0), rand_range(4, 64));
      else
        doorbell(other, write_pool[write_ids + j], j * 'h1000 + rand_range(0, 'hFC0), rand_range(4, 64));
      if (chance(50)) env.cycles(rand_range(1, 2));
    end
    header_read(header_port, read_pool[read_ids + healthy_reads], 4 * rand_range(0, 'h1C));
    $display("%s: port %0d hangs (ERR_MODE %0d) with %0d reads and %0d configuration writes on its tags, %0d read and %0d write IDs",
             test_name, port, err_mode, reads, writes, read_ids, write_ids);
    $display("%s: port %0d takes %0d reads and %0d doorbells, and root port %0d its header read",
             test_name, other, healthy_reads, doorbells, header_port);

    check_not_held();
    check_healthy(healthy.size());
    finish_hung();
  endtask

  // ==========================================================================
  // probe_hung_local_ids
  // ==========================================================================
  // Port 1 hangs with its 32 tags taken. IDs 40 to 47 each read an absent
  // device, answered locally, and then port 1 at once. Such a read waits on
  // port 1 alone, because the local answers are no port, so the eight fit in
  // the class of port 1. ID 48 does the same toward healthy port 3, and IDs
  // 50 to 52 read ports 0, 2 and 3. These owe nothing to port 1 and must be
  // taken at once and answered at their normal latency.
  task hung_local_ids();
    localparam int       PORT      = 1;
    localparam int       OTHER     = 3;
    localparam bit [7:0] OTHER_ID  = 8'd48;
    trv_cpu_req locals[$];
    trv_cpu_req other_read;
    longint earliest;
    int owed;

    start();
    hang(PORT, 0);
    for (int i = 0; i < TAGS; i++)
      holders[PORT].push_back(hung_read(PORT, 8'(i), i * 64, 4 << (i % 5)));
    wait_tags(PORT);

    // Local answer owed, then the hung port
    for (int i = 0; i < CLASS_LIMIT; i++) begin
      locals.push_back(absent_read(8'(40 + i), i));
      waiting[PORT].push_back(hung_read(PORT, 8'(40 + i), 'h1000 + i * 64, 4));
      env.cycles(WAIT_GAP);
    end
    env.cycles(HEALTHY_DELAY);

    // Local answer owed, then a healthy port, and fresh IDs
    healthy.push_back(absent_read(OTHER_ID, CLASS_LIMIT));
    if (chance(50)) begin
      other_read = trv_cpu_req::make_read(OTHER_ID, ECAM_ADDR + (48'(sec_bus(OTHER)) << 20) + 48'h10, 4);
      env.cpu_issue(other_read);
      healthy.push_back(other_read);
    end else begin
      healthy_read(OTHER, OTHER_ID, 'h40, 4);
      other_read = healthy[$];
    end
    healthy_read(0, 8'd50, 'h100, 64);
    healthy_read(2, 8'd51, 'h200, 16);
    healthy_read(OTHER, 8'd52, 'h1000, 64);
    $display("%s: ID %02x owes a local answer and then sends a %s of port %0d", test_name, OTHER_ID,
             other_read.note, OTHER);

    check_not_held();
    foreach (locals[i]) check_prompt(locals[i], $sformatf("absent device read %0d", i));
    check_healthy(healthy.size());

    // The case arose: reads taken while their ID still owed its local answer
    owed = 0;
    foreach (locals[i]) owed += still_owed(locals[i], waiting[PORT][i]);
    figure($sformatf("%s.reads_behind_local", test_name), real'(owed), "reads",
           $sformatf("(of %0d to port %0d taken before the R of their local answer)", CLASS_LIMIT, PORT));
    tb_check(owed > 0,
             $sformatf("every read of port %0d was taken after the local answer of its ID, so none owed it", PORT));
    tb_check(still_owed(healthy[0], other_read),
             $sformatf("%s id %02x of port %0d taken at %0d, after the R of its local answer at %0d", other_read.kind(),
                       OTHER_ID, OTHER, other_read.addr_cycle, healthy[0].first_resp_cycle));

    // Local answers of the IDs that wait on port 1
    earliest = earliest_expiry(PORT);
    foreach (locals[i])
      tb_check(locals[i].done && locals[i].resp_cycle < earliest,
               $sformatf("absent device read id %02x at %h %s, first timeout of port %0d possible at %0d",
                         locals[i].id, locals[i].addr,
                         locals[i].done ? $sformatf("answered at %0d", locals[i].resp_cycle) : "not answered",
                         PORT, earliest));
    finish_hung();
  endtask

  // ==========================================================================
  // Requests
  // ==========================================================================
  task start();
    env.bring_up(4'b1111);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.resp_delay_min = DRIVE_MIN;
    env.sb.resp_delay_max = DRIVE_MAX;
    fork
      collect();
    join_none
  endtask

  // The drive stops answering, and the first timeout contains its port
  task hang(int port, bit err_mode);
    bit [31:0] control;
    longint took;
    control = env.model.shadow[port].port_ctrl();
    control[8] = err_mode;
    env.reg_write(port_reg(port, REG_PORT_CTRL), control);
    env.reg_write(port_reg(port, REG_COMPLETION_TIMEOUT), 32'(PERIOD));
    env.reg_write(port_reg(port, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_CTO));
    env.commit(4'(1 << port), took);
    env.reg_write(port_reg(port, REG_ERR_STATUS), 32'h1_FFFF);
    env.sb.auto_respond[port] = 0;
    env.dll[port].tx_across_down = 1;
    hung.push_back(port);
  endtask

  function trv_cpu_req hung_read(int port, bit [7:0] id, int offset, int bytes);
    trv_cpu_req req;
    req = trv_cpu_req::make_read(id, 48'(mem_window(port)) + HUNG_AREA + 48'(offset), bytes);
    env.cpu_issue(req);
    out.expect_error(req, port);
    req.note = $sformatf("read of hung port %0d", port);
    return req;
  endfunction

  // A configuration write is answered OKAY whether it completes or fails
  function trv_cpu_req hung_config_write(int port, bit [7:0] id, int config_offset);
    trv_cpu_req req;
    req = trv_cpu_req::make_write(id, ECAM_ADDR + (48'(sec_bus(port)) << 20) + 48'(config_offset),
                                  out.bytes_of(config_offset + int'(id), 4));
    env.cpu_issue(req);
    req.exp_known = 1;
    req.exp_resp = `TRV_AXI_RESP_OKAY;
    req.note = $sformatf("configuration write of hung port %0d", port);
    return req;
  endfunction

  function void healthy_read(int port, bit [7:0] id, int offset, int bytes);
    trv_cpu_req req;
    req = trv_cpu_req::make_read(id, 48'(mem_window(port)) + HEALTHY_AREA + 48'(offset), bytes);
    env.cpu_issue(req);
    healthy.push_back(req);
  endfunction

  function void doorbell(int port, bit [7:0] id, int offset, int bytes);
    trv_cpu_req req;
    req = trv_cpu_req::make_write(id, 48'(mem_window(port)) + HEALTHY_AREA + 48'(offset),
                                  out.bytes_of(offset + int'(id), bytes));
    env.cpu_issue(req);
    healthy.push_back(req);
  endfunction

  function void header_read(int device, bit [7:0] id, int offset);
    trv_cpu_req req;
    req = trv_cpu_req::make_read(id, ECAM_ADDR + (48'(device) << 15) + 48'(offset), 4);
    env.cpu_issue(req);
    healthy.push_back(req);
  endfunction

  // Configuration read of a device that is not there, answered all-ones
  function trv_cpu_req absent_read(bit [7:0] id, int index);
    trv_cpu_req req;
    bit [47:0] device;
    case (index % 4)
      0:       device = (48'(sec_bus(index % PORTS)) << 20) + (48'(1 + index % 7) << 15);
      1:       device = 48'(PORTS + index) << 15;
      2:       device = (48'h08 << 20) + (48'(index % 32) << 15);
      default: device = (48'(sec_bus(index % PORTS)) << 20) + (48'd3 << 15) + (48'd5 << 12);
    endcase
    req = trv_cpu_req::make_read(id, ECAM_ADDR + device + 48'(4 * (index % 64)), 4);
    env.cpu_issue(req);
    tb_check(req.exp_all_ones && req.note == "local configuration",
             $sformatf("%h is not an absent device in the model", req.addr));
    return req;
  endfunction

  // The read was taken before the R of the local answer ahead of it
  function bit still_owed(trv_cpu_req local_read, trv_cpu_req later);
    return later.addr_cycle != 0 && (local_read.first_resp_cycle == 0 || later.addr_cycle < local_read.first_resp_cycle);
  endfunction

  // Requests taken by the hung drives, each retired from the tag table once
  // answered, so that a tag freed by containment may be seen again
  task collect();
    forever begin
      env.cycles(1);
      foreach (hung[k]) begin
        int port;
        port = hung[k];
        while (env.sb.np_seen[port].size() > 0) seen[port].push_back(env.sb.np_seen[port].pop_front());
        foreach (seen[port][i]) if (seen[port][i].req.done) out.retire(port, seen[port][i]);
      end
    end
  endtask

  function trv_ob_read sent_of(int port, trv_cpu_req req);
    foreach (seen[port][i]) if (seen[port][i].req == req) return seen[port][i];
    return null;
  endfunction

  task wait_tags(int port);
    int waited;
    waited = 0;
    while (seen[port].size() < TAGS && waited < 4000) begin
      env.cycles(1);
      waited++;
    end
    env.cycles(ADDRESS_PROMPT);
    tb_check(seen[port].size() == TAGS,
             $sformatf("port %0d sent %0d requests to its hung drive, expected one for each of its %0d tags", port,
                       seen[port].size(), TAGS));
    foreach (holders[port][i])
      tb_check(sent_of(port, holders[port][i]) != null,
               $sformatf("%s id %02x at %h never reached hung port %0d", holders[port][i].kind(),
                         holders[port][i].id, holders[port][i].addr, port));
  endtask

  task wait_answered(trv_cpu_req reqs[$], int limit, string what);
    int waited;
    int open;
    waited = 0;
    do begin
      open = 0;
      foreach (reqs[i]) open += !reqs[i].done;
      if (open > 0) begin
        env.cycles(8);
        waited += 8;
      end
    end while (open > 0 && waited < limit);
    foreach (reqs[i])
      tb_check(reqs[i].done, $sformatf("%s id %02x at %h (%s) not answered %0d cycles after issue", what,
                                       reqs[i].id, reqs[i].addr, reqs[i].note, cycle - reqs[i].issue_cycle));
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  // A timer starts when its TLP is queued, after the address handshake
  function longint earliest_expiry(int port);
    longint first;
    first = -1;
    foreach (holders[port][i])
      if (holders[port][i].addr_cycle != 0 && (first < 0 || holders[port][i].addr_cycle < first))
        first = holders[port][i].addr_cycle;
    return first + longint'(PERIOD);
  endfunction

  function longint normal_bound(int requests);
    return longint'(AR_TO_TLP) + longint'(DRIVE_MAX) + longint'(CPL_TO_R) + longint'(REQUEST_SLACK * requests);
  endfunction

  // The W beat of a parked write is taken with its address. Doorbells have
  // no W figure, and their B bound covers the W beats ahead of it.
  function void check_prompt(trv_cpu_req req, string what, bit with_data = 1);
    longint address;
    longint data;
    bit data_late;
    address = req.addr_cycle - req.issue_cycle;
    data = req.w_last_cycle - req.issue_cycle;
    data_late = with_data && req.write && (req.w_last_cycle == 0 || data > longint'(ADDRESS_PROMPT));
    tb_check(req.addr_cycle != 0 && address <= longint'(ADDRESS_PROMPT) && !data_late,
             $sformatf("%s id %02x at %h: address %s, last W %s, at most %0d cycles after issue", what, req.id,
                       req.addr, (req.addr_cycle == 0) ? "not taken" : $sformatf("taken after %0d", address),
                       !req.write ? "none" : (req.w_last_cycle == 0) ? "not taken" :
                       $sformatf("taken after %0d", data), ADDRESS_PROMPT));
  endfunction

  // Waiting requests park, so neither address channel is held
  task check_not_held();
    env.cycles(ADDRESS_PROMPT);
    foreach (hung[k]) begin
      int port;
      port = hung[k];
      for (int i = 0; i < waiting[port].size(); i++)
        check_prompt(waiting[port][i], $sformatf("%s %0d waiting on port %0d", waiting[port][i].kind(), i, port));
    end
    foreach (healthy[j]) check_prompt(healthy[j], $sformatf("%s %0d beside the hung port", healthy[j].kind(), j), 0);
  endtask

  // Requests that owe nothing to a hung port, answered at their normal
  // latency. The bound is that of a read of the healthy port behind the
  // other requests of the burst; local answers and posted B responses have
  // no figure of their own and are held to the same bound.
  task check_healthy(int requests);
    longint bound;
    longint slowest;
    longint earliest;
    int waited;
    bound = normal_bound(requests);
    wait_answered(healthy, 3 * PERIOD, "request beside the hung port");
    earliest = -1;
    foreach (hung[k]) if (earliest < 0 || earliest_expiry(hung[k]) < earliest) earliest = earliest_expiry(hung[k]);
    slowest = 0;
    foreach (healthy[j]) begin
      trv_cpu_req req;
      longint latency;
      req = healthy[j];
      if (!req.done || req.addr_cycle == 0) continue;
      latency = req.resp_cycle - req.addr_cycle;
      if (latency > slowest) slowest = latency;
      tb_check(latency <= bound && req.resp_cycle < earliest,
               $sformatf("%s id %02x at %h (%s) answered %0d cycles after issue and %0d after its address handshake (bound %0d), first timeout possible %0d cycles after issue",
                         req.kind(), req.id, req.addr, req.note, req.resp_cycle - req.issue_cycle, latency, bound,
                         earliest - req.issue_cycle));
    end
    figure($sformatf("%s.healthy_slowest", test_name), real'(slowest), "cycles",
           $sformatf("(address to answer, bound %0d)", bound));

    // Doorbells leave as MWr TLPs of their port
    waited = 0;
    while (doorbells_open() > 0 && waited < int'(bound)) begin
      env.cycles(1);
      waited++;
    end
    foreach (healthy[j])
      tb_check(!doorbell_open(healthy[j]),
               $sformatf("write id %02x at %h answered at %0d but its MWr not seen on the link by %0d",
                         healthy[j].id, healthy[j].addr, healthy[j].resp_cycle, cycle));
  endtask

  function bit doorbell_open(trv_cpu_req req);
    int port;
    if (!req.write || !req.done) return 0;
    void'(env.model.decode(req.addr, port));
    foreach (env.sb.obw_wait[port][i]) if (env.sb.obw_wait[port][i].req == req) return 1;
    return 0;
  endfunction

  function int doorbells_open();
    int count;
    count = 0;
    foreach (healthy[j]) count += doorbell_open(healthy[j]);
    return count;
  endfunction

  // Every request of a hung port is answered once with its error answer
  // (the scoreboard holds the response and the data, and the CPU model
  // flags a second answer). Those that held a tag are answered no earlier
  // than the first possible timeout and within 100 cycles of each other,
  // because the first timeout contains the port. Those that waited are
  // answered when they leave the side queue, which no bound covers, and
  // must never reach the drive while it holds every tag.
  task check_hung(int port);
    longint earliest;
    longint first;
    longint last;
    longint newest_tlp;
    longint latest_expiry;
    trv_ob_read sent;

    earliest = earliest_expiry(port);
    first = -1;
    last = 0;
    newest_tlp = 0;
    foreach (holders[port][i]) begin
      trv_cpu_req req;
      req = holders[port][i];
      if (!req.done) continue;
      tb_check(req.resp_cycle >= earliest,
               $sformatf("%s id %02x at %h answered at %0d, %0d cycles after its address, before port %0d could time out at %0d",
                         req.kind(), req.id, req.addr, req.resp_cycle, req.resp_cycle - req.addr_cycle, port, earliest));
      if (first < 0 || req.resp_cycle < first) first = req.resp_cycle;
      if (req.resp_cycle > last) last = req.resp_cycle;
      sent = sent_of(port, req);
      if (sent != null && sent.sent.present_cycle > newest_tlp) newest_tlp = sent.sent.present_cycle;
    end
    if (first < 0) return;

    latest_expiry = newest_tlp + longint'(PERIOD * 5 / 4);
    tb_check(first <= latest_expiry + longint'(ANSWER_LIMIT),
             $sformatf("first of %0d tag holders of port %0d answered at %0d, newest TLP at %0d, so a timeout was due by %0d",
                       holders[port].size(), port, first, newest_tlp, latest_expiry));
    tb_check(last - first <= longint'(ANSWER_LIMIT),
             $sformatf("tag holders of port %0d answered from %0d to %0d, %0d cycles apart, limit %0d", port, first, last,
                       last - first, ANSWER_LIMIT));
    figure($sformatf("%s.p%0d_first_answer", test_name, port), real'(first - earliest), "cycles",
           $sformatf("(after the earliest expiry, at most %0d)", latest_expiry + longint'(ANSWER_LIMIT) - earliest));
    figure($sformatf("%s.p%0d_tag_answer_spread", test_name, port), real'(last - first), "cycles",
           $sformatf("(%0d tag holders, limit %0d)", holders[port].size(), ANSWER_LIMIT));

    last = 0;
    foreach (waiting[port][i]) begin
      trv_cpu_req req;
      req = waiting[port][i];
      if (!req.done) continue;
      tb_check(req.resp_cycle >= earliest,
               $sformatf("%s id %02x at %h waiting on port %0d answered at %0d, before the port could time out at %0d",
                         req.kind(), req.id, req.addr, port, req.resp_cycle, earliest));
      if (req.resp_cycle > last) last = req.resp_cycle;
      sent = sent_of(port, req);
      if (sent != null)
        tb_check(sent.sent.present_cycle >= earliest,
                 $sformatf("%s id %02x waiting on port %0d sent at %0d while every tag was held until at least %0d",
                           req.kind(), req.id, port, sent.sent.present_cycle, earliest));
    end
    figure($sformatf("%s.p%0d_parked_answered", test_name, port), real'(last - first), "cycles",
           $sformatf("(last of %0d waiting, after the first tag answer)", waiting[port].size()));
  endtask

  // Answers of every hung port, then containment and release. A read that
  // the drive answers again follows each release.
  task finish_hung();
    foreach (hung[k]) begin
      wait_answered(holders[hung[k]], 3 * PERIOD, "request holding a tag");
      wait_answered(waiting[hung[k]], 3 * PERIOD, "request waiting for room");
    end
    foreach (hung[k]) check_hung(hung[k]);
    if (error_count > 0) return;

    foreach (hung[k]) begin
      int port;
      bit saw_containing;
      trv_cpu_req req;
      port = hung[k];
      ctn.wait_contained(port, 4000, saw_containing);
      ctn.check_contained_regs(port, 6'(1 << trv_tests_ctn::TRIG_CTO), 32'(1 << trv_tests_ctn::EV_CPL_TIMEOUT));
      ctn.forget_port(port);
      ctn.restore_link(port);
      ctn.release_port(port);
      env.sb.auto_respond[port] = 1;
      req = trv_cpu_req::make_read(8'(8'hF0 + port), 48'(mem_window(port)) + AFTER_AREA, 64);
      env.cpu_issue(req);
      out.wait_done(req, 2000);
    end
    env.drain(20000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask
endclass

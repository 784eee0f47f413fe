// ============================================================================
// trv_tb_tests_side.svh : side queue order and room at busy ports
// ============================================================================

class trv_tests_side;
  trv_env       env;
  trv_tests_out out;

  // Held posted writes behind a slow configuration write
  localparam int       SLOW_PORT     = 0;
  localparam int       POSTED_PORT   = 1;
  localparam int       HEADER_PORT   = 2;
  localparam int       SLOW_DELAY    = 400;
  localparam int       ROUNDS        = 3;
  localparam bit [7:0] HELD_ID       = 8'h21;
  localparam bit [7:0] READBACK_ID   = 8'h22;
  localparam int       ROUND_LIMIT   = 4000;

  // Read streams that keep one port full
  localparam int       STREAM_DELAY  = 150;
  localparam int       STREAM_DEPTH  = 40;
  localparam int       WARM_UP       = 1000;
  localparam int       STREAM_AFTER  = 4000;
  localparam int       DRAIN_LIMIT   = 2000;
  localparam int       AR_TO_TLP     = 10;
  localparam bit [7:0] LARGE_ID      = 8'hC0;
  localparam bit [7:0] CFG_WRITE_ID  = 8'hC1;

  // Address areas in the port windows
  localparam bit [47:0] POSTED_AREA  = 48'h10_0000;
  localparam bit [47:0] STREAM_AREA  = 48'h20_0000;
  localparam bit [47:0] LARGE_AREA   = 48'h3F_0000;
  localparam int        STREAM_SLOTS = 4096;

  string      test_name;
  trv_cpu_req stream[$];
  trv_cpu_req stream_open[$];
  trv_ob_read stream_sent[$];
  int         stream_slot;
  int         stream_bytes;
  int         stream_port;
  bit         polling;
  longint     poll_start[$];
  longint     poll_end[$];
  bit [7:0]   poll_value[$];

  function new(trv_env env_handle);
    env = env_handle;
    out = new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "ob_held_posted_b_order":   return 30000;
      "ob_large_read_room_order": return 30000;
      "ob_cfgwr_busy_port":       return 30000;
      default:                    return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_side tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    test_name = name;
    case (name)
      "ob_held_posted_b_order":   held_posted_b_order();
      "ob_large_read_room_order": large_read_room_order();
      "ob_cfgwr_busy_port":       cfgwr_busy_port();
      default:                    handled = 0;
    endcase
  endtask

  // ==========================================================================
  // ob_held_posted_b_order
  // ==========================================================================
  // With one AWID, a configuration write to port 0, whose drive answers after
  // 400 cycles, is followed by a run of posted writes to port 1, a write of
  // the subordinate bus in the header of root port 2 and a second run of
  // posted writes. The posted writes are held behind the configuration
  // write, so their TLPs leave at once and their B responses wait. The B
  // responses must come in AW order, and the header must hold its new value
  // no earlier than the B of the first run and no later than its own B.
  // The first round has runs of 2 and 1 writes, the others draw them.
  task held_posted_b_order();
    bit [7:0] value;

    env.bring_up(4'b1111);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.keep_log = 1;
    env.sb.resp_delay_min = SLOW_DELAY;
    env.sb.resp_delay_max = SLOW_DELAY;
    env.sb.split_pct = 0;

    value = sub_bus(HEADER_PORT);
    polling = 1;
    fork
      poll_header();
    join_none
    for (int round = 0; round < ROUNDS; round++) begin
      int first_run;
      int second_run;
      first_run = (round == 0) ? 2 : rand_range(1, 4);
      second_run = (round == 0) ? 1 : rand_range(1, 3);
      held_round(round, first_run, second_run, value);
      if (error_count > 0) break;
    end
    polling = 0;
    env.cycles(8);
    env.drain(5000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  task held_round(int round, int first_run, int second_run, inout bit [7:0] value);
    trv_cpu_req config_write;
    trv_cpu_req header_write;
    trv_cpu_req readback;
    trv_cpu_req posted[$];
    trv_cpu_req order[$];
    trv_tlp cpl;
    byte_queue_t line;
    bit [7:0] old_value;
    bit [7:0] new_value;
    longint first_run_b;
    longint header_b;
    longint seen_new;
    int header_index;

    old_value = value;
    new_value = 8'(sub_bus(HEADER_PORT) - 8'(round + 1));
    line.push_back(new_value);
    $display("%s: round %0d, %0d posted writes, the header write, %0d posted writes", test_name, round,
             first_run, second_run);

    // One AWID throughout
    config_write = trv_cpu_req::make_write(HELD_ID, ECAM_ADDR + (48'(sec_bus(SLOW_PORT)) << 20) +
                                           48'(8'h10 + 4 * round), out.bytes_of(round + 1, 4));
    env.cpu_issue(config_write);
    order.push_back(config_write);
    for (int i = 0; i < first_run + second_run; i++) begin
      trv_cpu_req req;
      if (i == first_run) begin
        header_write = trv_cpu_req::make_write(HELD_ID, ECAM_ADDR + (48'(HEADER_PORT) << 15) + 48'h1A, line);
        env.cpu_issue(header_write);
        header_index = order.size();
        order.push_back(header_write);
      end
      req = posted_write(round * 8 + i);
      posted.push_back(req);
      order.push_back(req);
    end
    tb_check(header_write.note == "root header", "model does not decode the header write to the root port header");
    foreach (order[i]) out.wait_done(order[i], ROUND_LIMIT);
    if (!config_write.done || !header_write.done) return;

    // The configuration write is answered first, once its completion is in
    cpl = config_write.last_cpl;
    tb_check(cpl != null && cpl.last_cycle != 0 && config_write.first_resp_cycle > cpl.last_cycle,
             $sformatf("first B of id %02x at %0d, %s: a later write of the id was answered ahead of the configuration write",
                       HELD_ID, config_write.first_resp_cycle,
                       (cpl == null || cpl.last_cycle == 0) ? "its completion never arrived" :
                       $sformatf("before its completion arrived at %0d", cpl.last_cycle)));

    // Held writes send their TLPs at once, ahead of that completion
    foreach (posted[i]) begin
      longint sent;
      sent = mwr_cycle(posted[i]);
      tb_check(sent != 0 && cpl != null && cpl.last_cycle != 0 && sent < cpl.last_cycle,
               $sformatf("posted write %0d of id %02x at %h: MWr %s, completion of the configuration write at %0d",
                         i, HELD_ID, posted[i].addr, (sent == 0) ? "never seen" : $sformatf("seen at %0d", sent),
                         (cpl == null) ? 0 : cpl.last_cycle));
    end

    // Header change between the first run's B and the header write's B
    first_run_b = order[header_index - 1].resp_cycle;
    header_b = header_write.first_resp_cycle;
    foreach (poll_value[k]) begin
      if (poll_value[k] == new_value && poll_end[k] < first_run_b)
        tb_error($sformatf("root port %0d subordinate bus reads %02x at %0d, before the B of the write ahead of the header write at %0d",
                           HEADER_PORT, new_value, poll_end[k], first_run_b));
      if (poll_value[k] == old_value && poll_start[k] > header_b)
        tb_error($sformatf("root port %0d subordinate bus still reads %02x in an access from %0d, after the header write's B rose at %0d",
                           HEADER_PORT, old_value, poll_start[k], header_b));
    end
    seen_new = 0;
    foreach (poll_value[k]) if (seen_new == 0 && poll_value[k] == new_value) seen_new = poll_end[k];
    tb_check(seen_new != 0,
             $sformatf("root port %0d subordinate bus never read %02x by APB in the round, header write's B at %0d",
                       HEADER_PORT, new_value, header_write.resp_cycle));
    figure($sformatf("%s.r%0d_first_b", test_name, round), real'(config_write.resp_cycle - config_write.addr_cycle),
           "cycles", $sformatf("(AW to B of the configuration write, drive delay %0d)", SLOW_DELAY));
    figure($sformatf("%s.r%0d_header_seen", test_name, round), real'(seen_new - first_run_b), "cycles",
           $sformatf("(B of the write ahead to the first APB read of the new value, its own B %0d)",
                     header_write.resp_cycle - first_run_b));

    // Read back through ECAM after the B
    env.model.shadow[HEADER_PORT].sub = new_value;
    readback = trv_cpu_req::make_read(READBACK_ID, ECAM_ADDR + (48'(HEADER_PORT) << 15) + 48'h18, 4);
    env.cpu_issue(readback);
    out.wait_done(readback, 500);
    if (readback.done && readback.rdata.size() > 0)
      tb_check(readback.rdata[0][8*'h1A+:8] == new_value,
               $sformatf("root port %0d subordinate bus reads %02x after the header write's B at %0d, written %02x",
                         HEADER_PORT, readback.rdata[0][8*'h1A+:8], header_write.resp_cycle, new_value));
    env.cycles(20);
    value = new_value;
    poll_value.delete();
    poll_start.delete();
    poll_end.delete();
  endtask

  // A posted write within one 64-byte block, so that it becomes one MWr
  function trv_cpu_req posted_write(int index);
    trv_cpu_req req;
    int offset;
    int bytes;
    offset = 4 * rand_range(0, 12);
    bytes = rand_range(1, 64 - offset);
    req = trv_cpu_req::make_write(HELD_ID, 48'(mem_window(POSTED_PORT)) + POSTED_AREA + 48'(index * 64 + offset),
                                  out.bytes_of(index + 7, bytes));
    env.cpu_issue(req);
    return req;
  endfunction

  // Cycle of the MWr that starts at the write's first byte, 0 if none
  function longint mwr_cycle(trv_cpu_req req);
    foreach (env.sb.tx_log[POSTED_PORT][i]) begin
      trv_tlp tlp;
      tlp = env.sb.tx_log[POSTED_PORT][i];
      if (tlp.is_mwr() && tlp.addr + 64'(tlp.first_offset()) == 64'(req.addr)) return tlp.last_cycle;
    end
    return 0;
  endfunction

  // Subordinate bus of the header port by APB, each value with the span of
  // its access
  task poll_header();
    while (polling) begin
      bit [31:0] bus;
      longint start;
      start = cycle;
      env.reg_read(port_reg(HEADER_PORT, REG_BUS), bus);
      poll_start.push_back(start);
      poll_end.push_back(cycle);
      poll_value.push_back(bus[15:8]);
      env.cycles(1);
    end
  endtask

  // ==========================================================================
  // ob_large_read_room_order
  // ==========================================================================
  // The drive of port 2 answers after 150 cycles. 128-byte reads with
  // distinct IDs keep its 32 tags, 64 completion lines and 64 R beats in use,
  // and an aligned 512-byte read joins the stream. It waits for room, so
  // every later read of the port waits behind it and the reads that wait
  // leave in request order. No read taken on AR after it may reach the link
  // before it, and it must be answered while the stream still runs.
  task large_read_room_order();
    localparam int PORT = 2;
    trv_cpu_req large_read;
    trv_ob_read large_sent;
    longint stream_end;
    longint large_mrd;
    int passed;
    int behind;

    stream_start(PORT, 128);
    run_stream(cycle + WARM_UP);

    large_read = trv_cpu_req::make_read(LARGE_ID, 48'(mem_window(PORT)) + LARGE_AREA, 512);
    env.cpu_issue(large_read);
    large_sent = request_of(large_read);
    tb_check(large_sent != null, $sformatf("model sends no MRd for the 512-byte read at %h", large_read.addr));
    run_stream(cycle + STREAM_AFTER);
    stream_end = cycle;
    finish_stream(stream_end);
    if (large_sent == null) return;

    // Reads taken after the large one reach the link after it
    large_mrd = sent_cycle(large_sent);
    tb_check(large_mrd != 0, $sformatf("512-byte read id %02x never reached port %0d", LARGE_ID, PORT));
    passed = 0;
    behind = 0;
    foreach (stream[i]) begin
      trv_cpu_req req;
      longint mrd;
      req = stream[i];
      if (req.addr_cycle <= large_read.addr_cycle) continue;
      mrd = sent_cycle(stream_sent[i]);
      if (large_mrd != 0 && req.addr_cycle < large_mrd) behind++;
      if (mrd != 0 && (large_mrd == 0 || mrd < large_mrd)) begin
        passed++;
        if (passed <= 5)
          tb_error($sformatf("read id %02x taken on AR at %0d, after the 512-byte read at %0d, reached port %0d at %0d, before the 512-byte read at %0d",
                             req.id, req.addr_cycle, large_read.addr_cycle, PORT, mrd, large_mrd));
      end
    end
    figure($sformatf("%s.reads_passing", test_name), real'(passed), "reads",
           "(taken after the 512-byte read, sent before it, 0 expected)");
    figure($sformatf("%s.reads_behind", test_name), real'(behind), "reads",
           "(taken after the 512-byte read, before its MRd)");
    tb_check(large_mrd == 0 || (large_mrd - large_read.addr_cycle > longint'(AR_TO_TLP) && behind > 0),
             $sformatf("512-byte read sent %0d cycles after its AR with %0d reads taken meanwhile, so it never waited for room",
                       large_mrd - large_read.addr_cycle, behind));

    // Answered while the stream runs
    figure($sformatf("%s.large_latency", test_name), real'(large_read.resp_cycle - large_read.addr_cycle),
           "cycles", $sformatf("(AR to last R of the 512-byte read, stream of %0d cycles after it)", STREAM_AFTER));
    figure($sformatf("%s.large_wait", test_name), real'(large_mrd - large_read.addr_cycle), "cycles",
           "(AR to MRd of the 512-byte read)");
    tb_check(large_read.done && large_read.resp_cycle < stream_end,
             $sformatf("512-byte read id %02x taken at %0d %s, the stream ran until %0d", LARGE_ID,
                       large_read.addr_cycle,
                       large_read.done ? $sformatf("answered at %0d", large_read.resp_cycle) : "never answered",
                       stream_end));
  endtask

  // ==========================================================================
  // ob_cfgwr_busy_port
  // ==========================================================================
  // The drive of port 0 answers after 150 cycles, and 64-byte reads with
  // distinct IDs keep its 32 tags in use. A configuration write to its device
  // joins the stream. No bound is given for it, but it must be answered once
  // with OKAY, its CfgWr must carry its data, and its B must come by the end
  // of the stream plus 2,000 cycles.
  task cfgwr_busy_port();
    localparam int REGISTER = 'h20;
    trv_cpu_req config_write;
    trv_ob_read config_sent;
    byte_queue_t data;
    longint stream_end;
    int waiting;

    stream_start(0, 64);
    run_stream(cycle + WARM_UP);

    data = out.bytes_of(CFG_WRITE_ID, 4);
    config_write = trv_cpu_req::make_write(CFG_WRITE_ID, ECAM_ADDR + (48'(sec_bus(0)) << 20) + 48'(REGISTER), data);
    env.cpu_issue(config_write);
    config_sent = request_of(config_write);
    tb_check(config_sent != null, $sformatf("model sends no CfgWr for the write at %h", config_write.addr));
    run_stream(cycle + STREAM_AFTER);
    stream_end = cycle;

    // Reads of the stream waited for a tag when the write was taken
    waiting = 0;
    foreach (stream[i])
      if (stream[i].addr_cycle != 0 && stream[i].addr_cycle + longint'(AR_TO_TLP) < config_write.addr_cycle &&
          (sent_cycle(stream_sent[i]) == 0 || sent_cycle(stream_sent[i]) > config_write.addr_cycle))
        waiting++;
    figure($sformatf("%s.reads_waiting_at_aw", test_name), real'(waiting), "reads",
           "(taken on AR over 10 cycles before the AW of the write, sent after it)");
    tb_check(config_write.addr_cycle != 0 && waiting > 0,
             $sformatf("no read of port 0 waited when the configuration write was taken at %0d, so the port was not busy",
                       config_write.addr_cycle));

    finish_stream(stream_end);
    tb_check(config_write.done && config_write.resp_cycle <= stream_end + longint'(DRAIN_LIMIT),
             $sformatf("configuration write id %02x taken at %0d %s, the stream ended at %0d (limit %0d after it)",
                       CFG_WRITE_ID, config_write.addr_cycle,
                       config_write.done ? $sformatf("answered at %0d", config_write.resp_cycle) : "never answered",
                       stream_end, DRAIN_LIMIT));
    if (!config_write.done || config_sent == null) return;
    figure($sformatf("%s.config_write_latency", test_name), real'(config_write.resp_cycle - config_write.addr_cycle),
           "cycles", "(AW to B, no bound given)");

    // Answered once, with OKAY, after its CfgWr carried the data
    tb_check(config_write.resp == `TRV_AXI_RESP_OKAY,
             $sformatf("configuration write answered %0d, expected OKAY", config_write.resp));
    tb_check(!env.cpu.b_wait.exists(CFG_WRITE_ID) || env.cpu.b_wait[CFG_WRITE_ID].size() == 0,
             "configuration write still owed a B after its answer");
    tb_check(config_sent.sent != null && config_sent.sent.is_cfg() && config_sent.sent.has_data(),
             $sformatf("port 0 sent no CfgWr for the configuration write answered at %0d", config_write.resp_cycle));
    if (config_sent.sent == null) return;
    tb_check(config_sent.sent.fbe == 4'hF && config_sent.sent.reg_dw == 10'(REGISTER >> 2) &&
             config_sent.sent.bus == sec_bus(0) && config_sent.sent.data.size() == 4,
             $sformatf("CfgWr on port 0 is %s, expected register %03x of bus %02x with all four bytes enabled",
                       config_sent.sent.show(), REGISTER, sec_bus(0)));
    foreach (data[i])
      if (i < config_sent.sent.data.size())
        tb_check(config_sent.sent.data[i] == data[i],
                 $sformatf("CfgWr byte %0d is %02x, written %02x", i, config_sent.sent.data[i], data[i]));
    tb_check(config_sent.sent.last_cycle < config_write.resp_cycle,
             $sformatf("configuration write answered at %0d, before its CfgWr left at %0d", config_write.resp_cycle,
                       config_sent.sent.last_cycle));
  endtask

  // ==========================================================================
  // Read stream
  // ==========================================================================
  task stream_start(int port, int bytes);
    env.bring_up(4'b1111);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.resp_delay_min = STREAM_DELAY;
    env.sb.resp_delay_max = STREAM_DELAY;
    env.sb.split_pct = 0;
    stream_port = port;
    stream_bytes = bytes;
    stream_slot = 0;
  endtask

  // Refills the stream to its depth every cycle until the given cycle
  task run_stream(longint stop);
    while (cycle < stop) begin
      for (int i = stream_open.size() - 1; i >= 0; i--) if (stream_open[i].done) stream_open.delete(i);
      while (stream_open.size() < STREAM_DEPTH) stream_read();
      env.cycles(1);
    end
  endtask

  function void stream_read();
    trv_cpu_req req;
    bit [7:0] id;
    id = free_id();
    req = trv_cpu_req::make_read(id, 48'(mem_window(stream_port)) + STREAM_AREA +
                                 48'((stream_slot % STREAM_SLOTS) * stream_bytes), stream_bytes);
    stream_slot++;
    env.cpu_issue(req);
    stream.push_back(req);
    stream_open.push_back(req);
    stream_sent.push_back(request_of(req));
  endfunction

  // IDs of the stream stay distinct among its open reads
  function bit [7:0] free_id();
    for (int k = 0; k < 256; k++) begin
      bit [7:0] id;
      bit busy;
      id = 8'(stream_slot + k);
      busy = id == LARGE_ID || id == CFG_WRITE_ID;
      foreach (stream_open[i]) busy |= stream_open[i].id == id;
      if (!busy) return id;
    end
    tb_error("no free ID for the read stream");
    return 8'h00;
  endfunction

  // Every read answered within the drain after the stream ends
  task finish_stream(longint stream_end);
    int open;
    int waited;
    waited = 0;
    do begin
      open = 0;
      foreach (stream[i]) open += !stream[i].done;
      if (open > 0) begin
        env.cycles(8);
        waited += 8;
      end
    end while (open > 0 && waited < DRAIN_LIMIT);
    tb_check(open == 0, $sformatf("%0d reads of port %0d open %0d cycles after the stream ended at %0d", open,
                                  stream_port, cycle - stream_end, stream_end));
    foreach (stream_sent[i])
      tb_check(stream_sent[i] != null, $sformatf("model sends no MRd for stream read %0d", i));
    figure($sformatf("%s.stream_reads", test_name), real'(stream.size()), "reads",
           $sformatf("(%0d bytes, depth %0d, drive delay %0d)", stream_bytes, STREAM_DEPTH, STREAM_DELAY));
    env.drain(20000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Cycle in which the request's TLP was presented on the link, 0 if never
  function longint sent_cycle(trv_ob_read read);
    return (read == null || read.sent == null) ? 0 : read.sent.present_cycle;
  endfunction

  function trv_ob_read request_of(trv_cpu_req req);
    for (int i = env.sb.obr_open.size() - 1; i >= 0; i--) if (env.sb.obr_open[i].req == req) return env.sb.obr_open[i];
    return null;
  endfunction
endclass

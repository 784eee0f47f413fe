// ============================================================================
// trv_tb_tests_tx.svh : s_axi answers, bus decode, tags and completions
// ============================================================================

class trv_tests_tx;
  trv_env       env;
  trv_tests_ctn ctn;

  // Transmit stall with writes in flight
  localparam int STALL_MIN       = 100;
  localparam int STALL_MAX       = 400;
  localparam int CFG_WRITE_ID    = 6;
  localparam int CFG_REGISTER    = 'h58;
  localparam int STALL_WRITES    = 300;
  localparam int STUCK_CYCLES    = 16;
  localparam int W_LAG           = 24;

  // Hung drive holding every tag of its port
  localparam int HUNG_TIMEOUT    = 6000;
  localparam int NORMAL_LATENCY  = 1000;

  // Split completions behind slow writes
  localparam int SPLIT_READS     = 32;
  localparam int SPLIT_B_LATENCY = 1200;
  localparam int RING_SLOTS      = 32;
  localparam int HOLD_LIMIT      = 16;
  localparam int RETIRE_SLACK    = 4;

  // Bus ranges of two ports: lower port SEC and SUB, higher port SEC and SUB
  localparam int ARRANGEMENTS    = 14;
  localparam bit [7:0] RANGES[ARRANGEMENTS][4] = '{
      '{8'h20, 8'h2F, 8'h25, 8'h26},
      '{8'h25, 8'h26, 8'h20, 8'h2F},
      '{8'h20, 8'h28, 8'h20, 8'h24},
      '{8'h20, 8'h24, 8'h20, 8'h28},
      '{8'h20, 8'h26, 8'h24, 8'h2A},
      '{8'h24, 8'h2A, 8'h20, 8'h26},
      '{8'h20, 8'h27, 8'h20, 8'h27},
      '{8'h20, 8'h24, 8'h24, 8'h28},
      '{8'h24, 8'h28, 8'h20, 8'h24},
      '{8'h20, 8'h2F, 8'h25, 8'h2F},
      '{8'h25, 8'h2F, 8'h20, 8'h2F},
      '{8'h20, 8'h2F, 8'h22, 8'h22},
      '{8'h22, 8'h22, 8'h20, 8'h2F},
      '{8'h20, 8'h2A, 8'h2A, 8'h2C}
  };
  localparam int PAIRS[4][2] = '{'{0, 1}, '{1, 2}, '{2, 3}, '{0, 3}};

  // Receive stream watch of the split completion test
  int           watch_port;
  bit           watch_on;
  trv_ib_write  split_writes[$];
  trv_tlp       split_closing[$];
  int           hold_run;
  int           longest_hold;
  int           full_ring_holds;

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "ob_cfgwr_b_after_w":         return 80000;
      "ob_bus_overlap":             return 120000;
      "ob_read_tag_wait_hung_port": return 90000;
      "ib_split_cpl_queue":         return 60000;
      default:                      return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_tx tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "ob_cfgwr_b_after_w":         cfgwr_b_after_w();
      "ob_bus_overlap":             bus_overlap();
      "ob_read_tag_wait_hung_port": read_tag_wait_hung_port();
      "ib_split_cpl_queue":         split_cpl_queue();
      default:                      handled = 0;
    endcase
  endtask

  // ==========================================================================
  // ob_cfgwr_b_after_w
  // ==========================================================================
  // Writes that the block answers before their W beats are in: the
  // containment flush of a port whose transmit stream has stalled, and every
  // path that answers a write locally. The CPU model flags a B that comes
  // before the last W handshake of its write.
  task cfgwr_b_after_w();
    int port;
    int other;
    int stall;
    trv_cpu_req req;
    byte_queue_t line;

    port = rand_range(0, PORTS - 1);
    other = (port + 1) % PORTS;
    stall = rand_range(STALL_MIN, STALL_MAX);
    $display("ob_cfgwr_b_after_w: port %0d stalls its transmit stream, stall timeout %0d", port, stall);
    env.bring_up(4'b1111);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;

    // Normal answers with W beats late after AW
    env.cpu.w_lag = W_LAG;
    for (int p = 0; p < PORTS; p++) begin
      env.cpu_issue(trv_cpu_req::make_write(8'(p), 48'(mem_window(p)) + 48'h1_0000, pattern(p, 192)));
      env.cpu_issue(trv_cpu_req::make_write(8'(CFG_WRITE_ID), ECAM_ADDR + (48'(sec_bus(p)) << 20) +
                                            48'(CFG_REGISTER), pattern(p + 8, 4)));
    end
    env.drain(20000);
    env.cpu.w_lag = 0;

    // Posted ring full first, then the non-posted slots
    stall_and_contain(port, stall, 1);
    env.dll[port].tx_hold = 0;
    ctn.release_port(port);
    stall_and_contain(port, stall, 0);

    // Local answers, each W beat late after its AW
    env.cpu.w_lag = W_LAG;
    env.cpu_issue(trv_cpu_req::make_write(8'h20, 48'(mem_window(port)) + 48'h4_0000, pattern(20, 128)));
    env.cpu_issue(trv_cpu_req::make_write(8'h21, ECAM_ADDR + (48'(sec_bus(port)) << 20) + 48'(CFG_REGISTER),
                                          pattern(21, 4)));
    env.cpu_issue(trv_cpu_req::make_write(8'h22, 48'h7000_0000, pattern(22, 192)));
    env.cpu_issue(trv_cpu_req::make_write(8'h23, ECAM_ADDR + (48'd5 << 15) + 48'h10, pattern(23, 4)));
    line = '{8'h5A, 8'h00, 8'h00, 8'h00};
    env.cpu_issue(trv_cpu_req::make_write(8'h24, ECAM_ADDR + (48'(other) << 15) + 48'h3C, line));
    env.model.shadow[other].int_line = 8'h5A;
    req = trv_cpu_req::make_write(8'h25, 48'(mem_window(other)) + 48'h4_0000, pattern(25, 128));
    req.burst = `TRV_AXI_BURST_FIXED;
    env.cpu_issue(req);
    env.cpu_issue(trv_cpu_req::make_write(8'h26, ECAM_ADDR + (48'hC0 << 20) + 48'h10, pattern(26, 4)));
    env.cpu_issue(trv_cpu_req::make_write(8'h27, ECAM_ADDR + (48'(sec_bus(other)) << 20) + (48'd2 << 15),
                                          pattern(27, 4)));

    // Decode miss parked behind a posted write of its ID
    env.cpu_issue(trv_cpu_req::make_write(8'h28, 48'(mem_window(other)) + 48'h5_0000, pattern(28, 256)));
    env.cpu_issue(trv_cpu_req::make_write(8'h28, 48'h7000_1000, pattern(29, 128)));
    env.drain(20000);
    env.cpu.w_lag = 0;

    // Port back in service
    env.dll[port].tx_hold = 0;
    ctn.release_port(port);
    ctn.port_traffic(port, 4, 7);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // One transmit stall of the port with writes in flight, up to CONTAINED
  task stall_and_contain(int port, int stall, bit long_writes);
    int target;
    int issued;
    int waited;
    longint took;
    longint start_cycle;
    trv_cpu_req writes[$];
    trv_cpu_req req;
    bit caught;
    bit saw_containing;

    // Transmit stall armed, the DLL stops taking beats
    env.reg_write(port_reg(port, REG_STALL_TIMEOUT), 32'(stall));
    env.reg_write(port_reg(port, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_TXSTALL));
    env.commit(4'(1 << port), took);
    env.reg_write(port_reg(port, REG_ERR_STATUS), 32'h1_FFFF);
    env.dll[port].tx_hold = 1;

    // Memory and configuration writes a few cycles apart until the W
    // channel stalls. With small memory writes two in three are
    // configuration writes, so the eight non-posted slots of the transmit
    // queue fill well inside the shortest stall timeout. With writes of 512
    // bytes the posted ring fills first. Each configuration write has its
    // own ID, so that its flush answer is not ordered behind those of the
    // writes before it.
    issued = 0;
    start_cycle = cycle;
    while (issued < STALL_WRITES && cycle - start_cycle < longint'(8 * STALL_MAX) &&
           env.dll[port].vif.link_disable !== 1'b1) begin
      bit w_stalled;
      w_stalled = env.cpu.w_queue.size() > 0 && cycle - env.cpu.w_taken_cycle >= longint'(STUCK_CYCLES);
      if (w_stalled || env.cpu.aw_queue.size() > 0) begin
        env.cycles(1);
        continue;
      end
      env.cycles(rand_range(1, 3));
      if (issued % 3 == 0 || (long_writes && issued % 3 == 1))
        req = trv_cpu_req::make_write(8'(1 + issued % 2), 48'(mem_window(port)) + 48'h2_0000 +
                                      48'(issued) * 48'h400, pattern(issued, long_writes ? 512 : 64));
      else
        req = trv_cpu_req::make_write(8'(CFG_WRITE_ID + issued - issued / 3 - 1), ECAM_ADDR +
                                      (48'(sec_bus(port)) << 20) + 48'(CFG_REGISTER), pattern(issued, 4));
      env.cpu_issue(req);
      writes.push_back(req);
      issued++;
    end

    // The case needs a write whose AW is in and whose W waits at the trigger
    caught = 0;
    foreach (env.cpu.w_queue[i]) begin
      if (env.cpu.w_queue[i].addr_cycle != 0 && !caught) begin
        caught = 1;
        $display("ob_cfgwr_b_after_w: %s id %02x at %h waits for its W beat at the trigger, %0d writes issued",
                 env.cpu.w_queue[i].note, env.cpu.w_queue[i].id, env.cpu.w_queue[i].addr, issued);
      end
    end
    tb_check(env.dll[port].vif.link_disable === 1'b1,
             $sformatf("port %0d took %0d writes with its transmit stream stalled and never tripped its stall trigger",
                       port, issued));
    tb_check(caught, $sformatf("port %0d held no accepted write waiting for its W beat at the stall trigger", port));

    // Configuration writes are answered OKAY, a memory write not yet
    // answered may take the error response
    foreach (writes[i]) begin
      if (writes[i].done || env.model.decode(writes[i].addr, target) != DEC_MEM) continue;
      env.sb.either_req.push_back(writes[i]);
      env.sb.either_resp.push_back(env.model.error_resp(port));
      env.sb.either_ones.push_back(0);
    end
    ctn.owe_error(port);
    ctn.wait_contained(port, 4000, saw_containing);
    ctn.check_contained_regs(port, 6'(1 << trv_tests_ctn::TRIG_TXSTALL),
                             32'(1 << trv_tests_ctn::EV_TX_STALL));

    // Writes behind the one that waited reach the block after the trigger
    // and are answered as it takes them
    waited = 0;
    while (waited < 2000) begin
      int open_writes;
      open_writes = 0;
      foreach (writes[i]) open_writes += !writes[i].done;
      if (open_writes == 0) break;
      env.cycles(8);
      waited += 8;
    end
    foreach (writes[i])
      tb_check(writes[i].done, $sformatf("write %0d (%s) toward port %0d never answered after the trigger", i,
                                         writes[i].note, port));
    figure($sformatf("ob_cfgwr_b_after_w.writes_taken_%0d", long_writes ? 512 : 64), real'(issued), "writes",
           "(before the stall trigger)");
    ctn.forget_port(port);
    env.drain(20000);
  endtask

  // ==========================================================================
  // ob_bus_overlap
  // ==========================================================================
  // Two ports are given every overlapping arrangement of their bus ranges,
  // the other two ports sit on buses far away. Every bus from one below the
  // union to one above it is read at device 0 and device 3 and written at
  // device 0. The reference model gives the lowest port the claim.
  task bus_overlap();
    longint took;

    env.bring_up(4'b1111);
    for (int row = 0; row < ARRANGEMENTS; row++) begin
      int low;
      int high;
      int first;
      int last;
      int index;
      low = PAIRS[row%4][0];
      high = PAIRS[row%4][1];
      $display("ob_bus_overlap: port %0d buses %02x to %02x, port %0d buses %02x to %02x", low, RANGES[row][0],
               RANGES[row][1], high, RANGES[row][2], RANGES[row][3]);
      for (int p = 0; p < PORTS; p++) begin
        bit [7:0] sec;
        bit [7:0] sub;
        sec = 8'(8'hF0 + 8'(2 * p));
        sub = sec;
        if (p == low) {sec, sub} = {RANGES[row][0], RANGES[row][1]};
        if (p == high) {sec, sub} = {RANGES[row][2], RANGES[row][3]};
        env.reg_write(port_reg(p, REG_BUS), {16'd0, sub, sec});
      end
      env.commit(4'b1111, took);

      first = int'((RANGES[row][0] < RANGES[row][2]) ? RANGES[row][0] : RANGES[row][2]);
      last = int'((RANGES[row][1] > RANGES[row][3]) ? RANGES[row][1] : RANGES[row][3]);
      first--;
      last++;
      index = 0;
      for (int bus = first; bus <= last; bus++) begin
        bit [47:0] bus_addr;
        bus_addr = ECAM_ADDR + (48'(bus) << 20);
        env.cpu_issue(trv_cpu_req::make_read(8'(index % 8), bus_addr + 48'h8, 4));
        env.cpu_issue(trv_cpu_req::make_read(8'(8 + index % 8), bus_addr + (48'd3 << 15) + 48'h8, 4));
        env.cpu_issue(trv_cpu_req::make_write(8'(16 + index % 4), bus_addr + 48'h3C, pattern(row + bus, 4)));
        index++;
      end
      env.drain(20000);
      if (error_count > 0) break;
    end
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // ob_read_tag_wait_hung_port
  // ==========================================================================
  // A drive with its link up stops answering after it has taken every tag of
  // its port, and one more read of that port waits for a tag. Reads of the
  // other ports and a root port header read owe nothing to the hung port and
  // are answered at their normal latency.
  task read_tag_wait_hung_port();
    int port;
    longint took;
    longint slowest;
    longint latency;
    int other;
    trv_cpu_req waiting;
    trv_cpu_req healthy[$];
    trv_ob_read timed_out[$];
    int waited;
    int done;

    port = rand_range(0, PORTS - 1);
    other = (port + 1) % PORTS;
    $display("ob_read_tag_wait_hung_port: the drive of port %0d stops answering", port);
    env.bring_up(4'b1111);
    env.reg_write(port_reg(port, REG_COMPLETION_TIMEOUT), 32'(HUNG_TIMEOUT));
    env.reg_write(port_reg(port, REG_TRIG_EN), 32'd0);
    env.commit(4'(1 << port), took);
    env.reg_write(port_reg(port, REG_ERR_STATUS), 32'h1_FFFF);
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.auto_respond[port] = 0;

    // Every tag of the hung port, then one read that waits for a tag
    for (int i = 0; i < 32; i++)
      env.cpu_issue(trv_cpu_req::make_read(8'(i), 48'(mem_window(port)) + 48'h6_0000 + 48'(i) * 48'h40, 4));
    waiting = trv_cpu_req::make_read(8'd40, 48'(mem_window(port)) + 48'h6_1000, 4);
    env.cpu_issue(waiting);

    // Reads that owe nothing to the hung port
    for (int j = 0; j < 4; j++) begin
      int target;
      target = (port + 1 + j % (PORTS - 1)) % PORTS;
      healthy.push_back(trv_cpu_req::make_read(8'(50 + j), 48'(mem_window(target)) + 48'h6_2000 +
                                               48'(j) * 48'h1000, 64));
    end
    healthy.push_back(trv_cpu_req::make_read(8'd60, ECAM_ADDR + (48'(other) << 15), 4));
    foreach (healthy[j]) env.cpu_issue(healthy[j]);

    // The first 32 reach the drive and time out
    ctn.wait_requests(port, 32);
    env.cycles(200);
    tb_check(env.sb.np_seen[port].size() == 32,
             $sformatf("port %0d sent %0d reads to its hung drive, expected one for each of its 32 tags", port,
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

    // Each timed-out read leaves the expectations when it is answered, so
    // its tag may serve the read that waited for it
    waited = 0;
    do begin
      env.cycles(8);
      waited += 8;
      done = 0;
      foreach (healthy[j]) done += healthy[j].done;
      for (int i = timed_out.size() - 1; i >= 0; i--) begin
        if (!timed_out[i].req.done) continue;
        check_timeout(port, timed_out[i].req);
        ctn.drop_read(port, timed_out[i]);
        timed_out.delete(i);
      end
      if (timed_out.size() == 0 && !env.sb.auto_respond[port]) begin
        env.sb.auto_respond[port] = 1;
        while (env.sb.np_seen[port].size() > 0) env.sb.respond(port, env.sb.np_seen[port].pop_front());
      end
    end while ((done < healthy.size() || timed_out.size() > 0) && waited < 4 * HUNG_TIMEOUT);
    tb_check(timed_out.size() == 0, $sformatf("%0d reads of the hung port never timed out", timed_out.size()));

    // Healthy reads at their normal latency
    slowest = 0;
    foreach (healthy[j]) begin
      latency = healthy[j].resp_cycle - healthy[j].issue_cycle;
      if (!healthy[j].done) latency = cycle - healthy[j].issue_cycle;
      if (latency > slowest) slowest = latency;
      tb_check(healthy[j].done && latency <= longint'(NORMAL_LATENCY),
               $sformatf("read id %02x (%s) answered %0d cycles after issue beside hung port %0d, at most %0d",
                         healthy[j].id, healthy[j].note, latency, port, NORMAL_LATENCY));
    end
    figure("ob_read_tag_wait_hung_port.healthy", real'(slowest), "cycles",
           $sformatf("(slowest read owing nothing to the hung port, at most %0d)", NORMAL_LATENCY));

    // The read that waited for a tag is sent once a tag is free again
    waited = 0;
    while (!waiting.done && waited < 4 * HUNG_TIMEOUT) begin
      env.cycles(8);
      waited += 8;
    end
    tb_check(waiting.done, $sformatf("read id 40 of port %0d never answered once its tags were free", port));
    env.reg_expect(port_reg(port, REG_LINK_STATUS), 32'h11, $sformatf("port %0d LINK_STATUS", port), 32'h31);
    env.reg_expect(port_reg(port, REG_ERR_STATUS), 32'(1 << trv_tests_ctn::EV_CPL_TIMEOUT),
                   $sformatf("port %0d ERR_STATUS CPL_TIMEOUT and CONTAIN", port),
                   32'(1 << trv_tests_ctn::EV_CPL_TIMEOUT) | 32'(1 << trv_tests_ctn::EV_CONTAIN));
    env.drain(20000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // A timeout falls between one and one and a quarter periods after the
  // read is queued, and the answer follows within a few cycles
  function void check_timeout(int port, trv_cpu_req req);
    longint latency;
    latency = req.resp_cycle - req.addr_cycle;
    tb_check(latency >= longint'(HUNG_TIMEOUT) && latency <= longint'(HUNG_TIMEOUT * 5 / 4 + 200),
             $sformatf("read id %02x of hung port %0d answered %0d cycles after its address, timeout %0d", req.id,
                       port, latency, HUNG_TIMEOUT));
  endfunction

  // ==========================================================================
  // ib_split_cpl_queue
  // ==========================================================================
  // The drive answers each of 32 reads of 512 bytes with eight completions of
  // 64 bytes and sends a DMA write of its own ahead of each answer. Every
  // completion waits for the B of the write before it, 1200 cycles after its
  // AW. s_rx_ready must not hold a completion except the one that opens an
  // epoch when the ring is full.
  task split_cpl_queue();
    int port;
    int groups;
    int waited;
    int answered;
    trv_cpu_req reads[$];

    port = rand_range(0, PORTS - 1);
    $display("ib_split_cpl_queue: port %0d takes %0d reads answered in 64-byte completions", port, SPLIT_READS);
    env.bring_up(4'b1111);
    foreach (env.mem[m]) begin
      env.mem[m].b_latency = SPLIT_B_LATENCY;
      env.mem[m].jitter = 0;
      env.mem[m].aw_ready_pct = 100;
      env.mem[m].w_ready_pct = 100;
      env.mem[m].b_valid_pct = 100;
    end
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    env.sb.auto_respond[port] = 0;
    env.sb.split_pct = 100;

    for (int i = 0; i < SPLIT_READS; i++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_read(8'(i), 48'(mem_window(port)) + 48'h8_0000 + 48'(i) * 48'h1000, 512);
      env.cpu_issue(req);
      reads.push_back(req);
    end

    watch_port = port;
    watch_on = 1;
    fork
      watch_rx_ready();
    join_none

    // Each answer goes to the DLL behind a write of the drive
    groups = 0;
    waited = 0;
    while (groups < SPLIT_READS && waited < 20000) begin
      trv_ob_read read;
      int first;
      if (env.sb.np_seen[port].size() == 0) begin
        env.cycles(1);
        waited++;
        continue;
      end
      read = env.sb.np_seen[port].pop_front();
      env.ib_send(port, trv_tlp::mem_write(DMA_BASE + (64'(port) << 24) + 64'hD0_0000 + 64'(groups) * 64'h40,
                                           pattern(groups + 40, 64), device_rid(port), env.tag(port)));
      split_writes.push_back(env.sb.wr_hist[port][$]);
      first = env.sb.resp_queue.size();
      env.sb.respond(port, read);
      tb_check(env.sb.resp_queue.size() - first == 8,
               $sformatf("read of %0d bytes answered in %0d completions, expected 8", read.sent.length_dws() * 4,
                         env.sb.resp_queue.size() - first));
      split_closing.push_back(env.sb.resp_queue[first]);
      while (env.sb.resp_queue.size() > first) begin
        env.sb.inject(port, env.sb.resp_queue[first]);
        env.sb.resp_queue.delete(first);
        env.sb.resp_due.delete(first);
      end
      groups++;
    end
    tb_check(groups == SPLIT_READS, $sformatf("port %0d sent %0d of %0d reads", port, groups, SPLIT_READS));

    waited = 0;
    do begin
      answered = 0;
      foreach (reads[i]) answered += reads[i].done;
      env.cycles(16);
      waited += 16;
    end while (answered < SPLIT_READS && waited < SPLIT_B_LATENCY + 20000);
    tb_check(answered == SPLIT_READS, $sformatf("port %0d answered %0d of %0d reads", port, answered, SPLIT_READS));
    watch_on = 0;
    figure("ib_split_cpl_queue.longest_hold", real'(longest_hold), "cycles",
           $sformatf("(s_rx_ready low against a completion, at most %0d)", HOLD_LIMIT));
    figure("ib_split_cpl_queue.full_ring_holds", real'(full_ring_holds), "cycles",
           "(completion opening an epoch while the ring is full)");

    foreach (env.mem[m]) begin
      env.mem[m].b_latency = 300;
      env.mem[m].jitter = 60;
    end
    env.drain(40000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // A completion may wait at s_rx only for the descriptor hand-off, or when
  // it opens an epoch while the ring holds RING_SLOTS - 1 closed epochs.
  task watch_rx_ready();
    while (watch_on) begin
      trv_tlp current;
      @(posedge env.clock_vif.clk);
      current = env.dll[watch_port].rx_current;
      if (env.dll[watch_port].vif.rx_valid !== 1'b1 || env.dll[watch_port].vif.rx_ready === 1'b1 ||
          current == null || !current.is_cpl()) begin
        hold_run = 0;
        continue;
      end
      if (opens_epoch(current) && ring_full()) begin
        hold_run = 0;
        full_ring_holds++;
        continue;
      end
      hold_run++;
      if (hold_run > longest_hold) longest_hold = hold_run;
      if (hold_run == HOLD_LIMIT + 1)
        tb_error($sformatf("port %0d holds s_rx_ready low %0d cycles against completion tag %02x with %0d closed epochs, the ring holds %0d",
                           watch_port, hold_run, current.tag, closed_epochs(), RING_SLOTS - 1));
    end
  endtask

  function bit opens_epoch(trv_tlp tlp);
    foreach (split_closing[i]) if (split_closing[i] == tlp) return 1;
    return 0;
  endfunction

  // Each closing completion ends the epoch of the write before it, and the
  // oldest epochs retire as their writes have their B. A B counts only
  // RETIRE_SLACK cycles after it is seen, so the ring is taken as full
  // for a little longer than it is.
  function int closed_epochs();
    int closed;
    int retired;
    closed = 0;
    foreach (split_closing[i]) if (split_closing[i].last_cycle != 0) closed++;
    retired = 0;
    foreach (split_writes[i]) begin
      if (split_writes[i].seen == null || split_writes[i].seen.b_cycle == 0 ||
          split_writes[i].seen.b_cycle + longint'(RETIRE_SLACK) > cycle)
        break;
      retired++;
    end
    return closed - retired;
  endfunction

  function bit ring_full();
    return closed_epochs() >= RING_SLOTS - 1;
  endfunction

  static function byte_queue_t pattern(int seed, int count);
    return trv_tests_ctn::pattern(seed, count);
  endfunction
endclass

// ============================================================================
// trv_tb_tests_out.svh : outbound request and completion tests
// ============================================================================

class trv_tests_out;
  trv_env env;

  function new(trv_env env_handle);
    env = env_handle;
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "cpl_timeout_race":          return 60000;
      "cpl_poison_split":          return 40000;
      "cpl_rcb_reassembly":        return 60000;
      "cpl_late_after_reuse":      return 60000;
      "bus_scan_empty_bay":        return 60000;
      "dr09_timeouts_trigger_off": return 40000;
      default:                     return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "cpl_timeout_race":          cpl_timeout_race();
      "cpl_poison_split":          cpl_poison_split();
      "cpl_rcb_reassembly":        cpl_rcb_reassembly();
      "cpl_late_after_reuse":      cpl_late_after_reuse();
      "bus_scan_empty_bay":        bus_scan_empty_bay();
      "dr09_timeouts_trigger_off": dr09_timeouts_trigger_off();
      default:                     handled = 0;
    endcase
  endtask

  // ==========================================================================
  // cpl_timeout_race
  // ==========================================================================
  task cpl_timeout_race();
    localparam int PERIOD = 160;
    int latency_bound;
    int slowest_answer;
    int first_offset;
    int last_offset;
    int step;
    int lost;
    int won;
    int latest_win;
    int earliest_loss;
    bit [31:0] value;

    env.bring_up(4'b0001);
    set_timeout(0, PERIOD, 5'd0);
    env.reg_write(port_reg(0, REG_CNT_UNEXP_CPL), 32'd0);
    env.sb.auto_respond[0] = 0;
    env.cpu.valid_pct = 100;

    // R is held off so that each answer can be classified before it is taken
    env.cpu.ready_pct = 0;
    env.cycles(4);

    // Reads left to time out bound the delay from the timeout to R
    latency_bound = 1 << 30;
    slowest_answer = 0;
    for (int n = 0; n < 4; n++) begin
      bit okay;
      int answer;
      race_read(n, 0, PERIOD, 0, okay, answer);
      tb_check(!okay, "read with no completion was answered OKAY");
      if (answer - PERIOD < latency_bound) latency_bound = answer - PERIOD;
      if (answer > slowest_answer) slowest_answer = answer;
    end
    figure("cpl_timeout_race.ar_to_timeout_answer", real'(slowest_answer), "cycles",
           $sformatf("(period %0d)", PERIOD));

    // Completion arrival swept from well before the timeout to past its answer
    first_offset = PERIOD - 24;
    last_offset = slowest_answer + 16;
    step = (last_offset - first_offset) / 100 + 1;
    lost = 0;
    won = 0;
    latest_win = -1;
    earliest_loss = 1 << 30;
    for (int offset = first_offset; offset <= last_offset; offset += step) begin
      bit okay;
      int arrival;
      race_read(offset, offset, PERIOD, latency_bound, okay, arrival);
      if (okay) begin
        won++;
        if (arrival > latest_win) latest_win = arrival;
      end else begin
        lost++;
        if (arrival < earliest_loss) earliest_loss = arrival;
      end
    end
    figure("cpl_timeout_race.completions_won", real'(won), "reads", "");
    figure("cpl_timeout_race.completions_lost", real'(lost), "reads", "");
    figure("cpl_timeout_race.latest_winning_arrival", real'(latest_win), "cycles after AR", "");
    figure("cpl_timeout_race.earliest_losing_arrival", real'(earliest_loss), "cycles after AR", "");
    tb_check(won > 0 && lost > 0, $sformatf("sweep gave %0d data and %0d error answers", won,
                                            lost));

    // Late completions are dropped and counted, the port keeps running
    env.cycles(50);
    env.reg_read(port_reg(0, REG_CNT_UNEXP_CPL), value);
    tb_check(value[15:0] == 16'(lost), $sformatf("CNT_UNEXP_CPL reads %0d, %0d completions lost",
                                                 value[15:0], lost));
    env.reg_read(port_reg(0, REG_ERR_STATUS), value);
    tb_check(value[11] && value[2], $sformatf("ERR_STATUS %05x lacks CPL_TIMEOUT or UNEXP_CPL",
                                              value));
    env.reg_expect(port_reg(0, REG_LINK_STATUS), 32'h11, "port 0 RUNNING after timeouts", 32'h31);
    env.cpu.ready_pct = 100;
    env.drain(5000);
  endtask

  // One 4-byte read whose completion reaches the port about offset cycles
  // after AR, or never when offset is 0. The arrival cycle (or the answer
  // cycle when nothing is sent) comes back relative to AR.
  task race_read(int index, int offset, int period, int latency_bound, output bit okay,
                 output int when);
    localparam bit [7:0] ID = 8'h01;
    trv_cpu_req req;
    trv_ob_read read;
    trv_tlp cpl;
    byte_queue_t bytes;
    bit [47:0] addr;
    bit [1:0] resp;
    bit [`TRV_DATA_W-1:0] rdata;
    longint answer_cycle;
    bit sent;
    int waited;

    okay = 0;
    when = 0;
    addr = 48'(mem_window(0)) + 48'(index) * 48'h40 + 48'h8;
    req = trv_cpu_req::make_read(ID, addr, 4);
    env.cpu_issue(req);
    wait_request(0, read);
    if (read == null) return;
    for (int i = 0; i < 4; i++) bytes.push_back(pattern_byte(index + 3, i));
    cpl = trv_tlp::completion(read.sent, device_rid(0), `TRV_CPL_SC, 4, addr[6:0], bytes);

    // Send the completion on time, whatever the answer does meanwhile
    sent = 0;
    waited = 0;
    while (!(env.cpu.vif.rvalid && env.cpu.vif.rid == ID) && waited < 4000) begin
      if (offset > 0 && !sent && cycle + 1 >= req.addr_cycle + longint'(offset)) begin
        env.ib_send(0, cpl);
        sent = 1;
      end
      env.cycles(1);
      waited++;
    end
    if (!(env.cpu.vif.rvalid && env.cpu.vif.rid == ID)) begin
      tb_error($sformatf("read at %h never answered", addr));
      return;
    end
    answer_cycle = cycle;
    resp = env.cpu.vif.rresp;
    rdata = env.cpu.vif.rdata;
    retire(0, read);
    if (offset > 0 && !sent) begin
      while (cycle + 1 < req.addr_cycle + longint'(offset)) env.cycles(1);
      env.ib_send(0, cpl);
      sent = 1;
    end
    if (sent) begin
      waited = 0;
      while (cpl.last_cycle == 0 && waited < 1000) begin
        env.cycles(1);
        waited++;
      end
    end

    // Classify the answer
    okay = resp == `TRV_AXI_RESP_OKAY;
    when = sent ? int'(cpl.last_cycle - req.addr_cycle) : int'(answer_cycle - req.addr_cycle);
    req.exp_known = 1;
    req.exp_resp = resp;
    if (okay) begin
      bit match;
      match = 1;
      for (int i = 0; i < 4; i++) begin
        req.exp_bytes[64'(addr)+64'(i)] = bytes[i];
        if (rdata[8*(int'(addr[5:0])+i)+:8] != bytes[i]) match = 0;
      end
      tb_check(sent && cpl.last_cycle != 0 && cpl.last_cycle < answer_cycle,
               $sformatf("read at %h answered OKAY before its completion arrived", addr));
      tb_check(match, $sformatf("read at %h answered OKAY with the wrong data", addr));
    end else begin
      tb_check(resp == `TRV_AXI_RESP_SLVERR,
               $sformatf("read at %h answered %0d, expected OKAY or SLVERR", addr, resp));
      tb_check(answer_cycle >= req.addr_cycle + longint'(period),
               $sformatf("read at %h timed out %0d cycles after AR", addr,
                         answer_cycle - req.addr_cycle));

      // The timeout fired no earlier than latency_bound cycles before the
      // answer, so a completion 8 cycles (the completion to R budget) ahead
      // of that point arrived before the timeout and must have won.
      if (sent)
        tb_check(cpl.last_cycle + 8 >= answer_cycle - longint'(latency_bound),
                 $sformatf("completion arrived %0d cycles after AR and lost to a timeout answered at %0d",
                           cpl.last_cycle - req.addr_cycle, answer_cycle - req.addr_cycle));
    end

    // Take the answer, then make sure no second one follows
    env.cpu.ready_pct = 100;
    waited = 0;
    while (!req.done && waited < 100) begin
      env.cycles(1);
      waited++;
    end
    env.cpu.ready_pct = 0;
    tb_check(req.done, $sformatf("read at %h answer never taken", addr));
    env.cycles(12);
    tb_check(!env.cpu.vif.rvalid, $sformatf("second answer after the read at %h", addr));
  endtask

  // ==========================================================================
  // cpl_poison_split
  // ==========================================================================
  task cpl_poison_split();
    bit [31:0] value;
    int poisoned[4];
    longint took;

    // Port 0 answers errors with SLVERR, port 1 with all-ones and OKAY
    env.bring_up(4'b0011);
    env.reg_write(port_reg(1, REG_PORT_CTRL), env.model.shadow[1].port_ctrl() | 32'h100);
    env.commit(4'b0010, took);
    for (int p = 0; p < 2; p++) begin
      env.sb.auto_respond[p] = 0;
      env.reg_write(port_reg(p, REG_CNT_UNEXP_CPL), 32'd0);
    end

    // 512-byte reads in 64-byte completions, one of them poisoned
    poisoned = '{0, 3, 7, 5};
    for (int p = 0; p < 2; p++) begin
      foreach (poisoned[k]) begin
        bit [47:0] addr;
        int rcb;
        addr = 48'(mem_window(p)) + 48'(k) * 48'h1000;
        rcb = (k == 3) ? 128 : 64;
        if (k == 3) addr += 48'h44;
        poisoned_read(p, addr, (k == 3) ? 508 : 512, rcb, poisoned[k] % ((k == 3) ? 4 : 8));
      end
    end

    // A clean read afterwards finds its tag and pool lines free
    for (int p = 0; p < 2; p++) begin
      trv_cpu_req req;
      trv_ob_read read;
      trv_tlp cpls[$];
      req = trv_cpu_req::make_read(8'h09, 48'(mem_window(p)) + 48'h8000, 512);
      env.cpu_issue(req);
      wait_request(p, read);
      if (read == null) continue;
      split_completions(p, read, 64, 1, cpls);
      foreach (cpls[i]) env.sb.inject(p, cpls[i]);
      wait_done(req, 3000);
    end
    env.drain(5000);

    // Logs
    for (int p = 0; p < 2; p++) begin
      env.reg_read(port_reg(p, REG_ERR_STATUS), value);
      tb_check(value[3], $sformatf("port %0d ERR_STATUS %05x without POISONED", p, value));
      tb_check(!value[0] && !value[2] && !value[11] && !value[15],
               $sformatf("port %0d ERR_STATUS %05x logs more than the poisoned data", p, value));
      env.reg_expect(port_reg(p, REG_CNT_UNEXP_CPL), 32'd0,
                     $sformatf("port %0d completions after the poisoned one", p));
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h11, $sformatf("port %0d RUNNING", p),
                     32'h31);
    end
  endtask

  task poisoned_read(int port, bit [47:0] addr, int size, int rcb, int bad);
    trv_cpu_req req;
    trv_ob_read read;
    trv_tlp cpls[$];

    req = trv_cpu_req::make_read(8'(8'h10 + port), addr, size);
    env.cpu_issue(req);
    wait_request(port, read);
    if (read == null) return;
    split_completions(port, read, rcb, 1, cpls);
    tb_check(cpls.size() > bad, $sformatf("read at %h gave %0d completions", addr, cpls.size()));
    if (cpls.size() <= bad) return;
    cpls[bad].ep = 1;
    expect_error(req, port);

    // Hold the last completion back so that an early answer shows
    for (int i = 0; i < cpls.size() - 1; i++) env.sb.inject(port, cpls[i]);
    env.cycles(60);
    tb_check(!req.done, $sformatf("poisoned read at %h answered before its last completion",
                                  addr));
    env.sb.inject(port, cpls[$]);
    wait_done(req, 2000);
    env.cycles(20);
  endtask

  // ==========================================================================
  // cpl_rcb_reassembly
  // ==========================================================================
  task cpl_rcb_reassembly();
    int mps[PORTS];
    bit rcb[PORTS];
    int offsets[5];
    int sizes[5];
    int page;

    mps = '{1, 2, 1, 1};
    rcb = '{0, 1, 0, 0};
    env.bring_up(4'b0011, mps, rcb);
    env.reg_write(port_reg(0, REG_CNT_UNEXP_CPL), 32'd0);
    env.reg_write(port_reg(1, REG_CNT_UNEXP_CPL), 32'd0);
    env.sb.auto_respond[0] = 0;
    env.sb.auto_respond[1] = 0;

    // Aligned and unaligned spans, each at most 512 bytes
    offsets = '{'h000, 'h013, 'h044, 'h07C, 'h0C0};
    sizes = '{512, 493, 508, 132, 320};

    // One read at a time, completions one boundary or several long
    page = 0;
    for (int p = 0; p < 2; p++) begin
      for (int boundary = 64; boundary <= 128; boundary += 64) begin
        for (int several = 0; several < 2; several++) begin
          foreach (offsets[i]) begin
            trv_cpu_req req;
            trv_ob_read read;
            trv_tlp cpls[$];
            bit [47:0] addr;
            addr = 48'(p[0] ? pref_window(p) : mem_window(p)) + 48'(page) * 48'h1000 +
                48'(offsets[i]);
            page++;
            req = trv_cpu_req::make_read(8'(8'h20 + i), addr, sizes[i]);
            env.cpu_issue(req);
            wait_request(p, read);
            if (read == null) continue;
            split_completions(p, read, boundary, several == 0, cpls);
            foreach (cpls[k]) env.sb.inject(p, cpls[k]);
            wait_done(req, 3000);
          end
        end
      end
    end
    env.drain(5000);

    // Several reads in flight with their completions interleaved
    for (int p = 0; p < 2; p++) begin
      trv_ob_read reads[$];
      trv_tlp lists[$][$];
      trv_cpu_req reqs[$];
      int remaining;
      foreach (offsets[i]) begin
        trv_cpu_req req;
        bit [47:0] addr;
        addr = 48'(mem_window(p)) + 48'h10_0000 + 48'(i) * 48'h1000 + 48'(offsets[i]);
        req = trv_cpu_req::make_read(8'(8'h30 + i), addr, sizes[i]);
        env.cpu_issue(req);
        reqs.push_back(req);
      end
      foreach (offsets[i]) begin
        trv_ob_read read;
        trv_tlp cpls[$];
        wait_request(p, read);
        if (read == null) break;
        split_completions(p, read, (i % 2 == 0) ? 64 : 128, 0, cpls);
        reads.push_back(read);
        lists.push_back(cpls);
      end
      do begin
        remaining = 0;
        foreach (lists[r]) begin
          if (lists[r].size() > 0) begin
            env.sb.inject(p, lists[r].pop_front());
            remaining += lists[r].size();
          end
        end
      end while (remaining > 0);
      foreach (reqs[i]) wait_done(reqs[i], 4000);
    end
    env.drain(5000);
    for (int p = 0; p < 2; p++) begin
      env.reg_expect(port_reg(p, REG_CNT_UNEXP_CPL), 32'd0,
                     $sformatf("port %0d unexpected completions", p));
      env.reg_expect(port_reg(p, REG_ERR_STATUS), 32'd0, $sformatf("port %0d ERR_STATUS", p));
    end
  endtask

  // ==========================================================================
  // cpl_late_after_reuse
  // ==========================================================================
  task cpl_late_after_reuse();
    localparam int PERIOD = 300;
    trv_cpu_req first;
    trv_cpu_req second;
    trv_ob_read first_read;
    trv_ob_read second_read;
    trv_tlp late;
    byte_queue_t bytes;
    bit [31:0] value;
    longint reuse_floor;
    int late_count;

    env.bring_up(4'b0001);
    set_timeout(0, PERIOD, 5'd0);
    env.reg_write(port_reg(0, REG_CNT_UNEXP_CPL), 32'd0);
    env.sb.auto_respond[0] = 0;
    env.sb.resp_delay_min = 5;
    env.sb.resp_delay_max = 20;

    // First read times out
    first = trv_cpu_req::make_read(8'h02, 48'(mem_window(0)) + 48'h100, 4);
    env.cpu_issue(first);
    expect_error(first, 0);
    wait_request(0, first_read);
    if (first_read == null) return;
    wait_done(first, PERIOD + 2000);
    retire(0, first_read);
    tb_check(first.first_resp_cycle >= first.addr_cycle + longint'(PERIOD),
             $sformatf("timeout answered %0d cycles after AR, period %0d",
                       first.first_resp_cycle - first.addr_cycle, PERIOD));

    // The timer started no earlier than AR, so the tag stays out of use for
    // two periods from there.
    reuse_floor = first.addr_cycle + longint'(2 * PERIOD);

    // Reads answered at once until one takes the timed-out tag index
    for (int n = 0; n < 120 && second_read == null; n++) begin
      trv_cpu_req req;
      trv_ob_read read;
      req = trv_cpu_req::make_read(8'h03, 48'(mem_window(0)) + 48'h1000 + 48'(n) * 48'h40, 4);
      env.cpu_issue(req);
      wait_request(0, read);
      if (read == null) return;
      if (read.sent.tag[4:0] == first_read.sent.tag[4:0]) begin
        tb_check(read.sent.present_cycle >= reuse_floor,
                 $sformatf("tag %02x reused %0d cycles after the first AR, period %0d",
                           read.sent.tag, read.sent.present_cycle - first.addr_cycle, PERIOD));
        tb_check(read.sent.tag[7:5] != first_read.sent.tag[7:5],
                 $sformatf("tag %02x reused with the same generation", read.sent.tag));
        second = req;
        second_read = read;
      end else begin
        env.sb.respond(0, read);
        wait_done(req, 1000);
        env.cycles(rand_range(0, 20));
      end
    end
    if (second_read == null) begin
      tb_error($sformatf("timed-out tag index %0d never reused", first_read.sent.tag[4:0]));
      return;
    end

    // Late completion of the first read, carrying its old tag
    for (int i = 0; i < 4; i++) bytes.push_back(8'(8'hA0 + i));
    late = trv_tlp::completion(first_read.sent, device_rid(0), `TRV_CPL_SC, 4, 7'h00, bytes);
    env.ib_send(0, late);
    env.cycles(80);
    tb_check(late.last_cycle != 0, "late completion never taken by the port");
    tb_check(!second.done, "second read answered by the late completion of the first");
    late_count = 1;

    // The second read still completes with its own data
    env.sb.respond(0, second_read);
    wait_done(second, 2000);

    // A late completion inside the further period is dropped as well
    first = trv_cpu_req::make_read(8'h04, 48'(mem_window(0)) + 48'h2000, 4);
    env.cpu_issue(first);
    expect_error(first, 0);
    wait_request(0, first_read);
    if (first_read != null) begin
      wait_done(first, PERIOD + 2000);
      retire(0, first_read);
      late = trv_tlp::completion(first_read.sent, device_rid(0), `TRV_CPL_SC, 4, 7'h00, bytes);
      env.ib_send(0, late);
      late_count++;
    end
    env.drain(5000);

    // Logs
    env.reg_read(port_reg(0, REG_CNT_UNEXP_CPL), value);
    tb_check(value[15:0] == 16'(late_count),
             $sformatf("CNT_UNEXP_CPL reads %0d, %0d late completions sent", value[15:0],
                       late_count));
    env.reg_read(port_reg(0, REG_ERR_STATUS), value);
    tb_check(value[2] && value[11], $sformatf("ERR_STATUS %05x lacks UNEXP_CPL or CPL_TIMEOUT",
                                              value));
  endtask

  // ==========================================================================
  // bus_scan_empty_bay
  // ==========================================================================
  task bus_scan_empty_bay();
    localparam int EMPTY = 3;
    trv_cpu_req scan[$];
    longint took;
    longint slowest;

    // Port 3 is programmed and committed with its link disabled
    env.bring_up(4'b0111);
    env.configure_port(EMPTY);
    env.commit(4'b1000, took);
    env.reg_expect(port_reg(EMPTY, REG_LINK_STATUS), 32'h00, "empty bay LINK_STATUS", 32'h31);

    // Bus 0 and every secondary bus, all under one ID to keep answers in order
    for (int dev = 0; dev < 32; dev++)
      scan.push_back(trv_cpu_req::make_read(8'h40, ECAM_ADDR + (48'(dev) << 15), 4));
    for (int p = 0; p < PORTS; p++) begin
      for (int dev = 0; dev < 2; dev++)
        scan.push_back(trv_cpu_req::make_read(8'h40, ECAM_ADDR + (48'(sec_bus(p)) << 20) +
                                              (48'(dev) << 15), 4));
      scan.push_back(trv_cpu_req::make_read(8'h40, ECAM_ADDR + (48'(sec_bus(p) + 1) << 20) +
                                            48'h8, 4));
    end
    foreach (scan[i]) env.cpu_issue(scan[i]);
    env.drain(20000);
    foreach (scan[i]) tb_check(scan[i].done, $sformatf("scan read at %h never answered",
                                                       scan[i].addr));

    // Absent functions one at a time, answered locally
    slowest = 0;
    for (int dev = PORTS; dev < 32; dev += 3) absent_read(ECAM_ADDR + (48'(dev) << 15) + 48'h4,
                                                           slowest);
    for (int p = 0; p < PORTS; p++) begin
      absent_read(ECAM_ADDR + (48'(sec_bus(p)) << 20) + (48'd1 << 15), slowest);
      absent_read(ECAM_ADDR + (48'(sec_bus(p)) << 20) + (48'd7 << 15) + (48'd2 << 12), slowest);
    end
    absent_read(ECAM_ADDR + (48'(sec_bus(EMPTY)) << 20), slowest);
    absent_read(ECAM_ADDR + (48'(sec_bus(EMPTY) + 2) << 20), slowest);
    absent_read(ECAM_ADDR + (48'h08 << 20), slowest);
    figure("bus_scan_empty_bay.local_answer_max", real'(slowest), "cycles", "(AR to R)");

    // Writes to absent functions and to the empty bay
    env.cpu_issue(trv_cpu_req::make_write(8'h41, ECAM_ADDR + (48'd9 << 15) + 48'h10,
                                          bytes_of(1, 4)));
    env.cpu_issue(trv_cpu_req::make_write(8'h41, ECAM_ADDR + (48'(sec_bus(1)) << 20) +
                                          (48'd1 << 15) + 48'h10, bytes_of(2, 4)));
    env.cpu_issue(trv_cpu_req::make_write(8'h41, ECAM_ADDR + (48'(sec_bus(EMPTY)) << 20) + 48'h10,
                                          bytes_of(3, 4)));
    env.drain(5000);

    // Nothing reached the empty bay
    tb_check(env.dll[EMPTY].tx_beats_total == 0,
             $sformatf("empty bay transmitted %0d beats", env.dll[EMPTY].tx_beats_total));
    for (int p = 0; p < EMPTY; p++) env.check_credits(p);
  endtask

  task absent_read(bit [47:0] addr, inout longint slowest);
    trv_cpu_req req;
    req = trv_cpu_req::make_read(8'h42, addr, 4);
    env.cpu_issue(req);
    wait_done(req, 500);
    if (!req.done) return;
    tb_check(req.exp_all_ones, $sformatf("%h is not an absent function in the model", addr));
    if (req.first_resp_cycle - req.addr_cycle > slowest)
      slowest = req.first_resp_cycle - req.addr_cycle;
  endtask

  // ==========================================================================
  // dr09_timeouts_trigger_off
  // ==========================================================================
  task dr09_timeouts_trigger_off();
    localparam int PERIOD = 120;
    localparam int TIMEOUTS = 40;
    trv_cpu_req reqs[$];
    trv_ob_read reads[$];
    trv_cpu_req req;
    trv_ob_read read;
    bit [31:0] value;
    int answered;
    int waited;

    env.bring_up(4'b0001);
    set_timeout(0, PERIOD, 5'b01011);
    env.sb.auto_respond[0] = 0;
    env.sb.resp_delay_min = 5;
    env.sb.resp_delay_max = 20;

    // More reads than tags, none of them answered by the device
    for (int n = 0; n < TIMEOUTS; n++) begin
      req = trv_cpu_req::make_read(8'(n % 8), 48'(mem_window(0)) + 48'(n) * 48'h40, 4);
      env.cpu_issue(req);
      expect_error(req, 0);
      reqs.push_back(req);
    end

    // Each tag leaves the scoreboard once its read is answered, so that a
    // legal reuse after the further period is not taken for a double use.
    answered = 0;
    waited = 0;
    while (answered < TIMEOUTS && waited < 20000) begin
      env.cycles(1);
      waited++;
      while (env.sb.np_seen[0].size() > 0) reads.push_back(env.sb.np_seen[0].pop_front());
      answered = 0;
      foreach (reads[i]) begin
        if (reads[i].req.done) begin
          retire(0, reads[i]);
          answered++;
        end
      end
    end
    tb_check(reads.size() == TIMEOUTS, $sformatf("%0d of %0d reads reached the link",
                                                 reads.size(), TIMEOUTS));
    tb_check(answered == TIMEOUTS, $sformatf("%0d of %0d timed-out reads answered", answered,
                                             TIMEOUTS));

    // The port still has tags for a read that the device answers
    req = trv_cpu_req::make_read(8'h0A, 48'(mem_window(0)) + 48'h4000, 64);
    env.cpu_issue(req);
    wait_request(0, read);
    if (read != null) begin
      env.sb.respond(0, read);
      wait_done(req, PERIOD + 1000);
      tb_check(req.done && req.resp == `TRV_AXI_RESP_OKAY,
               "read after 40 timeouts did not complete OKAY");
    end
    env.drain(5000);

    // Logged, never contained
    env.reg_read(port_reg(0, REG_ERR_STATUS), value);
    tb_check(value[11] && !value[16], $sformatf("ERR_STATUS %05x, expected CPL_TIMEOUT only",
                                                value));
    env.reg_expect(port_reg(0, REG_LINK_STATUS), 32'h11, "port 0 RUNNING with CTO disabled",
                   32'h31);
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task set_timeout(int port, int period, bit [4:0] triggers);
    bit [PORTS-1:0] mask;
    longint took;
    mask = '0;
    mask[port] = 1'b1;
    env.reg_write(port_reg(port, REG_COMPLETION_TIMEOUT), 32'(period));
    env.reg_write(port_reg(port, REG_TRIG_EN), 32'(triggers));
    env.commit(mask, took);
  endtask

  task wait_request(int port, output trv_ob_read read, input int limit = 2000);
    int waited;
    read = null;
    waited = 0;
    while (env.sb.np_seen[port].size() == 0 && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    if (env.sb.np_seen[port].size() == 0) begin
      tb_error($sformatf("port %0d sent no request within %0d cycles", port, limit));
      return;
    end
    read = env.sb.np_seen[port].pop_front();
  endtask

  task wait_done(trv_cpu_req req, int limit);
    int waited;
    waited = 0;
    while (!req.done && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    tb_check(req.done, $sformatf("s_axi %s at %h not answered within %0d cycles", req.kind(),
                                 req.addr, limit));
  endtask

  // The read was answered without its completions, so its tag no longer
  // waits in the scoreboard.
  function void retire(int port, trv_ob_read read);
    if (read.sent != null && env.sb.obr_tag[port][read.sent.tag[4:0]] == read)
      env.sb.obr_tag[port][read.sent.tag[4:0]] = null;
    foreach (env.sb.obr_wait[port][i]) begin
      if (env.sb.obr_wait[port][i] == read) begin
        env.sb.obr_wait[port].delete(i);
        break;
      end
    end
  endfunction

  function void expect_error(trv_cpu_req req, int port);
    req.exp_known = 1;
    req.exp_resp = env.model.error_resp(port);
    req.exp_all_ones = env.model.active[port].err_mode;
    req.exp_bytes.delete();
  endfunction

  function byte_queue_t bytes_of(int seed, int count);
    byte_queue_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(pattern_byte(seed, i));
    return bytes;
  endfunction

  // Completions of an MRd split on boundaries of the given size, one
  // boundary each or a random run of them up to the port's payload size
  function void split_completions(int port, trv_ob_read read, int boundary, bit single,
                                  output trv_tlp cpls[$]);
    trv_tlp request;
    bit [63:0] dw_addr;
    bit [63:0] stop_dw;
    int remaining;
    int first;
    int mps;

    cpls.delete();
    request = read.sent;
    mps = env.model.active[port].mps_bytes();
    remaining = request.enabled_bytes();
    first = request.first_offset();
    dw_addr = request.addr;
    stop_dw = request.addr + 64'(request.length_dws() * 4);
    for (bit [63:0] a = request.addr + 64'(first); a < request.addr + 64'(first + remaining); a++)
      read.req.exp_bytes[a] = env.sb.device_byte(port, a);

    while (dw_addr < stop_dw) begin
      bit [63:0] next;
      byte_queue_t bytes;
      int count;
      int runs;
      runs = single ? 1 : rand_range(1, mps / boundary);
      next = (dw_addr / 64'(boundary) + 64'(runs)) * 64'(boundary);
      if (next - dw_addr > 64'(mps)) next = (dw_addr / 64'(boundary) + 1) * 64'(boundary);
      if (next > stop_dw) next = stop_dw;
      for (bit [63:0] a = dw_addr; a < next; a++) bytes.push_back(env.sb.device_byte(port, a));
      cpls.push_back(trv_tlp::completion(request, device_rid(port), `TRV_CPL_SC, remaining,
                                         7'(dw_addr[6:0] + 64'(first)), bytes));
      count = int'(next - dw_addr) - first;
      if (next == stop_dw) count = remaining;
      remaining -= count;
      first = 0;
      dw_addr = next;
    end
    read.cpl_count = cpls.size();
    read.req.exp_resp = `TRV_AXI_RESP_OKAY;
    read.req.exp_known = 1;
  endfunction
endclass

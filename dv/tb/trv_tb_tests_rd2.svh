// ============================================================================
// trv_tb_tests_rd2.svh : reads of a contained port
// ============================================================================

class trv_tests_rd2 extends trv_tests_rd;
  // Contained port and its trigger
  localparam int  PORT         = 2;
  localparam int  STOP_CYCLE   = 3;
  localparam int  LATE_READS   = 5;
  localparam int  DEEP_QUEUE   = 32;

  // ARREADY stays low this many cycles past cycle 3 in the held cases
  localparam int  HOLD_CYCLES  = 8;

  // Rate windows either side of the trigger, and the latency of the fills
  localparam int  SPAN         = 2000;
  localparam int  FILL_LATENCY = 1500;

  // Test variants
  localparam int  DEEP         = 0;
  localparam int  AR_HELD      = 1;
  localparam int  SPLIT_READ   = 2;

  // First presentation of each AR by {ARUSER, ARADDR}, and ARs taken
  longint    first_present[MASTERS][bit [79:0]];
  bit [79:0] taken_key[MASTERS][$];
  longint    taken_cycle[MASTERS][$];
  bit        ar_monitor_started;

  function new(trv_env env_handle);
    super.new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "rd_contain_deep_queue":  return 300000;
      "r10_contain_ar_held":    return 300000;
      "r11_contain_split_read": return 300000;
      default:                  return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "rd_contain_deep_queue":  contain_reads(name, DEEP);
      "r10_contain_ar_held":    contain_reads(name, AR_HELD);
      "r11_contain_split_read": contain_reads(name, SPLIT_READ);
      default:                  handled = 0;
    endcase
  endtask

  // ==========================================================================
  // rd_contain_deep_queue, r10_contain_ar_held, r11_contain_split_read
  // ==========================================================================
  // Every port streams 512-byte reads at the read target on both masters
  // when port 2 is contained. In the deep queue case the trigger comes
  // mid-stream. In the held case one of its reads waits for ARREADY on
  // m_axi0 while the trigger fires and the other ports queue behind it. In
  // the split case its 2 KB read has two ARs taken and the third waiting.
  task contain_reads(string name, int kind);
    int mps[PORTS];
    int reads_base[PORTS];
    int sent_base;
    real rate[PORTS];
    longint history[PORTS][$];
    longint history_start;
    longint trigger;
    longint window_end;
    longint took;
    bit [63:0] held_addr;
    bit [63:0] long_addr;
    trv_tlp cause;
    bit saw_containing;
    int trigger_kind;
    int event_kind;
    int waited;

    mps = '{2, 2, 2, 2};
    trigger_kind = (kind == AR_HELD) ? trv_tests_ctn::TRIG_MALFORMED : trv_tests_ctn::TRIG_FATAL;
    event_kind = (kind == AR_HELD) ? trv_tests_ctn::EV_MALFORMED : trv_tests_ctn::EV_ERR_FATAL;
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(PORT, REG_TRIG_EN), 32'(1 << trigger_kind));
    env.commit(4'(1 << PORT), took);
    env.reg_write(port_reg(PORT, REG_ERR_STATUS), 32'h1_FFFF);
    start_monitor();
    start_ar_monitor();
    memory_timing(400, 0);
    foreach (env.mem[m]) env.mem[m].unique_arid = 1;
    env.dll[PORT].tx_across_down = 1;

    // Streams, with the 2 KB read of the split case inside port 2's own
    sent_base = env.dll[PORT].rx_sent.size();
    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    for (int p = 0; p < PORTS; p++) if (p != PORT) queue_reads(p, 480, 64'h50_0000, 0, SPLIT);
    long_addr = DMA_BASE + (64'(PORT) << 24) + 64'h70_0800;
    if (kind == SPLIT_READ) begin
      queue_reads(PORT, 230, 64'h50_0000, 0, SPLIT);
      env.ib_send(PORT, trv_tlp::mem_read(long_addr, 2048, device_rid(PORT), env.tag(PORT)));
      pace_master(0, long_addr, 2048, 2);
      queue_reads(PORT, 370, 64'h58_0000, 0, SPLIT);
    end else queue_reads(PORT, 600, 64'h50_0000, 0, SPLIT);

    // Ramp and the window before the trigger
    waited = 0;
    while (!reads_answered(reads_base, FIRST) && waited < 20000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(reads_answered(reads_base, FIRST), $sformatf("%s: the streams never ramped up", name));
    history_start = cycle;
    while (cycle - history_start < SPAN) sample_history(history);

    // The case at the trigger
    held_addr = 0;
    if (kind == DEEP) begin
      waited = 0;
      while (queued_reads(sent_base, cycle) < DEEP_QUEUE && waited < 2000) begin
        sample_history(history);
        waited++;
      end
    end else if (kind == AR_HELD) begin
      held_addr = next_read(PORT, sent_base, 0, 2);
      tb_check(held_addr != 0, $sformatf("%s: port %0d has no queued read of m_axi0", name, PORT));
      pace_master(0, held_addr, 512, 0);
      waited = 0;
      while (!presented(0, held_addr, 0) && waited < 4000) begin
        sample_history(history);
        waited++;
      end
      tb_check(presented(0, held_addr, 0), $sformatf("%s: the read at %h never presented its AR", name,
                                                      held_addr));
    end else if (kind == SPLIT_READ) begin
      waited = 0;
      while (!(presented(0, long_addr, 2048) && taken_inside(0, long_addr, 2048) == 2) && waited < 20000) begin
        sample_history(history);
        waited++;
      end
      tb_check(taken_inside(0, long_addr, 2048) == 2 && presented(0, long_addr, 2048),
               $sformatf("%s: %0d ARs of the 2 KB read taken and none waiting", name,
                         taken_inside(0, long_addr, 2048)));
    end

    // Trigger, cycle 0 is its eop beat taken
    if (kind == AR_HELD)
      cause = trv_tlp::mem_write(DMA_BASE + (64'(PORT) << 24) + 64'h7F_0FE0, trv_tests_ctn::pattern(5, 64),
                                 device_rid(PORT), env.tag(PORT));
    else cause = trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(PORT));
    cause.port = PORT;
    env.sb.expect_inbound(PORT, cause);
    env.dll[PORT].rx_queue.push_front(cause);
    waited = 0;
    while (cause.last_cycle == 0 && waited < 1000) begin
      sample_history(history);
      waited++;
    end
    tb_check(cause.last_cycle != 0, $sformatf("%s: the trigger TLP never left the DLL model", name));
    if (cause.last_cycle == 0) return;
    trigger = cause.last_cycle;
    check_deep_queue(name, kind, sent_base, trigger);
    env.sb.contain_port(PORT, trigger, trigger);
    ctn.owe_error(PORT);

    // ARREADY back once cycle 3 has passed
    while (cycle <= trigger + STOP_CYCLE + HOLD_CYCLES) sample_history(history);
    foreach (env.mem[m]) env.mem[m].pace_ar = 0;
    while (cycle < trigger + SPAN + 1) sample_history(history);

    // The other ports over equal windows either side of the trigger
    for (int p = 0; p < PORTS; p++) begin
      int index;
      real rate_before;
      real rate_after;
      if (p == PORT) continue;
      index = int'(trigger - history_start) - 1;
      rate_before = 100.0 * BEAT_CYCLES * real'(history[p][index] - history[p][index-SPAN]) / real'(SPAN);
      rate_after = 100.0 * BEAT_CYCLES * real'(history[p][index+SPAN] - history[p][index]) / real'(SPAN);
      figure($sformatf("%s.p%0d_before", name, p), rate_before, "percent", "(target at least 90)");
      figure($sformatf("%s.p%0d_after", name, p), rate_after, "percent", "(target at least 90)");
      figure($sformatf("%s.p%0d_loss", name, p), 100.0 * (1.0 - rate_after / rate_before), "percent", "(target below 5)");
      tb_check(rate_before >= TARGET && rate_after >= TARGET && rate_after > 0.95 * rate_before,
               $sformatf("port %0d read rate %0.1f %% before and %0.1f %% after port %0d was contained", p,
                         rate_before, rate_after, PORT));
    end
    mix.report(name);

    // Reads of the contained port at m_axi
    ctn.wait_contained(PORT, 4000, saw_containing);
    ctn.check_contained_regs(PORT, 6'(1 << trigger_kind), 32'(1 << event_kind));
    check_late_reads(name, sent_base, trigger);
    if (kind == AR_HELD) check_held(name, held_addr, trigger);
    if (kind == SPLIT_READ) check_split(name, long_addr, trigger);
    foreach (env.mem[m]) begin
      figure($sformatf("%s.ar_hold_faults_m%0d", name, m), real'(env.mem[m].ar_hold_faults), "ARs",
             "(ARVALID dropped or payload changed before ARREADY, target 0)");
      figure($sformatf("%s.arid_reuse_m%0d", name, m), real'(env.mem[m].arid_reuse_faults), "ARs",
             "(ARID presented while outstanding, target 0)");
    end
    ctn.forget_port(PORT);
    foreach (tag_master[PORT][t]) begin
      tag_master[PORT][t].delete();
      tag_lines[PORT][t].delete();
    end
    env.drain(100000);
    for (int p = 0; p < PORTS; p++) if (p != PORT) env.check_credits(p);

    // Release, then what section 7 lets the port and the masters hold
    ctn.restore_link(PORT);
    ctn.release_port(PORT);
    env.dll[PORT].tx_across_down = 0;
    port_capacity(name, 0);
    port_capacity(name, 1);
    fill_name = name;
    for (int m = 0; m < MASTERS; m++) fill_master(m, 0, 20, MASTER_READS);

    // Every port at the read target again
    mix = new(env);
    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    for (int p = 0; p < PORTS; p++) queue_reads(p, 300, 64'hE0_0000, 0, SPLIT);
    measure({name, ".released"}, 4'b1111, reads_base, 80000, rate, window_end);
    report_rates({name, ".released"}, 4'b1111, mps, 0, rate, "(after the release, target at least 90)");
    env.drain(60000);
    report_shares(name, PORT);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
    check_ar_rules(name);
  endtask

  // The AR checks of the memory model refuse a dropped or changed AR and a
  // busy ARID, shown on made-up pins once the masters are idle
  function void check_ar_rules(string name);
    trv_axi_addr_t held;
    trv_axi_addr_t moved;
    trv_mem_read fake;
    held.id = 6'h11;
    held.addr = DMA_BASE + 64'h1000;
    held.len = 8'd7;
    held.size = 3'd6;
    held.burst = `TRV_AXI_BURST_INCR;
    held.cache = 4'b0011;
    held.prot = 3'b000;
    held.user = device_rid(PORT);
    tb_check(trv_axi_mem::hold_problem(1, held, 1, held) == "", $sformatf("%s: a held AR is refused", name));
    tb_check(trv_axi_mem::hold_problem(1, held, 0, held) != "", $sformatf("%s: a dropped ARVALID is taken", name));
    moved = held;
    moved.addr = held.addr + 64'h40;
    tb_check(trv_axi_mem::hold_problem(1, held, 1, moved) != "", $sformatf("%s: a changed ARADDR is taken", name));
    moved = held;
    moved.id = 6'h12;
    tb_check(trv_axi_mem::hold_problem(1, held, 1, moved) != "", $sformatf("%s: a changed ARID is taken", name));
    tb_check(!env.mem[0].arid_busy(held.id, 0), $sformatf("%s: ARID %02x busy on an idle master", name, held.id));
    fake = new();
    fake.ar = held;
    env.mem[0].r_pending[held.id].push_back(fake);
    tb_check(env.mem[0].arid_busy(held.id, 0), $sformatf("%s: an outstanding ARID is free", name));
    void'(env.mem[0].r_pending[held.id].pop_back());
  endfunction

  task sample_history(ref longint history[PORTS][$]);
    env.cycles(1);
    for (int p = 0; p < PORTS; p++) history[p].push_back(env.dll[p].tx_beats_total);
  endtask

  // ARs inside a range wait at one master, all but the first few
  function void pace_master(int master, bit [63:0] addr, int size, int pass);
    env.mem[master].paced_first = {addr[63:6], 6'd0};
    env.mem[master].paced_last = addr + 64'(size) - 1;
    env.mem[master].pass_ars = pass;
    env.mem[master].pace_ar = 1;
  endfunction

  // A read the port has sent whose AR has not been presented, some way back
  // in its queue
  function bit [63:0] next_read(int port, int sent_base, int master, int skip);
    for (int i = sent_base; i < env.dll[port].rx_sent.size(); i++) begin
      trv_tlp tlp;
      tlp = env.dll[port].rx_sent[i];
      if (!tlp.is_mrd() || int'(tlp.addr[12]) != master) continue;
      if (first_present[master].exists(ar_key(device_rid(port), tlp.addr))) continue;
      if (skip == 0) return tlp.addr;
      skip--;
    end
    return 0;
  endfunction

  // Reads of port 2 taken on s_rx by a cycle that had presented no AR
  function int queued_reads(int sent_base, longint at);
    int queued;
    queued = 0;
    for (int i = sent_base; i < env.dll[PORT].rx_sent.size(); i++) begin
      trv_tlp tlp;
      longint first;
      tlp = env.dll[PORT].rx_sent[i];
      if (!tlp.is_mrd() || tlp.last_cycle > at) continue;
      first = present_cycle(PORT, tlp.addr);
      if (first == 0 || first > at) queued++;
    end
    return queued;
  endfunction

  function void check_deep_queue(string name, int kind, int sent_base, longint trigger);
    int queued;
    queued = queued_reads(sent_base, trigger);
    figure($sformatf("%s.p%0d_queued_at_trigger", name, PORT), real'(queued), "reads",
           "(taken on s_rx, no AR presented)");
    if (kind == DEEP)
      tb_check(queued >= DEEP_QUEUE, $sformatf("%s: port %0d had only %0d reads queued at the trigger", name,
                                              PORT, queued));
  endfunction

  // At most five reads of the port present their first AR after cycle 3
  function void check_late_reads(string name, int sent_base, longint trigger);
    int late;
    int after_trigger;
    late = 0;
    after_trigger = 0;
    for (int i = sent_base; i < env.dll[PORT].rx_sent.size(); i++) begin
      trv_tlp tlp;
      longint first;
      tlp = env.dll[PORT].rx_sent[i];
      if (!tlp.is_mrd()) continue;
      first = present_cycle(PORT, tlp.addr);
      if (first > trigger) after_trigger++;
      if (first > trigger + STOP_CYCLE) late++;
    end
    figure($sformatf("%s.p%0d_late_reads", name, PORT), real'(late), "reads",
           $sformatf("(first AR after cycle 3, at most %0d, %0d after cycle 0)", LATE_READS, after_trigger));
    tb_check(late <= LATE_READS, $sformatf("%s: %0d reads of port %0d presented their first AR after cycle 3",
                                           name, late, PORT));
  endfunction

  // The AR waiting at the trigger is taken once, after cycle 3
  function void check_held(string name, bit [63:0] addr, longint trigger);
    int count;
    longint taken;
    count = 0;
    taken = 0;
    foreach (taken_key[0][i]) begin
      if (taken_key[0][i] != ar_key(device_rid(PORT), addr)) continue;
      count++;
      taken = taken_cycle[0][i];
    end
    figure($sformatf("%s.held_ar_taken", name), real'(taken - trigger), "cycles",
           "(after the trigger, ARREADY low until cycle 11)");
    tb_check(count == 1 && taken > trigger + STOP_CYCLE,
             $sformatf("%s: the AR held at the trigger was taken %0d times, %0d cycles after it", name, count,
                       taken - trigger));
    tb_check(others_behind(addr, taken), $sformatf("%s: no other port had an AR of m_axi0 queued behind the held one",
                                                   name));
  endfunction

  // The 2 KB read presents four ARs whatever the trigger, every line once
  function void check_split(string name, bit [63:0] addr, longint trigger);
    int ars;
    int late;
    ars = 0;
    late = 0;
    foreach (env.mem[m]) begin
      foreach (taken_key[m][i]) begin
        bit [63:0] at;
        if (taken_key[m][i][79:64] != device_rid(PORT)) continue;
        at = taken_key[m][i][63:0];
        if (at < {addr[63:6], 6'd0} || at >= addr + 64'd2048) continue;
        ars++;
        if (taken_cycle[m][i] > trigger + STOP_CYCLE) late++;
      end
    end
    figure($sformatf("%s.split_ars", name), real'(ars), "ARs", $sformatf("(4 expected, %0d taken after cycle 3)",
                                                                         late));
    tb_check(ars == 4 && late == 2, $sformatf("%s: the 2 KB read presented %0d ARs, %0d after cycle 3", name,
                                              ars, late));
    tb_check(split_lines(addr) == 32, $sformatf("%s: the ARs of the 2 KB read fetch %0d of its 32 lines", name,
                                                split_lines(addr)));
  endfunction

  // Lines of the 2 KB read covered by its ARs, each counted once
  function int split_lines(bit [63:0] addr);
    bit covered[bit [63:0]];
    foreach (env.mem[m]) begin
      foreach (taken_key[m][i]) begin
        bit [63:0] at;
        if (taken_key[m][i][79:64] != device_rid(PORT)) continue;
        at = taken_key[m][i][63:0];
        if (at < addr || at >= addr + 64'd2048) continue;
        for (int line = 0; line < 8 && at + 64'(line * 64) < addr + 64'd2048; line++) begin
          if (covered.exists(at + 64'(line * 64))) return -1;
          covered[at + 64'(line * 64)] = 1;
        end
      end
    end
    return covered.num();
  endfunction

  // Another port's AR taken on m_axi0 soon after the held one
  function bit others_behind(bit [63:0] addr, longint taken);
    foreach (taken_key[0][i])
      if (taken_cycle[0][i] >= taken && taken_cycle[0][i] <= taken + 40 &&
          taken_key[0][i][79:64] != device_rid(PORT))
        return 1;
    return 0;
  endfunction

  // Port 2 alone on one master under a long latency must again hold its
  // total there: 32 unaligned reads and 288 lines at the pins
  task port_capacity(string name, int master);
    int start_reads;
    int peak_reads;
    int peak_lines;
    int waited;

    fill_round++;
    memory_timing(FILL_LATENCY, 0);
    start_reads = ar_total[master][PORT];
    peak_reads = 0;
    peak_lines = 0;
    queue_one_master(PORT, master, 80, 64'h80_0000 + 64'(fill_round) * 64'h10_0000);
    waited = 0;
    while ((peak_reads < TOTAL_READS || peak_lines < TOTAL_LINES) && waited < 8000) begin
      env.cycles(1);
      waited++;
      if (reads_out[master][PORT] > peak_reads) peak_reads = reads_out[master][PORT];
      if (lines_out[master][PORT] > peak_lines) peak_lines = lines_out[master][PORT];
    end
    figure($sformatf("%s.p%0d_reads_peak_m%0d", name, PORT, master), real'(peak_reads), "reads",
           $sformatf("(%0d lines, after the release, expected %0d and %0d)", peak_lines, TOTAL_READS,
                     TOTAL_LINES));
    tb_check(peak_reads >= TOTAL_READS && peak_lines >= TOTAL_LINES,
             $sformatf("port %0d reached %0d reads and %0d lines of m_axi%0d after its release, expected %0d and %0d",
                       PORT, peak_reads, peak_lines, master, TOTAL_READS, TOTAL_LINES));
    tb_check(ar_total[master][PORT] > start_reads, $sformatf("port %0d issued nothing after its release", PORT));
    env.drain(60000);
    memory_timing(400, 0);
  endtask

  // Unaligned 512-byte reads of nine lines each, all on one master
  function void queue_one_master(int port, int master, int count, bit [63:0] region);
    for (int n = 0; n < count; n++) begin
      bit [63:0] addr;
      addr = DMA_BASE + (64'(port) << 24) + region + 64'(n / 6) * 64'h2000 + 64'(n % 6) * 64'h200 +
          (64'(master) << 12) + 64'(4 * rand_range(1, 15));
      env.ib_send(port, trv_tlp::mem_read(addr, 512, device_rid(port), env.tag(port)));
    end
  endfunction

  // ==========================================================================
  // AR presentation monitor
  // ==========================================================================
  static function bit [79:0] ar_key(bit [15:0] user, bit [63:0] addr);
    return {user, addr[63:6], 6'd0};
  endfunction

  function longint present_cycle(int port, bit [63:0] addr);
    int master;
    master = int'(addr[12]);
    if (!first_present[master].exists(ar_key(device_rid(port), addr))) return 0;
    return first_present[master][ar_key(device_rid(port), addr)];
  endfunction

  // An AR of the port is presented on the master inside the range, and not
  // yet taken
  function bit presented(int master, bit [63:0] addr, int size);
    virtual trv_mem_if vif;
    vif = env.mem[master].vif;
    if (vif.arvalid !== 1'b1 || vif.arready === 1'b1 || vif.aruser != device_rid(PORT)) return 0;
    if (size == 0) return vif.araddr == {addr[63:6], 6'd0};
    return vif.araddr >= {addr[63:6], 6'd0} && vif.araddr < addr + 64'(size);
  endfunction

  function int taken_inside(int master, bit [63:0] addr, int size);
    int count;
    count = 0;
    foreach (taken_key[master][i])
      if (taken_key[master][i][79:64] == device_rid(PORT) && taken_key[master][i][63:0] >= {addr[63:6], 6'd0} &&
          taken_key[master][i][63:0] < addr + 64'(size))
        count++;
    return count;
  endfunction

  task start_ar_monitor();
    if (ar_monitor_started) return;
    ar_monitor_started = 1;
    fork
      ar_monitor();
    join_none
  endtask

  task ar_monitor();
    bit waiting[MASTERS];
    forever begin
      @(posedge env.clock_vif.clk);
      foreach (env.mem[m]) begin
        virtual trv_mem_if vif;
        bit [79:0] key;
        vif = env.mem[m].vif;
        key = ar_key(vif.aruser, vif.araddr);
        if (vif.arvalid === 1'b1 && !waiting[m] && !first_present[m].exists(key)) first_present[m][key] = cycle;
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
          taken_key[m].push_back(key);
          taken_cycle[m].push_back(cycle);
        end
        waiting[m] = vif.arvalid === 1'b1 && vif.arready !== 1'b1;
      end
    end
  endtask
endclass

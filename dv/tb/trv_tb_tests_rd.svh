// ============================================================================
// trv_tb_tests_rd.svh : inbound read path and reorder buffer tests
// ============================================================================

// ----------------------------------------------------------------------------
// R channel demand of a read mix
// ----------------------------------------------------------------------------
class trv_read_demand;
  trv_env env;
  longint r_beats[PORTS];
  longint link_beats[PORTS];
  int     reads[PORTS];

  localparam int  HEADER_DWS  = 3;
  localparam real BEAT_CYCLES = 1.73;
  localparam real LOAD        = 0.9;
  localparam real CHANNELS    = 2.0;

  function new(trv_env env_handle);
    env = env_handle;
  endfunction

  // R beats are the 64-byte blocks a read touches, link beats those of the
  // completions that the port's MPS and RCB give it
  function void add(int port, trv_tlp tlp);
    bit [63:0] first;
    bit [63:0] stop;
    if (!tlp.is_mrd()) return;
    first = {tlp.addr[63:2], 2'b00};
    stop = first + 64'(tlp.length_dws() * 4);
    reads[port]++;
    r_beats[port] += longint'(((stop + 64'd63) >> 6) - (first >> 6));
    link_beats[port] += longint'(completion_beats(first, stop, env.model.active[port].mps_bytes(),
                                                  env.model.active[port].rcb_bytes()));
  endfunction

  // Largest completions first, each ending on an RCB boundary unless last
  static function int completion_beats(bit [63:0] first, bit [63:0] stop, int mps, int rcb);
    bit [63:0] from;
    bit [63:0] upto;
    int beats;
    beats = 0;
    from = first;
    while (from < stop) begin
      upto = stop;
      if (stop - from > 64'(mps)) upto = (from + 64'(mps)) / 64'(rcb) * 64'(rcb);
      beats += (HEADER_DWS + int'((upto - from) >> 2) + `TRV_DW_PER_BEAT - 1) / `TRV_DW_PER_BEAT;
      from = upto;
    end
    return beats;
  endfunction

  // A port counts at 90 % of the beat rate its DLL model is paced to, so a
  // held link asks nothing and a full-rate link 0.9 / 1.73 beats a cycle
  function real link_rate(int port);
    if (env.dll[port].tx_hold) return 0.0;
    return real'(env.dll[port].tx_rate_num) / real'(env.dll[port].tx_rate_den);
  endfunction

  function real demand();
    real total;
    total = 0.0;
    for (int p = 0; p < PORTS; p++)
      if (link_beats[p] > 0) total += LOAD * link_rate(p) * real'(r_beats[p]) / real'(link_beats[p]);
    return total;
  endfunction

  // Every port that sent reads is counted, at the pace of its link
  function void report(string name);
    real asked;
    string beats;
    asked = demand();
    beats = "";
    for (int p = 0; p < PORTS; p++) begin
      if (reads[p] == 0) continue;
      beats = {beats, $sformatf(" p%0d %0.2f/%0.2f", p, real'(r_beats[p]) / real'(reads[p]),
                                real'(link_beats[p]) / real'(reads[p]))};
      if (link_rate(p) * BEAT_CYCLES < 0.99) beats = {beats, $sformatf(" at %0.0f %% pace", 100.0 * link_rate(p) * BEAT_CYCLES)};
    end
    tb_check(asked > 0.0, $sformatf("%s: no reads counted for the R demand", name));
    figure($sformatf("%s.r_demand", name), asked, "beats a cycle",
           $sformatf("(%0.3f, the two R channels carry 2.0, R/link beats a read:%s)", asked, beats));
    if (asked > CHANNELS)
      figure($sformatf("%s.r_ceiling", name), 100.0 * LOAD * CHANNELS / asked, "percent",
             "(90 x 2.0 / demand, shared by link need)");
  endfunction
endclass

class trv_tests_rd;
  trv_env       env;
  trv_tests_ctn ctn;

  // Read limits of a master and of one port's share
  localparam int  MASTER_READS    = 64;
  localparam int  MASTER_LINES    = 512;
  localparam int  PORT_READS      = 18;
  localparam int  PORT_LINES      = 144;
  localparam int  TOTAL_READS     = 32;
  localparam int  TOTAL_LINES     = 288;

  // Slow flag windows, and the completion staging of a transmit queue
  localparam int  WINDOW          = 256;
  localparam int  FAST_BEATS      = 128;
  localparam int  STAGING_BEATS   = 32;

  // Staging holds parts of at most four completions of a 512-byte read,
  // whose reorder lines are already free
  localparam int  STAGED_READS    = 4;

  // An AR reaches the pins a few cycles after the issue that counted it
  localparam int  AR_SKEW         = 16;

  // Cycles a held link goes without a beat, with data offered, before its
  // port is slow for certain: the window under way and one more
  localparam int  STOP_CYCLES     = 2 * WINDOW + 64;

  // Rate target, R channel ceiling of unaligned reads at MPS 512, link beat
  localparam real TARGET          = 90.0;
  localparam real R_CEILING       = 86.5;
  localparam real BEAT_CYCLES     = 1.73;

  // Rate window, in reads answered per port
  localparam int  FIRST           = 60;
  localparam int  LAST            = 240;

  // Address patterns of a read stream
  localparam int  IN_PHASE        = 0;
  localparam int  SPLIT           = 1;
  localparam int  ALTERNATE       = 2;
  localparam int  ONE_MASTER      = 3;
  localparam int  PAGE_ALTERNATE  = 4;
  localparam int  PAGE_SPREAD     = 5;

  // Last DW offset a 512-byte read can start at inside its 4 KB page
  localparam int  PAGE_LAST_DW    = 896;

  // Spread streams start in one of the first seven 512-byte blocks of a
  // page, 4 to 60 bytes in, and are measured over a window of cycles. A
  // port at full link rate answers at most 739 reads by the window's end.
  localparam int  SPREAD_BLOCKS   = 7;
  localparam int  SPREAD_READS    = 800;
  localparam int  WARM_UP         = 2500;
  localparam int  SPAN            = 9000;

  // Reads of each port outstanding at the memory models, by ARID in issue order
  int     ar_port[MASTERS][64][$];
  int     ar_lines[MASTERS][64][$];
  int     reads_out[MASTERS][PORTS];
  int     lines_out[MASTERS][PORTS];
  int     reads_peak[MASTERS][PORTS];
  int     lines_peak[MASTERS][PORTS];
  int     ar_total[MASTERS][PORTS];
  int     ar_lines_total[MASTERS][PORTS];
  longint first_tx_valid[PORTS];

  // Share rule seen at the pins
  longint ar_cycle[MASTERS][64][$];
  int     total_reads_peak[PORTS];
  int     total_lines_peak[PORTS];
  int     past_share[MASTERS][PORTS];
  bit     past_share_ok[MASTERS][PORTS];
  int     share_faults[PORTS];
  string  share_first[PORTS];
  int     returned[PORTS];
  longint beats_at_enable[PORTS];
  longint disabled_from[PORTS];
  int     held_link[PORTS];

  // Reads answered at the pins, by master, matched by tag
  int     tag_master[PORTS][256][$];
  int     tag_lines[PORTS][256][$];
  int     cpl_reads[MASTERS][PORTS];
  int     cpl_lines[MASTERS][PORTS];
  bit     cpl_open[PORTS];
  bit [7:0] cpl_tag[PORTS];
  real    r_busy[MASTERS];
  bit     monitor_started;
  int     fill_round;

  // Reads of the stream being measured, and the test that fills the masters
  trv_read_demand mix;
  string  fill_name = "rd_contain_held_lines";

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env);
    mix = new(env);
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "rd_sb_any_order":       return 20000;
      "r5_stuck_port":         return 200000;
      "r5_half_rate_port":     return 200000;
      "r5_stuck_after_fast":   return 200000;
      "r6_unaligned_mps512":   return 150000;
      "r7_latency_spread":     return 150000;
      "r8_read_2k_unaligned":  return 100000;
      "rd_contain_held_lines": return 300000;
      default:                 return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "rd_sb_any_order":       sb_any_order();
      "r5_stuck_port":         r5_stuck_port();
      "r5_half_rate_port":     r5_half_rate_port();
      "r5_stuck_after_fast":   r5_stuck_after_fast();
      "r6_unaligned_mps512":   r6_unaligned_mps512();
      "r7_latency_spread":     r7_latency_spread();
      "r8_read_2k_unaligned":  r8_read_2k_unaligned();
      "rd_contain_held_lines": contain_held_lines();
      default:                 handled = 0;
    endcase
  endtask

  // ==========================================================================
  // rd_sb_any_order
  // ==========================================================================
  // Completions are handed to the scoreboard directly, without the block, to
  // show which orders it takes and which it refuses.
  task sb_any_order();
    int mps[PORTS];
    bit rcb[PORTS];
    bit [63:0] addrs[3];
    int sizes[3];
    trv_tlp cpls[3][$];
    trv_tlp twins[2][$];
    trv_ib_read read;
    trv_ob_write write;
    trv_tlp bad;
    int errors_before;
    int checked_before;

    mps = '{0, 1, 1, 1};
    env.bring_up(4'b0001, mps);

    // Three reads answered interleaved and in reverse request order
    addrs = '{DMA_BASE + 64'h1000, DMA_BASE + 64'h2034, DMA_BASE + 64'h3104};
    sizes = '{512, 300, 200};
    errors_before = error_count;
    checked_before = env.sb.reads_checked;
    foreach (addrs[i]) fake_read(trv_tlp::mem_read(addrs[i], sizes[i], device_rid(0), env.tag(0)), cpls[i]);
    tb_check(cpls[0].size() == 4 && cpls[1].size() == 3 && cpls[2].size() == 2,
             $sformatf("model splits the reads into %0d, %0d and %0d completions at MPS 128",
                       cpls[0].size(), cpls[1].size(), cpls[2].size()));
    for (int k = 0; k < 4; k++) begin
      for (int i = 2; i >= 0; i--) if (k < cpls[i].size()) fake_transmit(cpls[i][k]);
    end
    tb_check(error_count == errors_before && env.sb.reads_checked == checked_before + 3,
             "completions of three reads in reverse order were not all taken");
    tb_check(env.sb.rd_wait[0].size() == 0, "reads left open after every completion");

    // Within one read, address order, byte count and lower address hold
    fake_read(trv_tlp::mem_read(DMA_BASE + 64'h4010, 512, device_rid(0), env.tag(0)), cpls[0]);
    read = env.sb.rd_wait[0][0];
    tb_check(env.sb.compare_completion(read, cpls[0][1], read.cpls[0]) != "",
             "the second completion of a read is taken in place of the first");
    bad = cpls[0][0].copy();
    bad.byte_count = bad.byte_count - 12'd4;
    tb_check(env.sb.compare_completion(read, bad, read.cpls[0]) != "",
             "a completion with a wrong byte count is taken");
    bad = cpls[0][0].copy();
    bad.lower_addr = bad.lower_addr + 7'd4;
    tb_check(env.sb.compare_completion(read, bad, read.cpls[0]) != "",
             "a completion with a wrong lower address is taken");

    // A completion does not pass an s_axi write answered before its request
    write = new();
    write.req = trv_cpu_req::make_write(8'h01, 48'(mem_window(0)), trv_tests_ctn::pattern(1, 64));
    write.req.resp_cycle = cycle - 1;
    write.port = 0;
    env.sb.obw_wait[0].push_back(write);
    read.tlp.last_cycle = cycle;
    tb_check(env.sb.posted_passed(0, read, cpls[0][0]) == cycle - 1,
             "a completion passing a posted write answered before its request is taken");
    bad = cpls[0][0].copy();
    bad.attr = 3'b010;
    tb_check(env.sb.posted_passed(0, read, bad) == 0, "a completion with RO may not pass a posted write");
    write.req.resp_cycle = cycle + 1;
    tb_check(env.sb.posted_passed(0, read, cpls[0][0]) == 0,
             "a completion may not pass a posted write answered after its request");
    void'(env.sb.obw_wait[0].pop_back());
    foreach (cpls[0][k]) fake_transmit(cpls[0][k]);

    // Two open reads with one tag, the later answered first
    errors_before = error_count;
    fake_read(trv_tlp::mem_read(DMA_BASE + 64'h5000, 64, device_rid(0), 8'hE0), twins[0]);
    fake_read(trv_tlp::mem_read(DMA_BASE + 64'h6000, 128, device_rid(0), 8'hE0), twins[1]);
    fake_transmit(twins[1][0]);
    fake_transmit(twins[0][0]);
    tb_check(error_count == errors_before && env.sb.rd_wait[0].size() == 0,
             "two reads with one tag answered in reverse order were not both taken");
    figure("rd_sb_any_order.reads_checked", real'(env.sb.reads_checked - checked_before), "reads",
           "(six reads taken out of request order)");
  endtask

  // A read registered as received now, and the completions the model expects
  function void fake_read(trv_tlp tlp, output trv_tlp expected[$]);
    tlp.last_cycle = cycle;
    env.sb.expect_inbound(0, tlp);
    env.model.read_completions(0, tlp, expected);
    foreach (expected[k]) begin
      expected[k].first_cycle = cycle;
      expected[k].present_cycle = cycle;
      expected[k].last_cycle = cycle;
    end
  endfunction

  function void fake_transmit(trv_tlp tlp);
    env.sb.transmit(0, tlp);
  endfunction

  // ==========================================================================
  // r5_stuck_port
  // ==========================================================================
  // Port 0 holds m_tx_ready low with reads on both masters, while ports 1 to
  // 3 read 512-byte aligned blocks that move between masters together. The
  // stall timeout is longer than the rate window, so the window sees the
  // stuck port before its containment.
  task r5_stuck_port();
    localparam int STALL = 12000;
    int mps[PORTS];
    int reads_base[PORTS];
    real rate[PORTS];
    trv_cpu_req held[$];
    longint window_end;
    longint contained_at;
    longint latest;
    longint took;
    bit saw_containing;
    int waited;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(0, REG_STALL_TIMEOUT), 32'(STALL));
    env.reg_write(port_reg(0, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_TXSTALL));
    env.commit(4'b0001, took);
    env.reg_write(port_reg(0, REG_ERR_STATUS), 32'h1_FFFF);
    start_monitor();
    memory_timing(400, 0);
    env.dll[0].tx_hold = 1;
    env.dll[0].tx_across_down = 1;

    // s_axi reads toward the stuck port on IDs of their own, which can only
    // be answered by the containment
    for (int i = 0; i < 8; i++) begin
      trv_cpu_req req;
      req = trv_cpu_req::make_read(8'(8'h30 + i), 48'(mem_window(0)) + 48'h8000 + 48'(i) * 48'h1000,
                                   4 << (i % 4));
      env.cpu_issue(req);
      req.exp_known = 1;
      req.exp_resp = env.model.error_resp(0);
      req.exp_all_ones = env.model.active[0].err_mode;
      req.note = "answered by containment";
      held.push_back(req);
    end

    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    queue_reads(0, 128, 64'h50_0000, 0, ALTERNATE);
    for (int p = 1; p < PORTS; p++) queue_reads(p, 300, 64'h50_0000, 0, IN_PHASE);
    measure("r5_stuck_port", 4'b1110, reads_base, 60000, rate, window_end);
    tb_check(env.dll[0].vif.link_disable === 1'b0 && ctn.disable_rise[0] == 0,
             "port 0 was contained before the rate window of the other ports ended");
    report_rates("r5_stuck_port", 4'b1110, mps, 0, rate, "(target at least 90)");
    check_stuck_share("r5_stuck_port", 0);
    tb_check(env.sb.reads_done[0] == reads_base[0], "port 0 answered a read with m_tx_ready low");

    // Transmit stall trigger on the head held by m_tx_ready
    waited = 0;
    while (ctn.disable_rise[0] == 0 && waited < 2 * STALL) begin
      env.cycles(1);
      waited++;
    end
    tb_check(ctn.disable_rise[0] != 0, "port 0 never contained by its transmit stall trigger");
    if (ctn.disable_rise[0] == 0) return;
    contained_at = ctn.disable_rise[0];
    env.sb.contain_port(0, contained_at - 4, contained_at);
    ctn.owe_error(0);
    figure("r5_stuck_port.stall_after_first_valid", real'(contained_at - first_tx_valid[0]), "cycles",
           $sformatf("(stall timeout %0d)", STALL));
    tb_check(first_tx_valid[0] != 0 && contained_at >= first_tx_valid[0] + longint'(STALL) - 8,
             $sformatf("port 0 stall trigger %0d cycles after its first transmit head, timeout %0d",
                       contained_at - first_tx_valid[0], STALL));
    ctn.wait_contained(0, 4000, saw_containing);
    ctn.check_contained_regs(0, 6'(1 << trv_tests_ctn::TRIG_TXSTALL),
                             32'(1 << trv_tests_ctn::EV_TX_STALL));
    env.dll[0].tx_hold = 0;

    // Every request held at the port answered once with the error response
    latest = 0;
    foreach (held[i]) begin
      tb_check(held[i].done, $sformatf("s_axi read id %02x toward the stuck port never answered",
                                       held[i].id));
      if (held[i].done && held[i].resp_cycle - contained_at > latest)
        latest = held[i].resp_cycle - contained_at;
    end
    figure("r5_stuck_port.held_reads_answered", real'(latest), "cycles",
           "(after link_disable, target at most 100 after the trigger)");
    tb_check(latest <= 100, $sformatf("held reads answered %0d cycles after containment", latest));
    ctn.forget_port(0);
    env.drain(60000);
    report_shares("r5_stuck_port", 0);
    for (int p = 1; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // r5_half_rate_port
  // ==========================================================================
  task r5_half_rate_port();
    int mps[PORTS];
    int reads_base[PORTS];
    real rate[PORTS];
    longint window_end;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    start_monitor();
    memory_timing(400, 0);
    env.dll[0].tx_rate_num = env.dll[0].tx_rate_num / 2;

    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    queue_reads(0, 300, 64'h50_0000, 0, ALTERNATE);
    for (int p = 1; p < PORTS; p++) queue_reads(p, 300, 64'h50_0000, 0, IN_PHASE);
    measure("r5_half_rate_port", 4'b1111, reads_base, 120000, rate, window_end);
    report_rates("r5_half_rate_port", 4'b1110, mps, 0, rate, "(target at least 90)");
    figure("r5_half_rate_port.p0_link_rate", rate[0], "percent", "(paced at half the link rate)");
    env.drain(80000);
    report_shares("r5_half_rate_port", 0);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // r5_stuck_after_fast
  // ==========================================================================
  // Port 0 reads from m_axi0 only at link rate until it holds more than its
  // share there, then holds m_tx_ready low. Ports 1 to 3 read on both
  // masters from then on, in phase unless another stream kind is given. The
  // other ports are measured between the stop and the containment, and
  // again after it.
  task r5_stuck_after_fast(string name = "r5_stuck_after_fast", int kind = IN_PHASE);
    localparam int STALL  = 6000;
    localparam int SETTLE = 1000;
    int mps[PORTS];
    int reads_base[PORTS];
    real rate[PORTS];
    longint beats_from[PORTS];
    longint window_end;
    longint took;
    longint stop_at;
    longint held_from;
    longint contained_at;
    longint settled_at;
    longint held_for;
    bit saw_containing;
    int peak_at_stop;
    int waited;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(0, REG_STALL_TIMEOUT), 32'(STALL));
    env.reg_write(port_reg(0, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_TXSTALL));
    env.commit(4'b0001, took);
    env.reg_write(port_reg(0, REG_ERR_STATUS), 32'h1_FFFF);
    start_monitor();
    memory_timing(400, 0);
    env.dll[0].tx_across_down = 1;

    // Port 0 alone on m_axi0, past its ramp and past its share there
    reads_base[0] = env.sb.reads_done[0];
    queue_reads(0, 200, 64'h50_0000, 0, ONE_MASTER);
    waited = 0;
    while ((env.sb.reads_done[0] - reads_base[0] < FIRST || reads_out[0][0] <= PORT_READS) &&
           waited < 20000) begin
      env.cycles(1);
      waited++;
    end
    peak_at_stop = reads_out[0][0];
    tb_check(peak_at_stop > PORT_READS, $sformatf("port 0 reached only %0d reads of m_axi0", peak_at_stop));
    tb_check(ar_total[1][0] == 0, "port 0 read from m_axi1");
    figure({name, ".p0_reads_at_stop"}, real'(peak_at_stop), "reads",
           $sformatf("(on m_axi0 after %0d cycles of reads, share %0d)", waited, PORT_READS));

    // Link stops, the other ports start
    env.dll[0].tx_hold = 1;
    stop_at = cycle;
    mix = new(env);
    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    for (int p = 1; p < PORTS; p++) queue_reads(p, 750, 64'h50_0000, 0, kind);

    // Rate window from the ramp of the other ports to the containment, and
    // the first cycle of the head that the link no longer takes
    held_from = 0;
    settled_at = 0;
    waited = 0;
    while (ctn.disable_rise[0] == 0 && waited < 2 * STALL) begin
      env.cycles(1);
      waited++;
      if (held_from == 0 && cycle > env.dll[0].tx_last_beat_cycle && env.dll[0].vif.tx_valid === 1'b1 &&
          env.dll[0].vif.tx_ready === 1'b0)
        held_from = cycle;
      if (cycle == stop_at + SETTLE) begin
        settled_at = cycle;
        foreach (beats_from[p]) beats_from[p] = env.dll[p].tx_beats_total;
      end
    end
    tb_check(ctn.disable_rise[0] != 0 && held_from != 0 && settled_at != 0,
             "port 0 never contained by its transmit stall trigger");
    if (ctn.disable_rise[0] == 0 || held_from == 0 || settled_at == 0) return;
    contained_at = ctn.disable_rise[0];

    // A stuck port must leave the other ports the read target, as in
    // r5_stuck_port, also while it waits for its stall trigger
    for (int p = 1; p < PORTS; p++) begin
      real held_rate;
      held_rate = 100.0 * BEAT_CYCLES * real'(env.dll[p].tx_beats_total - beats_from[p]) / real'(cycle - settled_at);
      if (p == 1) mix.report({name, ".before"});
      figure($sformatf("%s.p%0d_before", name, p), held_rate, "percent",
             "(stop to containment, target at least 90)");
      tb_check(held_rate >= TARGET, $sformatf("port %0d completions at %0.1f %% of its link beat slots while port 0 is stuck",
                                           p, held_rate));
    end
    check_stuck_share(name, 0);

    // Cycle 0 comes once the head has waited longer than the stall timeout,
    // and link_disable rises by cycle 3, when the transmit has stopped. One
    // cycle more is allowed for the sampling of the pins.
    held_for = contained_at - held_from;
    figure({name, ".stall_cycles"}, real'(held_for), "cycles",
           $sformatf("(head held to link_disable, timeout %0d, at most %0d)", STALL, STALL + 5));
    figure({name, ".stop_to_containment"}, real'(contained_at - stop_at), "cycles", "(no target)");
    tb_check(held_for >= longint'(STALL) && held_for <= longint'(STALL + 5),
             $sformatf("port 0 contained %0d cycles after its head was first held, stall timeout %0d",
                       held_for, STALL));
    env.sb.contain_port(0, contained_at - 4, contained_at);
    ctn.owe_error(0);
    ctn.wait_contained(0, 4000, saw_containing);
    ctn.check_contained_regs(0, 6'(1 << trv_tests_ctn::TRIG_TXSTALL), 32'(1 << trv_tests_ctn::EV_TX_STALL));
    env.dll[0].tx_hold = 0;
    ctn.forget_port(0);
    foreach (tag_master[0][t]) begin
      tag_master[0][t].delete();
      tag_lines[0][t].delete();
    end

    // Other ports after the containment, measured as the rate tests do
    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    measure(name, 4'b1110, reads_base, 60000, rate, window_end);
    report_rates(name, 4'b1110, mps, kind == PAGE_ALTERNATE, rate, "(after the containment, target at least 90)");
    env.drain(60000);
    report_shares(name, 0);
    for (int p = 1; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // r6_unaligned_mps512
  // ==========================================================================
  // Each read is 9 R beats and 9 link beats, so the R channels cap this case
  // below the target. The test measures against the target all the same.
  task r6_unaligned_mps512(string name = "r6_unaligned_mps512", int kind = SPLIT);
    int mps[PORTS];
    int reads_base[PORTS];
    real rate[PORTS];
    longint window_end;
    string target;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    start_monitor();
    memory_timing(400, 0);
    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    for (int p = 0; p < PORTS; p++)
      queue_reads(p, (kind == PAGE_SPREAD) ? SPREAD_READS : 300, 64'h50_0000, 1, kind);
    measure(name, 4'b1111, reads_base, 80000, rate, window_end, kind == PAGE_SPREAD);
    if (kind == SPLIT || kind == PAGE_SPREAD) target = $sformatf("(ceiling %0.1f, target at least 90)", R_CEILING);
    else target = "(target at least 90)";
    report_rates(name, 4'b1111, mps, 1, rate, target);
    foreach (r_busy[m])
      figure($sformatf("%s.r_busy_m%0d", name, m), r_busy[m], "percent",
             "(no target, R beats a cycle while every port is measured)");
    env.drain(60000);
    report_shares(name, -1);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // r7_latency_spread
  // ==========================================================================
  // Read latency uniform over 300 to 520 cycles, so reads return out of
  // request order across ARIDs
  task r7_latency_spread();
    localparam int LATENCY = 300;
    localparam int SPREAD  = 220;
    int mps[PORTS];
    int reads_base[PORTS];
    real rate[PORTS];
    longint window_end;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    start_monitor();
    memory_timing(LATENCY, SPREAD);
    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    for (int p = 0; p < PORTS; p++) queue_reads(p, 300, 64'h50_0000, 0, SPLIT);
    measure("r7_latency_spread", 4'b1111, reads_base, 80000, rate, window_end);
    report_rates("r7_latency_spread", 4'b1111, mps, 0, rate,
                 $sformatf("(latency %0d to %0d, target at least 90)", LATENCY, LATENCY + SPREAD));
    env.drain(60000);
    report_shares("r7_latency_spread", -1);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // r8_read_2k_unaligned
  // ==========================================================================
  task r8_read_2k_unaligned();
    int mps[PORTS];
    bit rcb[PORTS];
    bit [63:0] offsets[3];

    mps = '{0, 1, 2, 2};
    rcb = '{0, 1, 0, 1};
    env.bring_up(4'b1111, mps, rcb);
    memory_timing(400, 60);
    offsets = '{64'h010, 64'h404, 64'h7F4};
    for (int p = 0; p < PORTS; p++) begin
      foreach (offsets[i])
        long_read(p, DMA_BASE + (64'(p) << 24) + 64'h60_0000 + (64'(i % 2) << 12) + offsets[i], 2048);
      long_read(p, DMA_BASE + (64'(p) << 24) + 64'h61_0000 + 64'h20, 1024 - 4 * p);
    end
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // One read alone, its bursts counted per 64-byte line at the memory model.
  // Every line it touches is fetched exactly once, and its completions carry
  // every DW it spans.
  task long_read(int port, bit [63:0] addr, int size);
    trv_tlp tlp;
    longint beats_before[MASTERS];
    longint bytes_before;
    int done_before;
    bit [63:0] first_line;
    bit [63:0] end_line;
    int lines;
    int fetched;
    int twice;
    int outside;
    longint beats;

    env.drain(20000);
    foreach (env.mem[m]) begin
      env.mem[m].line_fetches.delete();
      env.mem[m].count_lines = 1;
      beats_before[m] = env.mem[m].r_beats;
    end
    bytes_before = env.sb.cpl_bytes[port];
    done_before = env.sb.reads_done[port];
    tlp = trv_tlp::mem_read(addr, size, device_rid(port), env.tag(port));
    env.ib_send(port, tlp);
    env.drain(20000);

    first_line = {addr[63:6], 6'd0};
    end_line = {(addr + 64'(size) + 64'd63) >> 6, 6'd0};
    lines = int'((end_line - first_line) >> 6);
    fetched = 0;
    twice = 0;
    outside = 0;
    beats = 0;
    foreach (env.mem[m]) begin
      env.mem[m].count_lines = 0;
      beats += env.mem[m].r_beats - beats_before[m];
      foreach (env.mem[m].line_fetches[line]) begin
        fetched++;
        if (env.mem[m].line_fetches[line] > 1) twice++;
        if (line < first_line || line >= end_line) outside++;
      end
      env.mem[m].line_fetches.delete();
    end
    figure($sformatf("long_read.p%0d_%0d_at_%03x", port, size, addr[11:0]), real'(beats), "R beats",
           $sformatf("(%0d lines touched)", lines));
    tb_check(twice == 0 && outside == 0 && fetched == lines && beats == longint'(lines),
             $sformatf("port %0d read of %0d bytes at %h: %0d R beats, %0d lines fetched, %0d twice, %0d outside, %0d touched",
                       port, size, addr, beats, fetched, twice, outside, lines));
    tb_check(env.sb.reads_done[port] == done_before + 1 &&
             env.sb.cpl_bytes[port] - bytes_before == longint'(tlp.length_dws() * 4),
             $sformatf("port %0d read of %0d bytes at %h returned %0d bytes", port, size, addr,
                       env.sb.cpl_bytes[port] - bytes_before));
  endtask

  // ==========================================================================
  // rd_contain_held_lines
  // ==========================================================================
  // Port 0 holds reads and lines on both masters behind a held m_tx_ready
  // when ERR_FATAL contains it. Afterwards the slots and lines it held must
  // all be free again: with port 0 released, the four ports reach 64 reads of
  // a master at the memory model, and 56 unaligned reads (504 of 512 lines).
  task contain_held_lines();
    localparam int WINDOW = 2000;
    int mps[PORTS];
    int reads_base[PORTS];
    longint history[PORTS][$];
    longint history_start;
    longint trigger;
    longint took;
    trv_tlp fatal;
    int issued[MASTERS];
    bit saw_containing;
    int waited;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(0, REG_TRIG_EN), 32'(1 << trv_tests_ctn::TRIG_FATAL));
    env.commit(4'b0001, took);
    start_monitor();
    memory_timing(400, 0);
    env.dll[0].tx_hold = 1;
    env.dll[0].tx_across_down = 1;

    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    queue_reads(0, 128, 64'h50_0000, 1, ALTERNATE);
    for (int p = 1; p < PORTS; p++) queue_reads(p, 600, 64'h50_0000, 0, IN_PHASE);

    // Port 0 at its share on both masters, the others past their ramp
    waited = 0;
    while (!(port_holds(0) && reads_answered(reads_base, 80)) && waited < 20000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(port_holds(0), $sformatf("port 0 holds %0d and %0d reads of the masters", ar_total[0][0],
                                      ar_total[1][0]));
    history_start = cycle;
    while (cycle - history_start < WINDOW + 100) begin
      env.cycles(1);
      for (int p = 0; p < PORTS; p++) history[p].push_back(env.dll[p].tx_beats_total);
    end
    check_stuck_share("rd_contain_held_lines", 0);

    // ERR_FATAL next on port 0, cycle 0 is its eop beat taken
    fatal = trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(0));
    fatal.port = 0;
    env.sb.expect_inbound(0, fatal);
    env.dll[0].rx_queue.push_front(fatal);
    waited = 0;
    while (fatal.last_cycle == 0 && waited < 1000) begin
      env.cycles(1);
      waited++;
      for (int p = 0; p < PORTS; p++) history[p].push_back(env.dll[p].tx_beats_total);
    end
    tb_check(fatal.last_cycle != 0, "ERR_FATAL never left the DLL model");
    trigger = fatal.last_cycle;
    env.sb.contain_port(0, trigger, trigger);
    ctn.owe_error(0);
    foreach (issued[m]) issued[m] = ar_total[m][0];
    while (cycle < trigger + WINDOW + 1) begin
      env.cycles(1);
      for (int p = 0; p < PORTS; p++) history[p].push_back(env.dll[p].tx_beats_total);
    end
    foreach (issued[m])
      figure($sformatf("rd_contain_held_lines.p0_issued_after_m%0d", m), real'(ar_total[m][0] - issued[m]),
             "reads", "(no target, reads of the contained port issued after the trigger)");
    ctn.wait_contained(0, 4000, saw_containing);
    ctn.check_contained_regs(0, 6'(1 << trv_tests_ctn::TRIG_FATAL), 32'(1 << trv_tests_ctn::EV_ERR_FATAL));
    env.dll[0].tx_hold = 0;
    ctn.forget_port(0);

    // Other ports over equal windows before and after the trigger
    for (int p = 1; p < PORTS; p++) begin
      int index;
      real rate_before;
      real rate_after;
      index = int'(trigger - history_start) - 1;
      rate_before = 100.0 * BEAT_CYCLES * real'(history[p][index] - history[p][index-WINDOW]) / real'(WINDOW);
      rate_after = 100.0 * BEAT_CYCLES * real'(history[p][index+WINDOW] - history[p][index]) / real'(WINDOW);
      figure($sformatf("rd_contain_held_lines.p%0d_before", p), rate_before, "percent", "(target at least 90)");
      figure($sformatf("rd_contain_held_lines.p%0d_after", p), rate_after, "percent", "(target at least 90)");
      figure($sformatf("rd_contain_held_lines.p%0d_loss", p), 100.0 * (1.0 - rate_after / rate_before),
             "percent", "(target below 5)");
      tb_check(rate_before >= TARGET && rate_after >= TARGET && rate_after > 0.95 * rate_before,
               $sformatf("port %0d read rate %0.1f %% before and %0.1f %% after port 0 was contained",
                         p, rate_before, rate_after));
    end
    env.drain(100000);
    for (int p = 1; p < PORTS; p++) env.check_credits(p);

    // Every slot and line back, on both masters
    ctn.restore_link(0);
    ctn.release_port(0);
    env.dll[0].tx_across_down = 0;
    for (int m = 0; m < MASTERS; m++) begin
      fill_master(m, 0, 20, MASTER_READS);
      fill_master(m, 1, 18, MASTER_LINES / 9);
    end
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Every port sends reads to one master under a long latency, and the peak
  // of reads outstanding there must reach the expected count
  task fill_master(int master, bit unaligned, int per_port, int expected);
    string kind;
    int peak;
    int waited;

    fill_round++;
    kind = "aligned";
    if (unaligned) kind = "unaligned";
    memory_timing(1500, 0);
    env.mem[master].max_reads_out = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int n = 0; n < per_port; n++) begin
        bit [63:0] addr;
        addr = DMA_BASE + (64'(p) << 24) + 64'h80_0000 + 64'(fill_round) * 64'h10_0000 + 64'(n) * 64'h2000 +
            (64'(master) << 12);
        if (unaligned) addr += 64'(4 * rand_range(1, 15));
        env.ib_send(p, trv_tlp::mem_read(addr, 512, device_rid(p), env.tag(p)));
      end
    end
    waited = 0;
    while (env.mem[master].max_reads_out < expected && waited < 1000) begin
      env.cycles(1);
      waited++;
    end
    peak = env.mem[master].max_reads_out;
    figure($sformatf("%s.m%0d_%s_peak", fill_name, master, kind),
           real'(peak), "reads", $sformatf("(expected %0d)", expected));
    tb_check(peak >= expected, $sformatf("m_axi%0d reached %0d %s reads outstanding, expected %0d", master,
                                         peak, kind, expected));
    env.drain(40000);
    memory_timing(400, 0);
  endtask

  function bit port_holds(int port);
    foreach (ar_total[m]) if (ar_total[m][port] < PORT_READS / 2) return 0;
    return 1;
  endfunction

  // A held port keeps every read it has issued and not answered at the pins,
  // less those whose completions wait in the staging of its transmit queue,
  // because their reorder lines are already free. The staging is shared by
  // both masters, so what the port holds above its limits on the two masters
  // together is at most four reads and 32 lines. Past its share of a master
  // it may hold its total there, if it went past while fast and alone on
  // that master.
  function void check_stuck_share(string name, int port);
    int held_reads[MASTERS];
    int held_lines[MASTERS];
    int over_reads;
    int over_lines;
    over_reads = 0;
    over_lines = 0;
    foreach (held_reads[m]) begin
      int limit_reads;
      int limit_lines;
      held_reads[m] = ar_total[m][port] - cpl_reads[m][port];
      held_lines[m] = ar_lines_total[m][port] - cpl_lines[m][port];
      limit_reads = past_share_ok[m][port] ? TOTAL_READS : PORT_READS;
      limit_lines = past_share_ok[m][port] ? TOTAL_LINES : PORT_LINES;
      if (held_reads[m] > limit_reads) over_reads += held_reads[m] - limit_reads;
      if (held_lines[m] > limit_lines) over_lines += held_lines[m] - limit_lines;
      figure($sformatf("%s.p%0d_held_m%0d", name, port, m), real'(held_reads[m]), "reads",
             $sformatf("(%0d lines, limit %0d reads and %0d lines, staging aside)", held_lines[m], limit_reads,
                       limit_lines));
    end
    tb_check(over_reads <= STAGED_READS && over_lines <= STAGING_BEATS,
             $sformatf("held port %0d holds %0d reads and %0d lines of m_axi0 and %0d and %0d of m_axi1, %0d and %0d above its limits",
                       port, held_reads[0], held_lines[0], held_reads[1], held_lines[1], over_reads, over_lines));
    tb_check(held_reads[0] + held_reads[1] - STAGED_READS <= TOTAL_READS &&
             held_lines[0] + held_lines[1] - STAGING_BEATS <= TOTAL_LINES,
             $sformatf("held port %0d holds %0d reads and %0d lines of both masters", port,
                       held_reads[0] + held_reads[1], held_lines[0] + held_lines[1]));
    tb_check(share_faults[port] == 0, $sformatf("port %0d broke the read share %0d times, first: %s", port,
                                                share_faults[port], share_first[port]));
  endfunction

  function bit reads_answered(int reads_base[PORTS], int count);
    for (int p = 1; p < PORTS; p++) if (env.sb.reads_done[p] - reads_base[p] < count) return 0;
    return 1;
  endfunction

  // ==========================================================================
  // Streams, rates and shares
  // ==========================================================================
  function void memory_timing(int latency, int spread);
    foreach (env.mem[m]) begin
      env.mem[m].r_valid_pct = 100;
      env.mem[m].ar_ready_pct = 100;
      env.mem[m].r_latency = latency;
      env.mem[m].jitter = spread;
      env.mem[m].max_reads_out = 0;
    end
  endfunction

  // 512-byte reads of one port in a region of its own. In phase, every port
  // changes master after eight reads at the same read number. Split, ports 1
  // and 3 start on the other master. Alternating, each read changes master.
  // One master keeps every read on m_axi0. Page alternating changes master
  // every read, each at a random DW offset in its page. Page spread changes
  // master every read too, at the evenly spread block offsets.
  function void queue_reads(int port, int count, bit [63:0] region, bit unaligned, int kind);
    for (int n = 0; n < count; n++) begin
      bit [63:0] addr;
      trv_tlp tlp;
      addr = DMA_BASE + (64'(port) << 24) + region;
      if (kind == PAGE_ALTERNATE || kind == PAGE_SPREAD) addr += page_read(port, n, kind == PAGE_SPREAD);
      else if (kind == ALTERNATE) addr += 64'(n) * 64'h1000 + 64'(n / 2 % 8) * 64'h200;
      else if (kind == ONE_MASTER) addr += 64'(n / 8) * 64'h2000 + 64'(n % 8) * 64'h200;
      else addr += 64'(n) * 64'h200;
      if (kind == SPLIT) addr += 64'(port % 2) << 12;
      if (unaligned && kind != PAGE_ALTERNATE && kind != PAGE_SPREAD) begin
        addr += 64'(4 * rand_range(1, 15));
        if (addr[11:0] > 12'hE00) addr = {addr[63:12], 12'hE00} - 64'(4 * rand_range(1, 15));
      end
      tlp = trv_tlp::mem_read(addr, 512, device_rid(port), env.tag(port));
      tag_master[port][int'(tlp.tag)].push_back(int'(addr[12]));
      tag_lines[port][int'(tlp.tag)].push_back(int'(((addr + 64'd575) >> 6) - (addr >> 6)));
      mix.add(port, tlp);
      env.ib_send(port, tlp);
    end
  endfunction

  // Offset of read n of a page alternating or spread stream, ports 1 and 3
  // starting on m_axi1
  static function bit [63:0] page_read(int port, int n, bit spread = 0);
    bit [63:0] offset;
    if (spread) begin
      offset = 64'(rand_range(0, SPREAD_BLOCKS - 1)) * 64'h200;
      offset += 64'(4 * rand_range(1, 15));
    end else offset = 64'(4 * rand_range(0, PAGE_LAST_DW));
    return 64'(n) * 64'h1000 + (64'(port % 2) << 12) + offset;
  endfunction

  // Completion beats of each port between its FIRST and LAST read answered,
  // or over SPAN cycles after WARM_UP from the call, against its link beat
  // slots. The reads must be queued in the cycle of the call.
  task measure(string name, bit [PORTS-1:0] ports, int reads_base[PORTS], int limit,
               output real rate[PORTS], output longint window_end, input bit by_cycles = 0);
    longint beats_start[PORTS];
    longint beats_end[PORTS];
    longint window_start[PORTS];
    longint window_stop[PORTS];
    bit [PORTS-1:0] started;
    bit [PORTS-1:0] sampled;
    longint common_start;
    longint common_stop;
    longint r_start[MASTERS];
    longint traffic_start;
    int waited;

    traffic_start = cycle;
    waited = 0;
    common_start = 0;
    common_stop = 0;
    foreach (r_busy[m]) r_busy[m] = 0.0;
    while ((sampled & ports) != ports && waited < limit) begin
      env.cycles(1);
      waited++;
      for (int p = 0; p < PORTS; p++) begin
        int done;
        bit opening;
        bit closing;
        done = env.sb.reads_done[p] - reads_base[p];
        if (by_cycles) begin
          opening = cycle >= traffic_start + WARM_UP;
          closing = cycle >= traffic_start + WARM_UP + SPAN;
        end else begin
          opening = done >= FIRST;
          closing = done >= LAST;
        end
        if (opening && !started[p]) begin
          started[p] = 1;
          window_start[p] = cycle;
          beats_start[p] = env.dll[p].tx_beats_total;
        end
        if (closing && !sampled[p]) begin
          sampled[p] = 1;
          window_stop[p] = cycle;
          beats_end[p] = env.dll[p].tx_beats_total;

          // A drive that ran out of reads inside the window would lower its rate
          if (by_cycles && ports[p])
            tb_check(!env.dll[p].rx_idle(), $sformatf("%s: port %0d had no read left to send when its window closed",
                                                      name, p));
        end
      end

      // R channels while every measured port is inside its window
      if (common_start == 0 && (started & ports) == ports) begin
        common_start = cycle;
        foreach (env.mem[m]) r_start[m] = env.mem[m].r_beats;
      end
      if (common_start != 0 && common_stop == 0 && (sampled & ports) != 0) begin
        common_stop = cycle;
        foreach (env.mem[m])
          if (common_stop > common_start)
            r_busy[m] = 100.0 * real'(env.mem[m].r_beats - r_start[m]) / real'(common_stop - common_start);
      end
    end
    tb_check((sampled & ports) == ports, $sformatf("%s: reads of ports %b never reached %0d answered",
                                                   name, ports & ~sampled, LAST));
    window_end = 0;
    for (int p = 0; p < PORTS; p++) begin
      rate[p] = 0.0;
      if (!sampled[p]) continue;
      rate[p] = 100.0 * real'(beats_end[p] - beats_start[p]) * BEAT_CYCLES /
          real'(window_stop[p] - window_start[p]);
      if (ports[p] && window_stop[p] > window_end) window_end = window_stop[p];
    end
  endtask

  function void report_rates(string name, bit [PORTS-1:0] ports, int mps[PORTS], bit unaligned,
                             real rate[PORTS], string target);
    string suffix;
    suffix = "";
    if (unaligned) suffix = "_unaligned";
    mix.report(name);
    for (int p = 0; p < PORTS; p++) begin
      if (!ports[p]) continue;
      figure($sformatf("%s.p%0d_mps%0d%s", name, p, 128 << mps[p], suffix),
             rate[p], "percent", target);
      tb_check(rate[p] >= TARGET, $sformatf("port %0d completions at %0.1f %% of its link beat slots",
                                            p, rate[p]));
    end
  endfunction

  // Every AR is checked against the share rule as it is accepted (see
  // check_share). Reads are counted from AR to the last R beat and lines as
  // R beats, so these are lower bounds of what the block holds.
  function void report_shares(string name, int port);
    for (int p = 0; p < PORTS; p++)
      tb_check(share_faults[p] == 0, $sformatf("port %0d broke the read share %0d times, first: %s", p,
                                               share_faults[p], share_first[p]));
    foreach (reads_peak[m]) begin
      int most;
      most = 0;
      for (int p = 0; p < PORTS; p++) if (reads_peak[m][p] > reads_peak[m][most]) most = p;
      if (port >= 0) most = port;
      figure($sformatf("%s.p%0d_reads_peak_m%0d", name, most, m), real'(reads_peak[m][most]), "reads",
             $sformatf("(share %0d, total %0d, %0d ARs past the share)", PORT_READS, TOTAL_READS,
                       past_share[m][most]));
      figure($sformatf("%s.p%0d_lines_peak_m%0d", name, most, m), real'(lines_peak[m][most]), "lines",
             $sformatf("(share %0d, total %0d)", PORT_LINES, TOTAL_LINES));
    end
    begin
      int most;
      most = 0;
      for (int p = 0; p < PORTS; p++) if (total_reads_peak[p] > total_reads_peak[most]) most = p;
      if (port >= 0) most = port;
      figure($sformatf("%s.p%0d_reads_peak_total", name, most), real'(total_reads_peak[most]), "reads",
             $sformatf("(%0d lines, total %0d reads and %0d lines)", total_lines_peak[most], TOTAL_READS,
                       TOTAL_LINES));
    end
  endfunction

  // An AR that takes its port past the share of a master must come while the
  // port holds nothing of the other master and its link may be fast. The
  // port's total and the master's limits hold for every AR.
  function void check_share(int master, int port);
    int other;
    int reads;
    int lines;
    int master_reads;
    int master_lines;
    other = 1 - master;
    reads = reads_out[0][port] + reads_out[1][port];
    lines = lines_out[0][port] + lines_out[1][port];
    if (reads > total_reads_peak[port]) total_reads_peak[port] = reads;
    if (lines > total_lines_peak[port]) total_lines_peak[port] = lines;
    if (reads > TOTAL_READS || lines > TOTAL_LINES)
      share_fault(port, $sformatf("%0d reads and %0d lines of both masters", reads, lines));
    master_reads = 0;
    master_lines = 0;
    for (int p = 0; p < PORTS; p++) begin
      master_reads += reads_out[master][p];
      master_lines += lines_out[master][p];
    end
    if (master_reads > MASTER_READS || master_lines > MASTER_LINES)
      share_fault(port, $sformatf("m_axi%0d at %0d reads and %0d lines", master, master_reads, master_lines));
    if (reads_out[master][port] <= PORT_READS && lines_out[master][port] <= PORT_LINES) return;
    past_share[master][port]++;
    if (reads_before(other, port, cycle - AR_SKEW) > 0)
      share_fault(port, $sformatf("%0d reads of m_axi%0d while holding reads of m_axi%0d",
                                  reads_out[master][port], master, other));
    else if (surely_slow(port))
      share_fault(port, $sformatf("%0d reads of m_axi%0d while its link was slow", reads_out[master][port],
                                  master));
    else past_share_ok[master][port] = 1;
  endfunction

  function void share_fault(int port, string what);
    if (share_faults[port] == 0) share_first[port] = $sformatf("%s at cycle %0d", what, cycle);
    share_faults[port]++;
  endfunction

  // Reads of a port outstanding on a master whose AR came by a given cycle
  function int reads_before(int master, int port, longint limit);
    int count;
    count = 0;
    foreach (ar_port[master][id])
      foreach (ar_port[master][id][k])
        if (ar_port[master][id][k] == port && ar_cycle[master][id][k] <= limit) count++;
    return count;
  endfunction

  // Slow for certain: not running, or before a window can have seen 128
  // beats taken (of which staging may keep 32 from the pins), or held for
  // two windows while data waits in the reorder buffer
  function bit surely_slow(int port);
    if (disabled_from[port] != 0 && cycle >= disabled_from[port] + AR_SKEW) return 1;
    if (env.dll[port].tx_beats_total - beats_at_enable[port] < longint'(FAST_BEATS - STAGING_BEATS)) return 1;
    return held_link[port] >= STOP_CYCLES;
  endfunction

  // ==========================================================================
  // Pin monitor
  // ==========================================================================
  task start_monitor();
    if (monitor_started) return;
    monitor_started = 1;
    ctn.start_monitor();
    fork
      monitor();
    join_none
  endtask

  task monitor();
    forever begin
      @(posedge env.clock_vif.clk);
      foreach (env.mem[m]) begin
        virtual trv_mem_if vif;
        vif = env.mem[m].vif;
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
          int port;
          int lines;
          port = port_of(vif.aruser);
          lines = int'(vif.arlen) + 1;
          ar_port[m][int'(vif.arid)].push_back(port);
          ar_lines[m][int'(vif.arid)].push_back(lines);
          ar_cycle[m][int'(vif.arid)].push_back(cycle);
          if (port >= 0) begin
            ar_total[m][port]++;
            ar_lines_total[m][port] += lines;
            reads_out[m][port]++;
            lines_out[m][port] += lines;
            if (reads_out[m][port] > reads_peak[m][port]) reads_peak[m][port] = reads_out[m][port];
            if (lines_out[m][port] > lines_peak[m][port]) lines_peak[m][port] = lines_out[m][port];
            check_share(m, port);
          end
        end
        if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1 &&
            ar_port[m][int'(vif.rid)].size() > 0) begin
          int port;
          int lines;
          port = ar_port[m][int'(vif.rid)].pop_front();
          lines = ar_lines[m][int'(vif.rid)].pop_front();
          void'(ar_cycle[m][int'(vif.rid)].pop_front());
          if (port >= 0) begin
            reads_out[m][port]--;
            lines_out[m][port] -= lines;
            returned[port]++;
          end
        end
      end
      foreach (env.dll[p]) begin
        if (first_tx_valid[p] == 0 && env.dll[p].vif.tx_valid === 1'b1) first_tx_valid[p] = cycle;
        watch_link(p);
      end
    end
  endtask

  // Enable, hold and answered reads of one port's link
  function void watch_link(int port);
    virtual trv_dll_if vif;
    bit taken;
    vif = env.dll[port].vif;
    // Reads dropped by a containment are never answered at the pins
    if (vif.link_disable === 1'b1) begin
      if (disabled_from[port] == 0) disabled_from[port] = cycle;
      beats_at_enable[port] = env.dll[port].tx_beats_total;
      returned[port] = env.sb.reads_done[port];
    end else disabled_from[port] = 0;
    taken = vif.tx_valid === 1'b1 && vif.tx_ready === 1'b1;
    if (taken) held_link[port] = 0;
    else if (returned[port] - env.sb.reads_done[port] > STAGED_READS) held_link[port]++;
    else held_link[port] = 0;

    // The last completion of a read carries a byte count within its length
    if (taken && vif.tx_sop === 1'b1) begin
      bit [31:0] dw0;
      bit [31:0] dw1;
      int bytes;
      dw0 = vif.tx_data[31:0];
      dw1 = vif.tx_data[63:32];
      bytes = (dw0[9:0] == 0) ? 4096 : 4 * int'(dw0[9:0]);
      cpl_open[port] = (dw0[28:24] == 5'b01010) &&
          (!dw0[30] || (dw1[11:0] != 0 && int'(dw1[11:0]) <= bytes));
      cpl_tag[port] = vif.tx_data[79:72];
    end
    if (taken && vif.tx_eop === 1'b1 && cpl_open[port]) begin
      cpl_open[port] = 0;
      if (vif.tx_nullify !== 1'b1 && tag_master[port][int'(cpl_tag[port])].size() > 0) begin
        int master;
        master = tag_master[port][int'(cpl_tag[port])].pop_front();
        cpl_reads[master][port]++;
        cpl_lines[master][port] += tag_lines[port][int'(cpl_tag[port])].pop_front();
      end
    end
  endfunction

  static function int port_of(bit [15:0] requester);
    for (int p = 0; p < PORTS; p++)
      if (requester[15:8] >= sec_bus(p) && requester[15:8] <= sub_bus(p)) return p;
    return -1;
  endfunction
endclass

// ============================================================================
// trv_tb_tests.svh : top-level tests
// ============================================================================

class trv_tests;
  trv_env env;
  int     budget;

  function new(trv_env env_handle);
    env = env_handle;
  endfunction

  // Cycle budget of each test for the watchdog
  static function int budget_of(string name);
    case (name)
      "bringup":                return 30000;
      "ib_write":               return 150000;
      "ib_write_no_ro_relaxed": return 100000;
      "ib_write_no_ro_default": return 200000;
      "ib_read":                return 150000;
      "ob_write":               return 80000;
      "ob_read":                return 80000;
      "ecam_hdr":               return 60000;
      "r13_unaligned_mix":      return 150000;
      default: begin
        if (name.len() >= 12 && name.substr(0, 11) == "ib_read_rate") return 150000;
        return area_budget(name);
      end
    endcase
  endfunction

  // Tests kept in the area files
  static function int area_budget(string name);
    int cycles;
    cycles = trv_tests_rand::budget_of(name);
    if (cycles == 0) cycles = trv_tests_ord::budget_of(name);
    if (cycles == 0) cycles = trv_tests_out::budget_of(name);
    if (cycles == 0) cycles = trv_tests_ctn::budget_of(name);
    if (cycles == 0) cycles = trv_tests_dr::budget_of(name);
    if (cycles == 0) cycles = trv_tests_mut::budget_of(name);
    if (cycles == 0) cycles = trv_tests_rd::budget_of(name);
    if (cycles == 0) cycles = trv_tests_cov::budget_of(name);
    if (cycles == 0) cycles = trv_tests_ctn2::budget_of(name);
    if (cycles == 0) cycles = trv_tests_rd2::budget_of(name);
    if (cycles == 0) cycles = trv_tests_cr::budget_of(name);
    if (cycles == 0) cycles = trv_tests_ctn3::budget_of(name);
    if (cycles == 0) cycles = trv_tests_share::budget_of(name);
    if (cycles == 0) cycles = trv_tests_probe::budget_of(name);
    if (cycles == 0) cycles = trv_tests_hung::budget_of(name);
    if (cycles == 0) cycles = trv_tests_hung2::budget_of(name);
    if (cycles == 0) cycles = trv_tests_hung3::budget_of(name);
    if (cycles == 0) cycles = trv_tests_ctn4::budget_of(name);
    if (cycles == 0) cycles = trv_tests_side::budget_of(name);
    if (cycles == 0) cycles = trv_tests_rx::budget_of(name);
    if (cycles == 0) cycles = trv_tests_tx::budget_of(name);
    if (cycles == 0) cycles = trv_tests_rate::budget_of(name);
    return (cycles == 0) ? 1000 : cycles;
  endfunction

  task run_area(string name);
    trv_tests_ord ord_tests;
    trv_tests_out out_tests;
    trv_tests_ctn ctn_tests;
    trv_tests_rand rand_tests;
    trv_tests_dr dr_tests;
    trv_tests_rd rd_tests;
    trv_tests_ctn2 ctn2_tests;
    trv_tests_rd2 rd2_tests;
    bit handled;
    rand_tests = new(env);
    ord_tests = new(env);
    out_tests = new(env);
    ctn_tests = new(env);
    dr_tests = new(env);
    rd_tests = new(env);
    ctn2_tests = new(env);
    rd2_tests = new(env);
    rand_tests.run(name, handled);
    if (!handled) ord_tests.run(name, handled);
    if (!handled) out_tests.run(name, handled);
    if (!handled) ctn_tests.run(name, handled);
    if (!handled) dr_tests.run(name, handled);
    if (!handled) trv_tests_mut::dispatch(env, name, handled);
    if (!handled) rd_tests.run(name, handled);
    if (!handled) trv_tests_cov::dispatch(env, name, handled);
    if (!handled) ctn2_tests.run(name, handled);
    if (!handled) rd2_tests.run(name, handled);
    if (!handled) trv_tests_cr::dispatch(env, name, handled);
    if (!handled) trv_tests_ctn3::dispatch(env, name, handled);
    if (!handled) trv_tests_share::dispatch(env, name, handled);
    if (!handled) trv_tests_probe::dispatch(env, name, handled);
    if (!handled) trv_tests_hung::dispatch(env, name, handled);
    if (!handled) trv_tests_hung2::dispatch(env, name, handled);
    if (!handled) trv_tests_hung3::dispatch(env, name, handled);
    if (!handled) trv_tests_ctn4::dispatch(env, name, handled);
    if (!handled) trv_tests_side::dispatch(env, name, handled);
    if (!handled) trv_tests_rx::dispatch(env, name, handled);
    if (!handled) trv_tests_tx::dispatch(env, name, handled);
    if (!handled) trv_tests_rate::dispatch(env, name, handled);
    if (!handled) tb_error($sformatf("no test named %s", name));
  endtask

  task run(string name);
    case (name)
      "bringup":                bringup();
      "ib_write":               ib_write();
      "ib_write_no_ro_relaxed": ib_write_no_ro(1);
      "ib_write_no_ro_default": ib_write_no_ro(0);
      "ib_read":                ib_read();
      "ob_write":               ob_write();
      "ob_read":                ob_read();
      "ecam_hdr":               ecam_hdr();
      "r13_unaligned_mix":      r13_unaligned_mix();
      "dr08_slow_port_reads":   slow_port_demand(name);
      default: begin
        if (name.len() >= 12 && name.substr(0, 11) == "ib_read_rate") ib_read_rate(name);
        else run_area(name);
      end
    endcase
  endtask

  // ==========================================================================
  // bringup
  // ==========================================================================
  task bringup();
    longint start_cycle;
    longint took;
    bit [31:0] value;
    bit error;
    trv_port_regs scratch;

    // Identification, the first read in the first cycle after reset
    env.apb.access(0, 16'(REG_BLOCK_ID), 0, 4'h0, value, error, 1);
    tb_check(value == 32'h5452_5643 && !error,
             $sformatf("BLOCK_ID read in the first cycle after reset gives %08x", value));
    env.reg_expect(REG_BLOCK_ID, 32'h5452_5643, "BLOCK_ID");
    env.reg_expect(REG_VERSION, 32'h0100_0004, "VERSION");
    env.reg_write(REG_BLOCK_ID, 32'h0, 1);
    env.reg_read('h0FFC, value, 1);
    tb_check(value == 0, "unmapped global address reads non-zero");
    env.reg_read(port_reg(PORTS, 0), value, 1);

    // Reset state of every port
    for (int p = 0; p < PORTS; p++) begin
      tb_check(env.dll[p].vif.link_disable === 1'b1, $sformatf("port %0d link_disable low after reset", p));
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h0, $sformatf("port %0d LINK_STATUS", p));
      env.reg_expect(port_reg(p, REG_LINK_CTRL), 32'h0, $sformatf("port %0d LINK_CTRL", p));
      foreach (CONFIG_REGS[i]) begin
        env.reg_expect(port_reg(p, CONFIG_REGS[i]), env.model.shadow[p].read(CONFIG_REGS[i]),
                       $sformatf("port %0d shadow %03x reset", p, CONFIG_REGS[i]));
        env.reg_expect(port_reg(p, CONFIG_REGS[i] + REG_ACTIVE),
                       env.model.active[p].read(CONFIG_REGS[i]),
                       $sformatf("port %0d active %03x reset", p, CONFIG_REGS[i]));
      end
    end

    // Shadow registers take writes, the active set waits for a commit
    scratch = new();
    for (int p = 0; p < PORTS; p++) begin
      foreach (CONFIG_REGS[i]) begin
        bit [31:0] random_value;
        random_value = $urandom;
        env.reg_write(port_reg(p, CONFIG_REGS[i]), random_value);
        scratch.write(CONFIG_REGS[i], random_value);
        env.reg_expect(port_reg(p, CONFIG_REGS[i]), scratch.read(CONFIG_REGS[i]),
                       $sformatf("port %0d shadow %03x", p, CONFIG_REGS[i]));
        env.reg_expect(port_reg(p, CONFIG_REGS[i] + REG_ACTIVE),
                       env.model.active[p].read(CONFIG_REGS[i]),
                       $sformatf("port %0d active %03x before commit", p, CONFIG_REGS[i]));
      end
      env.reg_write(port_reg(p, CONFIG_REGS[0] + REG_ACTIVE), 32'h0, 1);
    end

    // Test configuration, port 3 committed with its link down
    env.reg_write(REG_ECAM_BASE, 32'(ECAM_BASE_REG));
    env.reg_expect(REG_ECAM_BASE, 32'(ECAM_BASE_REG), "ECAM_BASE");
    for (int p = 0; p < PORTS; p++) env.configure_port(p);
    env.commit(4'b1000, took);
    env.reg_expect(port_reg(3, REG_LINK_STATUS), 32'h0, "port 3 LINK_STATUS after commit, link down");
    foreach (CONFIG_REGS[i])
      env.reg_expect(port_reg(3, CONFIG_REGS[i] + REG_ACTIVE), env.model.shadow[3].read(CONFIG_REGS[i]),
                     $sformatf("port 3 active %03x after commit", CONFIG_REGS[i]));

    // Link enable, link up, commit
    start_cycle = cycle;
    for (int p = 0; p < PORTS; p++) env.reg_write(port_reg(p, REG_LINK_CTRL), 32'd1);
    env.cycles(4);
    for (int p = 0; p < PORTS; p++)
      tb_check(env.dll[p].vif.link_disable === 1'b0, $sformatf("port %0d link_disable high after EN", p));
    for (int p = 0; p < PORTS; p++) env.wait_link(p, 1);
    figure("bringup.enable_to_link_up", real'(cycle - start_cycle), "cycles", "(model delay 40)");
    env.cycles(8);
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < 4; c++)
        tb_check(env.dll[p].credits_free(c) == longint'(ADVERTISED[c]),
                 $sformatf("port %0d advertises %0d credits of class %0d, expected %0d", p,
                           env.dll[p].credits_free(c), c, ADVERTISED[c]));
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h01, $sformatf("port %0d LINK_STATUS up", p),
                     32'h31);
    end
    env.commit(4'b1111, took);
    figure("bringup.commit", real'(took), "cycles", "(APB write to COMMIT clear)");
    for (int p = 0; p < PORTS; p++) begin
      env.reg_expect(port_reg(p, REG_LINK_STATUS), 32'h11, $sformatf("port %0d RUNNING", p), 32'h31);
      foreach (CONFIG_REGS[i])
        env.reg_expect(port_reg(p, CONFIG_REGS[i] + REG_ACTIVE), env.model.shadow[p].read(CONFIG_REGS[i]),
                       $sformatf("port %0d active %03x after commit", p, CONFIG_REGS[i]));
      tb_check(env.dll[p].vif.link_disable === 1'b0, $sformatf("port %0d link_disable high", p));
      tb_check(env.dll[p].vif.irq_err === 1'b0, $sformatf("port %0d irq_err high", p));
      env.reg_expect(port_reg(p, REG_ERR_STATUS), 32'h0, $sformatf("port %0d ERR_STATUS", p));
    end
    env.reg_expect(REG_COMMIT, 32'h0, "COMMIT after commit");
  endtask

  // ==========================================================================
  // ib_write
  // ==========================================================================
  task ib_write();
    trv_tlp golden[$];
    trv_tlp built;
    string names[3];
    bit [63:0] addrs[3];
    int seeds[3];
    real busy[MASTERS];
    int mps[PORTS];

    // A 256-byte write that starts off a DW boundary carries 65 DW, so these
    // ports take 512-byte payloads.
    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);

    // Golden images on port 0, and the encoder checked against them
    names = '{"ib_mwr_256_aligned.hex", "ib_mwr_256_unaligned.hex", "ib_mwr_256_3dw.hex"};
    addrs = '{64'h1_0000_1000, 64'h1_0000_2013, 64'h1000_3040};
    seeds = '{'h11, 'h22, 'h33};
    foreach (names[i]) begin
      env.load_tlps(names[i], golden);
      if (golden.size() == 0) continue;
      built = trv_tlp::mem_write(addrs[i], pattern(seeds[i], 256), device_rid(0));
      env.check_encoder(names[i], built, golden[0]);
      env.ib_send(0, golden[0]);
    end

    // Aligned and unaligned 256-byte writes from every port to both masters
    for (int p = 0; p < PORTS; p++) begin
      for (int m = 0; m < MASTERS; m++) begin
        bit [63:0] base;
        base = DMA_BASE + (64'(p) << 24) + 64'h10_0000 + (64'(m) << 12);
        env.ib_send(p, trv_tlp::mem_write(base, pattern(16 * p + m, 256), device_rid(p)));
        env.ib_send(p, trv_tlp::mem_write(base + 64'h2000 + 64'h25, pattern(16 * p + m + 8, 256),
                                          device_rid(p)));
        env.ib_send(p, trv_tlp::mem_write(DMA_BASE_32 + (64'(p) << 20) + (64'(m) << 12) + 64'h7,
                                          pattern(p + m, 5), device_rid(p)));
      end
    end
    env.drain(40000);

    // Random sizes and alignments, some with RO, both masters
    for (int n = 0; n < 60; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] addr;
        int size;
        size = rand_range(1, 256);
        addr = DMA_BASE + (64'(p) << 24) + 64'h20_0000 + 64'(n) * 64'h1000 + 64'(rand_range(0, 4096 - size));
        env.ib_send(p, trv_tlp::mem_write(addr, pattern(n + p, size), device_rid(p),
                                          env.tag(p), chance(30) ? 3'b010 : 3'b000));
      end
    end
    env.drain(60000);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);

    // Throughput with RO set in the default mode
    measure_write_rate("ib_write", 200, 3'b010, 0, busy);
    foreach (busy[m])
      tb_check(busy[m] >= 90.0, $sformatf("W channel of m_axi%0d busy %0.1f %%", m, busy[m]));
  endtask

  // ==========================================================================
  // ib_write_no_ro_relaxed and ib_write_no_ro_default
  // ==========================================================================
  task ib_write_no_ro(bit relaxed);
    int mps[PORTS];
    real busy[MASTERS];
    longint took;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    if (relaxed) begin
      for (int p = 0; p < PORTS; p++) env.configure_port(p, 2, 0, 1);
      env.commit(4'b1111, took);
      measure_write_rate("ib_write_no_ro_relaxed", 200, 3'b000, 0, busy);
      foreach (busy[m])
        tb_check(busy[m] >= 90.0, $sformatf("W channel of m_axi%0d busy %0.1f %% in relaxed mode",
                                            m, busy[m]));
      return;
    end

    // Every write changes master, so each one waits for the B of the one before
    measure_write_rate("ib_write_no_ro_default", 40, 3'b000, 0, busy);
    foreach (busy[m])
      tb_check(busy[m] >= 90.0, $sformatf("W channel of m_axi%0d busy %0.1f %% without RO", m,
                                          busy[m]));

    // Sequential writes change master once per 4 KB
    measure_write_rate("ib_write_no_ro_default_sequential", 160, 3'b000, 1, busy);
    foreach (busy[m])
      tb_check(busy[m] >= 90.0, $sformatf("W channel of m_axi%0d busy %0.1f %% without RO, sequential",
                                          m, busy[m]));
  endtask

  // Every port offers 256-byte writes at link rate, with B returned after 300
  // to 360 cycles and out of order. W beats of each master are counted from
  // the cycle every port has sent a fifth of its writes to the cycle the first
  // port has sent four fifths, so all four ports offer load over the window.
  task measure_write_rate(string name, int count, bit [2:0] attr, bit sequential,
                          output real busy[MASTERS]);
    int sent_base[PORTS];
    longint w_start[MASTERS];
    longint window_start;
    longint window_end;
    int waited;
    string target;

    foreach (env.mem[m]) begin
      env.mem[m].aw_ready_pct = 100;
      env.mem[m].w_ready_pct = 100;
      env.mem[m].b_valid_pct = 100;
      env.mem[m].b_latency = 300;
      env.mem[m].max_writes_out = 0;
    end
    for (int p = 0; p < PORTS; p++) sent_base[p] = env.dll[p].rx_sent.size();
    for (int n = 0; n < count; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] addr;
        addr = DMA_BASE + (64'(p) << 24);
        if (sequential) addr += 64'hC0_0000 + 64'(n) * 64'h100 + (64'(p % 2) << 12);
        else addr += 64'h80_0000 + 64'(n) * 64'h1000 + 64'(n % 16) * 64'h100;
        env.ib_send(p, trv_tlp::mem_write(addr, pattern(n + p, 256), device_rid(p), env.tag(p),
                                          attr));
      end
    end

    // Window over which every port is still offering writes
    window_start = 0;
    window_end = 0;
    waited = 0;
    while (window_end == 0 && waited < 400000) begin
      int least;
      int most;
      env.cycles(1);
      waited++;
      least = count;
      most = 0;
      for (int p = 0; p < PORTS; p++) begin
        int sent;
        sent = env.dll[p].rx_sent.size() - sent_base[p];
        if (sent < least) least = sent;
        if (sent > most) most = sent;
      end
      if (window_start == 0 && least >= count / 5) begin
        window_start = cycle;
        foreach (env.mem[m]) w_start[m] = env.mem[m].w_beats;
      end
      if (window_start != 0 && most >= 4 * count / 5) begin
        window_end = cycle;
        foreach (env.mem[m]) busy[m] = 100.0 * real'(env.mem[m].w_beats - w_start[m]) /
            real'(window_end - window_start);
      end
    end
    tb_check(window_end > window_start, $sformatf("%s: no window with every port offering writes",
                                                  name));
    $display("%s: window of %0d cycles from cycle %0d, W beats %0d and %0d", name,
             window_end - window_start, window_start, longint'(busy[0] * real'(window_end - window_start) / 100.0),
             longint'(busy[1] * real'(window_end - window_start) / 100.0));
    env.drain(100000);

    target = (attr[1] || name == "ib_write_no_ro_relaxed") ? "(target at least 90)" :
        "(target at least 90, one B latency per change of master)";
    foreach (env.mem[m]) begin
      figure($sformatf("%s.w_busy_m%0d", name, m), busy[m], "percent", target);
      figure($sformatf("%s.max_writes_out_m%0d", name, m), real'(env.mem[m].max_writes_out),
             "writes", "(limit 128)");
    end
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // ib_read
  // ==========================================================================
  task ib_read();
    trv_tlp golden[$];
    trv_tlp golden_cpls[$];
    trv_tlp model_cpls[$];
    string reads[3];
    string cpls[3];
    bit [63:0] addrs[3];
    int sizes[3];
    bit [7:0] tags[3];
    int mps[PORTS];
    bit rcb[PORTS];

    mps = '{1, 2, 2, 1};
    rcb = '{0, 1, 0, 1};
    env.bring_up(4'b1111, mps, rcb);

    // Golden reads on port 0, completions from the model against cocotbext-pcie
    reads = '{"ib_mrd_64.hex", "ib_mrd_512.hex", "ib_mrd_512_unaligned.hex"};
    cpls = '{"ib_cpld_64.hex", "ib_cpld_512.hex", "ib_cpld_512_unaligned.hex"};
    addrs = '{64'h1_0000_3000, 64'h1_0000_4000, 64'h1_0000_5010};
    sizes = '{64, 512, 512};
    tags = '{8'h05, 8'h06, 8'h07};
    foreach (reads[i]) begin
      env.load_tlps(reads[i], golden);
      env.load_tlps(cpls[i], golden_cpls);
      if (golden.size() == 0) continue;
      env.check_encoder(reads[i], trv_tlp::mem_read(addrs[i], sizes[i], device_rid(0), tags[i]),
                        golden[0]);
      env.model.read_completions(0, golden[0], model_cpls);
      tb_check(model_cpls.size() == golden_cpls.size(),
               $sformatf("model gives %0d completions for %s, cocotbext-pcie %0d", model_cpls.size(),
                         reads[i], golden_cpls.size()));
      foreach (golden_cpls[k]) begin
        if (k < model_cpls.size()) env.check_encoder(cpls[i], model_cpls[k], golden_cpls[k]);
      end
      env.ib_send(0, golden[0]);
    end
    env.drain(20000);

    // Sizes from 4 to 512 bytes, aligned and unaligned, every port and master
    for (int p = 0; p < PORTS; p++) begin
      int read_sizes[8];
      read_sizes = '{4, 8, 60, 64, 128, 200, 256, 512};
      foreach (read_sizes[i]) begin
        for (int m = 0; m < MASTERS; m++) begin
          bit [63:0] base;
          base = DMA_BASE + (64'(p) << 24) + 64'h30_0000 + 64'(i) * 64'h2000 + (64'(m) << 12);
          env.ib_send(p, trv_tlp::mem_read(base, read_sizes[i], device_rid(p), env.tag(p)));
          env.ib_send(p, trv_tlp::mem_read(base + 64'h40 + 64'(rand_range(1, 63)),
                                           read_sizes[i] - rand_range(0, 3), device_rid(p),
                                           env.tag(p)));
        end
      end
    end
    env.drain(40000);

    // Read after write on one address, and a zero-length read as a flush
    for (int p = 0; p < PORTS; p++) begin
      bit [63:0] addr;
      addr = DMA_BASE + (64'(p) << 24) + 64'h40_0000 + 64'h1040;
      env.ib_send(p, trv_tlp::mem_write(addr, pattern(99 + p, 128), device_rid(p), env.tag(p)));
      env.ib_send(p, trv_tlp::mem_write(addr + 64'h1000, pattern(77 + p, 64), device_rid(p), env.tag(p)));
      env.ib_send(p, trv_tlp::mem_read(addr + 64'h10, 96, device_rid(p), env.tag(p)));
      env.ib_send(p, trv_tlp::mem_write(addr + 64'h2000, pattern(55 + p, 32), device_rid(p), env.tag(p)));
      env.ib_send(p, trv_tlp::mem_read(addr, 0, device_rid(p), env.tag(p)));
    end
    env.drain(40000);

    // Throughput with the port settings above, aligned reads
    measure_read_rate("ib_read", mps, rcb, 0);
  endtask

  // ==========================================================================
  // ib_read_rate
  // ==========================================================================
  // Maximum payload size code and RCB bit of each port, one mix per variant.
  // Across the three mixes every MPS meets both RCB values.
  static function void rate_mix(int mix, output int mps[PORTS], output bit rcb[PORTS]);
    case (mix)
      1: begin
        mps = '{1, 2, 0, 0};
        rcb = '{1, 0, 1, 0};
      end
      2: begin
        mps = '{2, 0, 1, 1};
        rcb = '{0, 0, 0, 1};
      end
      default: begin
        mps = '{0, 1, 2, 2};
        rcb = '{0, 1, 0, 1};
      end
    endcase
  endfunction

  task ib_read_rate(string name);
    int mps[PORTS];
    bit rcb[PORTS];
    int mix;
    bit unaligned;
    string digits;

    // Variant from the name, plusargs override it
    mix = int'(name.getc(name.len() - 1)) - 48;
    unaligned = name.len() > 22 && name.substr(13, 21) == "unaligned";
    rate_mix(mix, mps, rcb);
    if ($value$plusargs("RATE_MPS=%s", digits) && digits.len() == PORTS)
      foreach (mps[p]) mps[p] = int'(digits.getc(p)) - 48;
    if ($value$plusargs("RATE_RCB=%s", digits) && digits.len() == PORTS)
      foreach (rcb[p]) rcb[p] = digits.getc(p) == "1";
    if ($test$plusargs("RATE_UNALIGNED")) unaligned = 1;

    env.bring_up(4'b1111, mps, rcb);

    // A 2 KB read alone on each port, every line fetched once
    if (name == "ib_read_rate_unaligned_0") begin
      trv_tests_rd rd_tests;
      rd_tests = new(env);
      for (int p = 0; p < PORTS; p++)
        rd_tests.long_read(p, DMA_BASE + (64'(p) << 24) + 64'h4F_0010 + (64'(p % 2) << 12), 2048);
    end
    measure_read_rate(name, mps, rcb, unaligned);
  endtask

  // Unaligned reads at MPS 512, 512, 512 and 256, above what the two R
  // channels carry, measured against the read target all the same. The
  // spread stream runs at RCB 64 on every port.
  task r13_unaligned_mix(string name = "r13_unaligned_mix", int kind = trv_tests_rd::SPLIT);
    int mps[PORTS];
    bit rcb[PORTS];
    mps = '{2, 2, 2, 1};
    rcb = '{0, 1, 0, 1};
    if (kind == trv_tests_rd::PAGE_SPREAD) rcb = '{0, 0, 0, 0};
    env.bring_up(4'b1111, mps, rcb);
    measure_read_rate(name, mps, rcb, 1, kind);
  endtask

  // The slow port test is kept with the design review tests, and its mix
  // is read back from the reads its DLL models sent
  task slow_port_demand(string name);
    trv_read_demand mix;
    run_area(name);
    mix = new(env);
    foreach (env.dll[p]) foreach (env.dll[p].rx_sent[i]) mix.add(p, env.dll[p].rx_sent[i]);
    mix.report("dr08_slow_port");
  endtask

  // Every port streams 512-byte reads as fast as its link and credits take
  // them, with a fixed 400-cycle read latency on both masters. Each port's
  // completion beats are counted between its 60th and 240th read answered,
  // so ramp-up and tail are left out, and compared with its link beat slots.
  // A spread stream is counted over the cycle window of trv_tests_rd instead.
  task measure_read_rate(string name, int mps[PORTS], bit rcb[PORTS], bit unaligned,
                         int kind = trv_tests_rd::SPLIT);
    localparam int READS = 300;
    localparam int FIRST = 60;
    localparam int LAST  = 240;
    longint beats_start[PORTS];
    longint beats_end[PORTS];
    longint window_start[PORTS];
    longint window_end[PORTS];
    int reads_base[PORTS];
    bit [PORTS-1:0] started;
    bit [PORTS-1:0] sampled;
    int jitter;
    int waited;
    int reads;
    bit by_cycles;
    longint traffic_start;
    trv_read_demand mix;

    if (!$value$plusargs("READ_JITTER=%d", jitter)) jitter = 0;
    mix = new(env);
    foreach (env.mem[m]) begin
      env.mem[m].r_valid_pct = 100;
      env.mem[m].ar_ready_pct = 100;
      env.mem[m].r_latency = 400;
      env.mem[m].jitter = jitter;
      env.mem[m].max_reads_out = 0;
    end

    // Sequential 512-byte reads, or reads alternating pages at random or
    // spread offsets, ports 0 and 2 starting on master 0, 1 and 3 on master 1
    by_cycles = kind == trv_tests_rd::PAGE_SPREAD;
    reads = by_cycles ? trv_tests_rd::SPREAD_READS : READS;
    traffic_start = cycle;
    for (int p = 0; p < PORTS; p++) reads_base[p] = env.sb.reads_done[p];
    for (int n = 0; n < reads; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] addr;
        trv_tlp tlp;
        addr = DMA_BASE + (64'(p) << 24) + 64'h50_0000 + 64'(n) * 64'h200 + (64'(p % 2) << 12);
        if (kind == trv_tests_rd::PAGE_ALTERNATE || by_cycles) begin
          addr = DMA_BASE + (64'(p) << 24) + 64'h50_0000 + trv_tests_rd::page_read(p, n, by_cycles);
        end else if (unaligned) begin
          addr += 64'(4 * rand_range(1, 15));
          if (addr[11:0] > 12'hE00) addr = {addr[63:12], 12'hE00} - 64'(4 * rand_range(1, 15));
        end
        tlp = trv_tlp::mem_read(addr, 512, device_rid(p), env.tag(p));
        mix.add(p, tlp);
        env.ib_send(p, tlp);
      end
    end

    waited = 0;
    while (sampled != '1 && waited < 200000) begin
      env.cycles(1);
      waited++;
      for (int p = 0; p < PORTS; p++) begin
        int done;
        bit opening;
        bit closing;
        done = env.sb.reads_done[p] - reads_base[p];
        if (by_cycles) begin
          opening = cycle >= traffic_start + trv_tests_rd::WARM_UP;
          closing = cycle >= traffic_start + trv_tests_rd::WARM_UP + trv_tests_rd::SPAN;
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
          window_end[p] = cycle;
          beats_end[p] = env.dll[p].tx_beats_total;
          if (by_cycles)
            tb_check(!env.dll[p].rx_idle(), $sformatf("%s: port %0d had no read left to send when its window closed",
                                                      name, p));
        end
      end
    end
    tb_check(sampled == '1, $sformatf("%s: reads of ports %b never reached %0d answered", name,
                                      ~sampled, LAST));
    env.drain(60000);

    mix.report(name);
    for (int p = 0; p < PORTS; p++) begin
      real rate;
      string label;
      if (!sampled[p]) continue;
      rate = 100.0 * real'(beats_end[p] - beats_start[p]) * 1.73 /
          real'(window_end[p] - window_start[p]);
      label = $sformatf("%s.p%0d_mps%0d_rcb%0d%s", name, p, 128 << mps[p], rcb[p] ? 128 : 64,
                        unaligned ? "_unaligned" : "");
      figure(label, rate, "percent", "(target at least 90)");
      tb_check(rate >= 90.0, $sformatf("port %0d completions at %0.1f %% of its link beat slots", p,
                                       rate));
    end
    foreach (env.mem[m])
      figure($sformatf("%s.max_reads_out_m%0d", name, m), real'(env.mem[m].max_reads_out), "reads",
             "(limit 64)");
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // ob_write
  // ==========================================================================
  task ob_write();
    trv_tlp golden[$];
    trv_cpu_req req;
    string names[3];
    bit [47:0] addrs[3];
    int sizes[3];
    int seeds[3];
    longint took;

    env.bring_up(4'b0111);
    env.configure_port(3);
    env.commit(4'b1000, took);
    env.sb.keep_log = 1;

    // Golden writes on port 0, one at a time
    names = '{"ob_mwr_64.hex", "ob_mwr_4.hex", "ob_mwr_512.hex"};
    addrs = '{48'h8000_0100, 48'h8000_0204, 48'h40_0000_2000};
    sizes = '{64, 4, 512};
    seeds = '{'h44, 'h55, 'h66};
    foreach (names[i]) begin
      trv_tlp seen[$];
      env.load_tlps(names[i], golden);
      req = trv_cpu_req::make_write(8'(i), addrs[i], pattern(seeds[i], sizes[i]));
      env.cpu_issue(req);
      env.drain(5000);
      seen = env.sb.tx_log[0];
      env.sb.tx_log[0].delete();
      tb_check(seen.size() == golden.size(),
               $sformatf("%s gave %0d TLPs, golden %0d", names[i], seen.size(), golden.size()));
      foreach (golden[k]) begin
        if (k < seen.size()) begin
          string problem;
          problem = compare_dws(seen[k].pack(), golden[k].pack(), 1, 32'h0000_FF00);
          tb_check(problem == "", $sformatf("%s TLP %0d: %s", names[i], k, problem));
        end
      end
      if (seen.size() > 0)
        figure($sformatf("ob_write.aw_to_first_tlp_beat_%0d", sizes[i]),
               real'(seen[0].present_cycle - req.addr_cycle), "cycles", "(golden write, quiet)");
      tb_check(req.resp == `TRV_AXI_RESP_OKAY, $sformatf("%s B response %0d", names[i], req.resp));
    end

    // Random writes to every port's windows with several IDs
    for (int n = 0; n < 120; n++) begin
      int p;
      int size;
      bit [47:0] addr;
      p = rand_range(0, 2);
      size = rand_range(1, 512);
      addr = chance(50) ? 48'(mem_window(p)) : 48'(pref_window(p));
      addr = addr + 48'(n) * 48'h1000 + 48'(rand_range(0, 4096 - size));
      env.cpu_issue(trv_cpu_req::make_write(8'(rand_range(0, 7)), addr, pattern(n, size)));
    end

    // Error answers: decode miss, contained port, FIXED burst
    env.cpu_issue(trv_cpu_req::make_write(8'h20, 48'h7000_0000, pattern(1, 64)));
    env.cpu_issue(trv_cpu_req::make_write(8'h21, 48'(mem_window(3)), pattern(2, 64)));
    req = trv_cpu_req::make_write(8'h22, 48'(mem_window(1)) + 48'h40, pattern(3, 64));
    req.burst = `TRV_AXI_BURST_FIXED;
    env.cpu_issue(req);
    req = trv_cpu_req::make_write(8'h23, 48'(mem_window(1)) + 48'h80, pattern(4, 128));
    req.burst = `TRV_AXI_BURST_FIXED;
    env.cpu_issue(req);
    env.drain(40000);
    env.sb.keep_log = 0;
    for (int p = 0; p < 3; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // ob_read
  // ==========================================================================
  task ob_read();
    trv_tlp golden[$];
    trv_tlp golden_cpl[$];
    trv_cpu_req req;
    longint ar_to_tlp_max;
    longint cpl_to_r_max;
    longint took;
    int waited;

    env.bring_up(4'b0111);
    env.configure_port(3);
    env.commit(4'b1000, took);

    // 4-byte reads answered with the golden completion, quiet system
    env.load_tlps("ob_mrd_4.hex", golden);
    env.load_tlps("ob_cpld_4.hex", golden_cpl);
    env.sb.auto_respond[0] = 0;
    env.cpu.valid_pct = 100;
    env.cpu.ready_pct = 100;
    ar_to_tlp_max = 0;
    cpl_to_r_max = 0;
    for (int n = 0; n < 8 && golden.size() > 0 && golden_cpl.size() > 0; n++) begin
      trv_ob_read read;
      trv_tlp cpl;
      string problem;
      req = trv_cpu_req::make_read(8'h01, 48'h8000_0040, 4);
      env.cpu_issue(req);
      waited = 0;
      while (env.sb.np_seen[0].size() == 0 && waited < 2000) begin
        env.cycles(1);
        waited++;
      end
      if (env.sb.np_seen[0].size() == 0) begin
        tb_error("4-byte s_axi read gave no MRd");
        break;
      end
      read = env.sb.np_seen[0].pop_front();
      problem = compare_dws(read.sent.pack(), golden[0].pack(), 1, 32'h0000_FF00);
      tb_check(problem == "", $sformatf("ob_mrd_4: %s", problem));
      if (read.sent.present_cycle - req.addr_cycle > ar_to_tlp_max)
        ar_to_tlp_max = read.sent.present_cycle - req.addr_cycle;

      env.cycles(rand_range(5, 40));
      cpl = golden_cpl[0].copy();
      cpl.tag = read.sent.tag;
      cpl.data[0] = 8'(cpl.data[0] + n);
      for (int i = 0; i < 4; i++) req.exp_bytes[64'h8000_0040+64'(i)] = cpl.data[i];
      req.exp_resp = `TRV_AXI_RESP_OKAY;
      req.exp_known = 1;
      read.cpl_count = 1;
      env.sb.inject(0, cpl);
      waited = 0;
      while (!req.done && waited < 2000) begin
        env.cycles(1);
        waited++;
      end
      tb_check(req.done, "4-byte s_axi read never answered");
      if (req.done && req.first_resp_cycle - cpl.last_cycle > cpl_to_r_max)
        cpl_to_r_max = req.first_resp_cycle - cpl.last_cycle;
    end
    figure("ob_read.ar_to_first_tlp_beat", real'(ar_to_tlp_max), "cycles", "(target at most 10)");
    figure("ob_read.last_cpl_beat_to_r", real'(cpl_to_r_max), "cycles", "(target at most 8)");
    tb_check(ar_to_tlp_max <= 10, $sformatf("4-byte read took %0d cycles from AR to its MRd",
                                            ar_to_tlp_max));
    tb_check(cpl_to_r_max <= 8, $sformatf("4-byte read took %0d cycles from its completion to R",
                                          cpl_to_r_max));
    env.sb.auto_respond[0] = 1;
    env.cpu.valid_pct = 85;
    env.cpu.ready_pct = 85;

    // 64-byte read above 4 GB against its golden image
    env.sb.keep_log = 1;
    env.load_tlps("ob_mrd_64.hex", golden);
    req = trv_cpu_req::make_read(8'h02, 48'h40_0000_0040, 64);
    env.cpu_issue(req);
    env.drain(5000);
    if (golden.size() > 0 && env.sb.tx_log[0].size() > 0) begin
      string problem;
      problem = compare_dws(env.sb.tx_log[0][0].pack(), golden[0].pack(), 1, 32'h0000_FF00);
      tb_check(problem == "", $sformatf("ob_mrd_64: %s", problem));
    end else tb_error("ob_mrd_64 gave no TLP");
    env.sb.keep_log = 0;

    // Random reads with several IDs, the device splitting completions
    for (int n = 0; n < 150; n++) begin
      int p;
      int size;
      bit [47:0] addr;
      p = rand_range(0, 2);
      size = chance(30) ? 4 : rand_range(1, 512);
      addr = chance(50) ? 48'(mem_window(p)) : 48'(pref_window(p));
      addr = addr + 48'(n) * 48'h1000 + 48'(rand_range(0, 4096 - size));
      if (size <= 4) addr[1:0] = 0;
      env.cpu_issue(trv_cpu_req::make_read(8'(rand_range(0, 7)), addr, size));
    end

    // Error answers: decode miss, contained port, too long, WRAP burst
    env.cpu_issue(trv_cpu_req::make_read(8'h20, 48'h7000_0000, 64));
    env.cpu_issue(trv_cpu_req::make_read(8'h21, 48'(mem_window(3)), 64));
    req = trv_cpu_req::make_read(8'h22, 48'(mem_window(0)), 1024);
    env.cpu_issue(req);
    req = trv_cpu_req::make_read(8'h23, 48'(mem_window(1)), 256);
    req.burst = `TRV_AXI_BURST_WRAP;
    env.cpu_issue(req);
    req = trv_cpu_req::make_read(8'h24, 48'(mem_window(2)) + 48'h100, 128);
    req.burst = `TRV_AXI_BURST_FIXED;
    env.cpu_issue(req);
    env.drain(60000);
    for (int p = 0; p < 3; p++) env.check_credits(p);
  endtask

  // ==========================================================================
  // ecam_hdr
  // ==========================================================================
  task ecam_hdr();
    bit [31:0] golden[$];
    trv_cpu_req req;

    env.bring_up(4'b1111);

    // Model against cocotbext-pcie on the fields that agree
    for (int p = 0; p < PORTS; p++) begin
      env.load_words($sformatf("rp_header_%0d.hex", p), golden, HEADER_DWS);
      if (golden.size() != HEADER_DWS) begin
        tb_error($sformatf("rp_header_%0d.hex holds %0d DW", p, golden.size()));
        continue;
      end
      for (int i = 0; i < HEADER_DWS; i++) begin
        bit [31:0] mask;
        bit [31:0] expected;
        mask = env.model.header_same_mask(4 * i);
        expected = env.model.header_dw(p, 4 * i, 1);
        tb_check((expected & mask) == (golden[i] & mask),
                 $sformatf("port %0d header %02x: model %08x, cocotbext-pcie %08x, mask %08x", p,
                           4 * i, expected, golden[i], mask));
      end
    end

    // Every root port header DW through ECAM, and the space above it
    for (int p = 0; p < PORTS; p++) begin
      for (int offset = 0; offset < 'h100; offset += 4) begin
        req = trv_cpu_req::make_read(8'(p), ECAM_ADDR + (48'(p) << 15) + 48'(offset), 4);
        env.cpu_issue(req);
      end
    end
    env.drain(20000);

    // Functions the block answers itself
    env.cpu_issue(trv_cpu_req::make_read(8'h10, ECAM_ADDR + (48'd4 << 15), 4));
    env.cpu_issue(trv_cpu_req::make_read(8'h10, ECAM_ADDR + (48'd31 << 15) + 48'h8, 4));
    env.cpu_issue(trv_cpu_req::make_read(8'h10, ECAM_ADDR + (48'd1 << 12), 4));
    env.cpu_issue(trv_cpu_req::make_read(8'h10, ECAM_ADDR + (48'hF0 << 20), 4));
    env.cpu_issue(trv_cpu_req::make_write(8'h11, ECAM_ADDR + (48'd5 << 15), pattern(3, 4)));

    // Type 0 and Type 1 requests to the devices behind each port
    for (int p = 0; p < PORTS; p++) begin
      bit [47:0] bus_addr;
      bus_addr = ECAM_ADDR + (48'(sec_bus(p)) << 20);
      env.cpu_issue(trv_cpu_req::make_read(8'h20, bus_addr + 48'h10, 4));
      env.cpu_issue(trv_cpu_req::make_read(8'h20, bus_addr + (48'd1 << 15), 4));
      env.cpu_issue(trv_cpu_req::make_read(8'h21, bus_addr + (48'd1 << 20) + (48'd2 << 15) + 48'h4, 4));
      env.cpu_issue(trv_cpu_req::make_write(8'h22, bus_addr + 48'h3C, pattern(p, 4)));
      env.cpu_issue(trv_cpu_req::make_read(8'h20, bus_addr + (48'd1 << 12) + 48'h100, 4));
    end
    env.drain(20000);

    // Header writes reach the shadow registers
    for (int p = 0; p < PORTS; p++) begin
      byte_queue_t line;
      line = '{8'(8'h40 + p), 8'h00, 8'h00, 8'h00};
      env.cpu_issue(trv_cpu_req::make_write(8'h30, ECAM_ADDR + (48'(p) << 15) + 48'h3C, line));
      env.model.shadow[p].int_line = 8'(8'h40 + p);
    end
    env.drain(5000);
    for (int p = 0; p < PORTS; p++)
      env.cpu_issue(trv_cpu_req::make_read(8'h31, ECAM_ADDR + (48'(p) << 15) + 48'h3C, 4));
    env.drain(5000);
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  static function byte_queue_t pattern(int seed, int count);
    byte_queue_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(pattern_byte(seed, i));
    return bytes;
  endfunction
endclass

// ============================================================================
// trv_tb_tests_share.svh : read issue by link credit
// ============================================================================

class trv_tests_share extends trv_tests_rd;
  // Link credit limits of a port, in link beats
  localparam int CREDIT_MAX   = 255;
  localparam int CREDIT_MIN   = -1024;

  // Port 0 holds m_tx_ready low this long, and reads alone before that
  localparam int HOLD_CYCLES  = 4000;
  localparam int ALONE_CYCLES = 1500;

  // Reads of each port, and the link beats of a 512-byte read at MPS 512
  localparam int WIDE_READS   = 64;
  localparam int WIDE_BEATS   = 9;
  localparam int SMALL_READS  = 1800;
  localparam int SMALL_BYTES  = 64;

  // Short enough that the small reads of a port stay within its share
  localparam int LATENCY      = 40;

  // Hold stages, registered eligibility, AR queue and round robin
  localparam int ISSUE_SLACK  = 64;

  function new(trv_env env_handle);
    super.new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "rd_share_resume": return 100000;
      default:           return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_share tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "rd_share_resume": share_resume();
      default:           handled = 0;
    endcase
  endtask

  // ==========================================================================
  // rd_share_resume
  // ==========================================================================
  // Port 0 takes 512-byte reads until it can hold no more while its link is
  // held. Ports 1 to 3 then stream 64-byte reads that leave their links
  // spare, so their credits stay above zero and port 0 steps down to the
  // lower limit. After the resume port 0 must issue again within the time
  // its link needs for the held completions and for its credit to climb the
  // whole range.
  task share_resume();
    int mps[PORTS];
    int reads_base[PORTS];
    int small_base[PORTS];
    int issued_before;
    int waited;
    longint took;
    longint resumed_at;
    longint dry_at;
    longint first_at;
    longint bound;

    mps = '{2, 2, 2, 2};
    env.bring_up(4'b1111, mps);
    env.reg_write(port_reg(0, REG_TRIG_EN), 32'd0);
    env.commit(4'b0001, took);
    env.reg_write(port_reg(0, REG_ERR_STATUS), 32'h1_FFFF);
    start_monitor();
    memory_timing(LATENCY, 0);
    env.dll[0].tx_hold = 1;

    // Port 0 alone, until it holds its total
    foreach (reads_base[p]) reads_base[p] = env.sb.reads_done[p];
    queue_reads(0, WIDE_READS, 64'h50_0000, 0, ALTERNATE);
    env.cycles(ALONE_CYCLES);
    issued_before = ar_total[0][0] + ar_total[1][0];
    figure("rd_share_resume.p0_reads_held", real'(issued_before), "reads",
           $sformatf("(total %0d)", TOTAL_READS));
    tb_check(issued_before > 0, "port 0 issued no read while it read alone");

    // Small reads of the other ports through the hold and the resume
    foreach (small_base[p]) small_base[p] = env.sb.reads_done[p];
    for (int p = 1; p < PORTS; p++) queue_small_reads(p, SMALL_READS, 64'h60_0000);
    env.cycles(HOLD_CYCLES);
    tb_check(env.sb.reads_done[0] == reads_base[0], "port 0 answered a read with m_tx_ready low");
    for (int p = 1; p < PORTS; p++)
      tb_check(env.sb.reads_done[p] - small_base[p] > 100,
               $sformatf("port %0d answered %0d reads while port 0 was held", p,
                         env.sb.reads_done[p] - small_base[p]));
    tb_check(env.dll[0].vif.link_disable === 1'b0, "port 0 was contained with its triggers off");

    // First read of port 0 issued after the resume
    issued_before = ar_total[0][0] + ar_total[1][0];
    resumed_at = cycle;
    env.dll[0].tx_hold = 0;
    dry_at = 0;
    first_at = 0;
    waited = 0;
    while (first_at == 0 && waited < 20000) begin
      env.cycles(1);
      waited++;
      if (dry_at == 0 && env.sb.reads_done[0] - reads_base[0] >= issued_before) dry_at = cycle;
      if (ar_total[0][0] + ar_total[1][0] > issued_before) first_at = cycle;
    end
    tb_check(first_at != 0, "port 0 issued no read within 20000 cycles of its link resuming");
    if (first_at == 0) return;
    for (int p = 1; p < PORTS; p++)
      tb_check(env.sb.reads_done[p] - small_base[p] < SMALL_READS,
               $sformatf("port %0d ran out of reads before port 0 issued again", p));

    bound = longint'(real'(issued_before * WIDE_BEATS + CREDIT_MAX - CREDIT_MIN) * BEAT_CYCLES) +
        ISSUE_SLACK;
    figure("rd_share_resume.p0_first_read", real'(first_at - resumed_at), "cycles",
           $sformatf("(after the resume, bound %0d for %0d held reads and the credit range)", bound,
                     issued_before));
    figure("rd_share_resume.p0_drain", (dry_at == 0) ? -1.0 : real'(dry_at - resumed_at), "cycles",
           "(held completions sent, -1 if not before the first read)");
    tb_check(first_at - resumed_at <= bound,
             $sformatf("port 0 issued its next read %0d cycles after its link resumed, bound %0d",
                       first_at - resumed_at, bound));

    env.drain(60000);
    report_shares("rd_share_resume", 0);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask

  // Aligned reads of one 64-byte block each, in a region of the port's own
  function void queue_small_reads(int port, int count, bit [63:0] region);
    for (int n = 0; n < count; n++) begin
      bit [63:0] addr;
      trv_tlp tlp;
      addr = DMA_BASE + (64'(port) << 24) + region + 64'(n) * 64'(SMALL_BYTES);
      tlp = trv_tlp::mem_read(addr, SMALL_BYTES, device_rid(port), env.tag(port));
      tag_master[port][int'(tlp.tag)].push_back(int'(addr[12]));
      tag_lines[port][int'(tlp.tag)].push_back(1);
      mix.add(port, tlp);
      env.ib_send(port, tlp);
    end
  endfunction
endclass

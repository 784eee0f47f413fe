// ============================================================================
// trv_tb_tests_cov.svh : tests that reach the test plan cover points
// ============================================================================

class trv_tests_cov;
  trv_env       env;
  trv_tests_ctn ctn;

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env_handle);
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "cov_trigger_containing": return 120000;
      "cov_linkdown_contained": return 60000;
      "cov_stall_containing":   return 120000;
      "cov_ecam_header_write":  return 40000;
      "cov_error_logs":         return 40000;
      "cov_mps_128":            return 60000;
      default:                  return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_cov tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "cov_trigger_containing": trigger_containing();
      "cov_linkdown_contained": linkdown_contained();
      "cov_stall_containing":   stall_containing();
      "cov_ecam_header_write":  ecam_header_write();
      "cov_error_logs":         error_logs();
      "cov_mps_128":            mps_128();
      default:                  handled = 0;
    endcase
  endtask

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  // One-beat TLP that starts the given trigger on port 1
  function trv_tlp trigger_tlp(int kind);
    byte_queue_t bytes;
    case (kind)
      ctn.TRIG_FATAL:    return trv_tlp::message(`TRV_MSG_ERR_FATAL, device_rid(1));
      ctn.TRIG_NONFATAL: return trv_tlp::message(`TRV_MSG_ERR_NONFATAL, device_rid(1));
      default: begin
        // Crosses 4 KB
        for (int i = 0; i < 16; i++) bytes.push_back(8'(i));
        return trv_tlp::mem_write(DMA_BASE + (64'd1 << 24) + 64'h71_0FF8, bytes, device_rid(1), env.tag(1));
      end
    endcase
  endfunction

  task set_triggers(bit [31:0] enables);
    longint took;
    env.reg_write(port_reg(1, REG_TRIG_EN), enables);
    env.commit(4'b0010, took);
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);
  endtask

  task recover(int seed);
    ctn.forget_port(1);
    ctn.restore_link(1);
    ctn.release_port(1);
    env.sb.auto_respond[1] = 1;
    ctn.port_traffic(1, 4, seed);
    env.drain(30000);
    env.check_credits(1);
  endtask

  // ==========================================================================
  // cov_trigger_containing
  // ==========================================================================
  // Two trigger TLPs back to back, the pair chosen by the seed. The second
  // ends within a few cycles of the first, while the port is CONTAINING.
  // Seed 5 runs the first three pairs in a row on one port.
  task trigger_containing();
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env.bring_up(4'b1111);
    env.dll[1].tx_across_down = 1;
    if (seed == 5) begin
      for (int pair = 0; pair < 3; pair++) trigger_pair(pair);
    end else begin
      trigger_pair((seed - 1) % 4);
    end
    set_triggers(32'h0);
    env.check_host_memory();
  endtask

  task trigger_pair(int pair);
    int first_kind[4] = '{ctn.TRIG_FATAL, ctn.TRIG_NONFATAL, ctn.TRIG_MALFORMED, ctn.TRIG_MALFORMED};
    int second_kind[4] = '{ctn.TRIG_NONFATAL, ctn.TRIG_MALFORMED, ctn.TRIG_FATAL, ctn.TRIG_NONFATAL};
    trv_tlp first;
    trv_tlp second;
    longint apart;
    bit [31:0] status;
    bit [31:0] second_event;
    bit saw_containing;

    set_triggers(32'h1F);
    ctn.port_traffic(0, 2, 60 + pair);
    first = trigger_tlp(first_kind[pair]);
    second = trigger_tlp(second_kind[pair]);
    env.ib_send(1, first);
    env.ib_send(1, second);
    ctn.wait_sent(1);
    ctn.owe_error(1);
    ctn.wait_contained(1, 4000, saw_containing);

    // CAUSE holds the triggers of the cycle the port left RUNNING only
    ctn.check_contained_regs(1, 6'(1 << first_kind[pair]), ctn.trigger_event(first_kind[pair]));

    // A TLP that ends before cycle 3 is processed, one that ends later is
    // discarded. Cycle 3 itself is left unchecked, since the model counts
    // cycles at its own sampling edge.
    apart = second.last_cycle - first.last_cycle;
    second_event = ctn.trigger_event(second_kind[pair]);
    env.reg_read(port_reg(1, REG_ERR_STATUS), status);
    $display("cov_trigger_containing: %s then %s, %0d cycles apart", ctn.trigger_name(first_kind[pair]),
             ctn.trigger_name(second_kind[pair]), apart);
    if (apart < 3)
      tb_check((status & second_event) == second_event,
               $sformatf("%s %0d cycles after the trigger not logged, ERR_STATUS %05x",
                         ctn.trigger_name(second_kind[pair]), apart, status));
    else if (apart > 3)
      tb_check((status & second_event) == 0,
               $sformatf("%s %0d cycles after the trigger logged, ERR_STATUS %05x",
                         ctn.trigger_name(second_kind[pair]), apart, status));
    recover(70 + pair);
  endtask

  // ==========================================================================
  // cov_linkdown_contained
  // ==========================================================================
  // The link is enabled and comes up on a CONTAINED port, then drops before
  // the commit. CONTAINED stays, with its cause, and no new containment starts.
  task linkdown_contained();
    bit saw_containing;
    bit [31:0] status;
    int state;
    bit [5:0] cause;

    env.bring_up(4'b1111);
    env.dll[1].tx_across_down = 1;
    set_triggers(32'(1 << ctn.TRIG_FATAL));
    env.ib_send(1, trigger_tlp(ctn.TRIG_FATAL));
    ctn.wait_sent(1);
    ctn.owe_error(1);
    ctn.wait_contained(1, 4000, saw_containing);
    ctn.check_contained_regs(1, 6'(1 << ctn.TRIG_FATAL), ctn.trigger_event(ctn.TRIG_FATAL));
    ctn.forget_port(1);
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);

    for (int round = 0; round < 2; round++) begin
      ctn.restore_link(1);
      env.reg_write(port_reg(1, REG_LINK_CTRL), 32'd1);
      env.wait_link(1, 1);
      env.cycles(20);
      env.dll[1].pulled = 1;
      env.wait_link(1, 0);
      env.cycles(40);
      ctn.port_status(1, state, cause);
      tb_check(state == ctn.STATE_CONTAINED, $sformatf("port 1 state %0d after link-down while CONTAINED", state));
      tb_check(cause == 6'(1 << ctn.TRIG_FATAL), $sformatf("port 1 CAUSE %02x after link-down while CONTAINED",
                                                          cause));
      env.reg_read(port_reg(1, REG_ERR_STATUS), status);
      tb_check(!status[ctn.EV_CONTAIN], $sformatf("port 1 ERR_STATUS %05x after link-down while CONTAINED",
                                                  status));
      env.reg_write(port_reg(1, REG_LINK_CTRL), 32'd0);
      env.cycles(20);
    end
    recover(80);
    set_triggers(32'h0);
    env.check_host_memory();
  endtask

  // ==========================================================================
  // cov_stall_containing
  // ==========================================================================
  // A posted and a non-posted request wait for credits together. The class
  // that started waiting later expires after the port has left RUNNING.
  task stall_containing();
    longint took;
    bit saw_containing;

    env.bring_up(4'b1111);
    env.dll[1].tx_across_down = 1;
    env.reg_write(port_reg(1, REG_STALL_TIMEOUT), 32'd300);
    env.commit(4'b0010, took);
    for (int gap = 0; gap < 6; gap++) begin
      trv_cpu_req write;
      trv_cpu_req read;
      int waited;

      set_triggers(32'(1 << ctn.TRIG_TXSTALL));
      env.dll[1].starve(CLASS_P);
      env.dll[1].starve(CLASS_NP);
      env.dll[1].txfc_inf = 6'b110000;
      write = trv_cpu_req::make_write(8'h0A, 48'(mem_window(1)) + 48'h3_1000 + 48'(gap) * 48'h100,
                                      ctn.pattern(90 + gap, 64));
      env.cpu_issue(write);
      env.cycles(gap);
      read = trv_cpu_req::make_read(8'h0B, 48'(mem_window(1)) + 48'h3_8000 + 48'(gap) * 48'h100, 64);
      env.cpu_issue(read);
      ctn.owe_error(1);
      waited = 0;
      while (!write.done && waited < 2000) begin
        env.cycles(1);
        waited++;
      end
      tb_check(write.done, "write to a port without posted credits never answered");
      env.cycles(400);
      ctn.wait_contained(1, 4000, saw_containing);
      ctn.check_contained_regs(1, 6'(1 << ctn.TRIG_TXSTALL), ctn.trigger_event(ctn.TRIG_TXSTALL));
      waited = 0;
      while (!read.done && waited < 2000) begin
        env.cycles(1);
        waited++;
      end
      tb_check(read.done, "read held by a transmit stall never answered");
      recover(100 + gap);
    end
    set_triggers(32'h0);
    env.check_host_memory();
  endtask

  // ==========================================================================
  // cov_ecam_header_write
  // ==========================================================================
  // Every writable field of the type-1 header written through ECAM, then read
  // back through ECAM and as shadow registers. Nothing is committed.
  task ecam_header_write();
    bit [31:0] values[int];

    env.bring_up(4'b1111);
    for (int p = 0; p < PORTS; p++) begin
      trv_port_regs regs;
      regs = env.model.shadow[p];
      values['h18] = {8'h00, 8'(8'h90 + p), 8'(8'h80 + p), 8'h00};
      values['h20] = {12'(12'h7A0 + p), 4'h0, 12'(12'h790 + p), 4'h0};
      values['h24] = {12'(12'h3C0 + p), 4'h1, 12'(12'h2B0 + p), 4'h1};
      values['h28] = 32'h0000_0A50 + 32'(p);
      values['h2C] = 32'h0000_0A5F + 32'(p);
      values['h48] = {24'd0, 3'(3 + p), 5'd0};
      values['h50] = {28'd0, 1'(p), 3'd0};
      foreach (values[offset]) begin
        byte_queue_t bytes;
        for (int i = 0; i < 4; i++) bytes.push_back(values[offset][8*i+:8]);
        env.cpu_issue(trv_cpu_req::make_write(8'h31, ECAM_ADDR + (48'(p) << 15) + 48'(offset), bytes));
        env.drain(5000);
      end

      // Header fields as the register description maps them
      regs.sec = values['h18][15:8];
      regs.sub = values['h18][23:16];
      regs.mem_base = values['h20][15:4];
      regs.mem_limit = values['h20][31:20];
      regs.pref_base = {values['h28], values['h24][15:4]};
      regs.pref_limit = {values['h2C], values['h24][31:20]};
      regs.mps = (values['h48][7:5] > 3'd2) ? 3'd2 : values['h48][7:5];
      regs.rcb = values['h50][3];

      foreach (values[offset])
        env.cpu_issue(trv_cpu_req::make_read(8'h32, ECAM_ADDR + (48'(p) << 15) + 48'(offset), 4));
      env.drain(5000);
      foreach (CONFIG_REGS[i])
        env.reg_expect(port_reg(p, CONFIG_REGS[i]), regs.read(CONFIG_REGS[i]),
                       $sformatf("port %0d shadow %03x after ECAM writes", p, CONFIG_REGS[i]));
    end
  endtask

  // ==========================================================================
  // cov_error_logs
  // ==========================================================================
  // ERR_COR and an other message, the header log, the source ID and the
  // counter, then APB writes with no byte strobe set.
  task error_logs();
    trv_tlp correctable;
    trv_tlp other;
    dw_queue_t header;
    bit [31:0] value;
    bit error;

    env.bring_up(4'b1111);
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);
    env.reg_expect(port_reg(1, REG_ERR_STATUS), 32'h0, "port 1 ERR_STATUS cleared");

    correctable = trv_tlp::message(`TRV_MSG_ERR_COR, device_rid(1));
    header = correctable.pack();
    env.ib_send(1, correctable);
    ctn.wait_sent(1);
    env.cycles(20);
    env.reg_expect(port_reg(1, REG_ERR_STATUS), 32'h100, "port 1 ERR_STATUS after ERR_COR");
    env.reg_expect(port_reg(1, REG_ERR_SRC_ID), 32'(device_rid(1)), "port 1 ERR_SRC_ID.COR", 32'h0000_FFFF);
    for (int i = 0; i < 4; i++)
      env.reg_expect(port_reg(1, REG_ERR_HDR0 + 4 * i), header[i], $sformatf("port 1 ERR_HDR%0d", i));

    // Set_Slot_Power_Limit has no meaning upstream, so it is an other message
    other = trv_tlp::message(8'h50, device_rid(1));
    env.ib_send(1, other);
    ctn.wait_sent(1);
    env.cycles(20);
    env.reg_expect(port_reg(1, REG_ERR_STATUS), 32'h140, "port 1 ERR_STATUS after an other message");
    env.reg_expect(port_reg(1, REG_CNT_MSG_OTHER), 32'd1, "port 1 CNT_MSG_OTHER");

    // A counter is cleared by any write, its strobes ignored
    env.apb.access(1, 16'(port_reg(1, REG_CNT_MSG_OTHER)), 32'h5, 4'h0, value, error);
    env.reg_expect(port_reg(1, REG_CNT_MSG_OTHER), 32'd0, "port 1 CNT_MSG_OTHER after a write");
    for (int i = 0; i < 4; i++)
      env.reg_expect(port_reg(1, REG_ERR_HDR0 + 4 * i), header[i], $sformatf("port 1 ERR_HDR%0d frozen", i));

    // Writes with every strobe low change nothing
    env.apb.access(1, 16'(port_reg(1, REG_LINK_CTRL)), 32'h0, 4'h0, value, error);
    env.apb.access(1, 16'(port_reg(1, REG_INTX_INT_EN)), 32'hF, 4'h0, value, error);
    env.apb.access(1, 16'(REG_ECAM_BASE), 32'h0, 4'h0, value, error);
    env.reg_expect(port_reg(1, REG_LINK_CTRL), 32'h1, "port 1 LINK_CTRL after a write without strobes");
    env.reg_expect(port_reg(1, REG_INTX_INT_EN), 32'h0, "port 1 INTX_INT_EN after a write without strobes");
    env.reg_expect(REG_ECAM_BASE, 32'(ECAM_BASE_REG), "ECAM_BASE after a write without strobes");
    ctn.port_traffic(1, 4, 120);
  endtask

  // ==========================================================================
  // cov_mps_128
  // ==========================================================================
  // DMA reads and writes with the 128-byte payload size, RCB 64 on ports 0
  // and 2 and 128 on ports 1 and 3
  task mps_128();
    env.bring_up(4'b1111, '{0, 0, 0, 0}, '{0, 1, 0, 1});
    for (int n = 0; n < 8; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        bit [63:0] addr;
        addr = DMA_BASE + (64'(p) << 24) + 64'h50_0000 + 64'(n) * 64'h1000 + 64'(n % 3) * 64'h24;
        env.ib_send(p, trv_tlp::mem_read(addr, 512 - 8 * (n % 2), device_rid(p), env.tag(p)));
        env.ib_send(p, trv_tlp::mem_write(addr + 64'h800, ctn.pattern(200 + n, 128), device_rid(p),
                                          env.tag(p)));
      end
    end
    env.drain(40000);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
    env.check_host_memory();
  endtask
endclass

// ============================================================================
// trv_tb_tests_mut.svh : short directed tests of single behaviours
// ============================================================================

class trv_tests_mut;
  trv_env       env;
  trv_tests_ctn ctn;

  localparam int STATE_CONTAINING = 2;
  localparam int EV_CONTAIN       = 16;

  function new(trv_env env_handle);
    env = env_handle;
    ctn = new(env_handle);
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "ctn_contain_clear":  return 40000;
      "ib_read_line_reuse": return 80000;
      default:              return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_mut tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "ctn_contain_clear":  contain_clear();
      "ib_read_line_reuse": read_line_reuse();
      default:              handled = 0;
    endcase
  endtask

  // ==========================================================================
  // ctn_contain_clear
  // ==========================================================================
  task contain_clear();
    longint took;
    bit [31:0] status;
    bit saw_containing;
    int state;
    int waited;
    bit [5:0] cause;

    env.bring_up(4'b1111);
    env.reg_write(port_reg(1, REG_TRIG_EN), 32'd1);
    env.commit(4'b0010, took);
    env.reg_write(port_reg(1, REG_ERR_INT_EN), 32'(1 << EV_CONTAIN));

    // Reads that the memory holds for long keep port 1 CONTAINING
    foreach (env.mem[m]) begin
      env.mem[m].r_latency = 3000;
      env.mem[m].jitter = 0;
    end
    for (int n = 0; n < 4; n++)
      env.ib_send(1, trv_tlp::mem_read(DMA_BASE + (64'd1 << 24) + 64'h60_0000 + 64'(n) * 64'h1000, 64,
                                       device_rid(1), env.tag(1)));
    waited = 0;
    while (env.mem[0].reads_out + env.mem[1].reads_out < 4 && waited < 2000) begin
      env.cycles(1);
      waited++;
    end
    tb_check(env.mem[0].reads_out + env.mem[1].reads_out == 4, "port 1 reads never reached memory");

    // ERR_FATAL, then CONTAIN cleared while the port is still CONTAINING
    ctn.fire_trigger(ctn.TRIG_FATAL, 1);
    waited = 0;
    do begin
      ctn.port_status(1, state, cause);
      waited++;
    end while (state != STATE_CONTAINING && waited < 200);
    tb_check(state == STATE_CONTAINING, $sformatf("port 1 state %0d after ERR_FATAL", state));
    env.reg_read(port_reg(1, REG_ERR_STATUS), status);
    tb_check(status[EV_CONTAIN], $sformatf("ERR_STATUS %05x without CONTAIN in CONTAINING", status));
    tb_check(env.dll[1].vif.irq_err === 1'b1, "irq_err of port 1 low with CONTAIN enabled and set");
    env.reg_write(port_reg(1, REG_ERR_STATUS), 32'h1_FFFF);
    env.cycles(20);
    ctn.port_status(1, state, cause);
    tb_check(state == STATE_CONTAINING, "stimulus: port 1 left CONTAINING before the status check");
    env.reg_expect(port_reg(1, REG_ERR_STATUS), 32'h0, "ERR_STATUS after CONTAIN was cleared in CONTAINING");
    tb_check(env.dll[1].vif.irq_err === 1'b0, "irq_err of port 1 high after CONTAIN was cleared");

    // Entry to CONTAINED is no new event
    ctn.wait_contained(1, 8000, saw_containing);
    env.reg_expect(port_reg(1, REG_ERR_STATUS), 32'h0, "ERR_STATUS once CONTAINED");

    // Release and run again
    foreach (env.mem[m]) env.mem[m].r_latency = 200;
    ctn.forget_port(1);
    ctn.restore_link(1);
    ctn.release_port(1);
    ctn.port_traffic(1, 6, 31);
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
    env.check_host_memory();
  endtask
  // ==========================================================================
  // ib_read_line_reuse
  // ==========================================================================
  task read_line_reuse();
    env.bring_up(4'b1111);
    foreach (env.mem[m]) begin
      env.mem[m].r_latency = 100;
      env.mem[m].jitter = 20;
    end

    // Each round takes more reorder buffer lines than a master holds, so the
    // second round runs on lines that came back through the free list after
    // an idle gap.
    for (int round = 0; round < 2; round++) begin
      for (int n = 0; n < 48; n++) begin
        for (int p = 0; p < PORTS; p++) begin
          bit [63:0] addr;
          addr = DMA_BASE + (64'(p) << 24) + 64'h60_0000 + 64'(round) * 64'h10_0000 + 64'(n) * 64'h2000 +
              (64'(p % MASTERS) << 12);
          env.ib_send(p, trv_tlp::mem_read(addr, 512, device_rid(p), env.tag(p)));
        end
      end
      env.drain(60000);
      env.cycles(3000);
    end
    for (int p = 0; p < PORTS; p++) env.check_credits(p);
  endtask
endclass

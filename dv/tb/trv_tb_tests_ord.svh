// ============================================================================
// trv_tb_tests_ord.svh : inbound ordering and DMA tests
// ============================================================================

class trv_tests_ord;
  trv_env env;

  // B latency per master and AWID, 0 keeps the master's own setting
  int           id_latency[MASTERS][PORTS];
  trv_mem_write last_adjusted[MASTERS][PORTS];

  // Seen at the ports
  longint       ar_count[MASTERS];
  int           intx_port;
  bit           intx_level;
  longint       intx_rise_cycle;
  longint       intx_fall_cycle;

  function new(trv_env env_handle);
    env = env_handle;
  endfunction

  // Cycle budget of each test for the watchdog, 0 for a name not kept here
  static function int budget_of(string name);
    case (name)
      "ord_cex_dest_return":     return 40000;
      "ord_cex_dest_return_ido": return 40000;
      "ord_cex_dest_return_msi": return 40000;
      "dr01_dest_flag":          return 60000;
      "dr11_intx_after_write":   return 40000;
      "zero_len_flush":          return 40000;
      "dr02_ring_full_msi":      return 60000;
      default:                   return 0;
    endcase
  endfunction

  task run(string name, output bit handled);
    handled = 1;
    case (name)
      "ord_cex_dest_return":     cex_dest_return(0);
      "ord_cex_dest_return_ido": cex_dest_return(1);
      "ord_cex_dest_return_msi": cex_dest_return_msi();
      "dr01_dest_flag":          dest_flag();
      "dr11_intx_after_write":   intx_after_write();
      "zero_len_flush":          zero_len_flush();
      "dr02_ring_full_msi":      ring_full_msi();
      default:                   handled = 0;
    endcase
  endtask

  // ==========================================================================
  // Memory and port monitors
  // ==========================================================================
  task start_monitor();
    fork
      monitor();
    join_none
  endtask

  task monitor();
    forever begin
      bit level;
      @(posedge env.clock_vif.clk);
      foreach (env.mem[m]) begin
        if (env.mem[m].vif.arvalid === 1'b1 && env.mem[m].vif.arready === 1'b1) ar_count[m]++;
      end
      level = env.dll[intx_port].vif.irq_intx[0] === 1'b1;
      if (level && !intx_level) intx_rise_cycle = cycle;
      if (!level && intx_level) intx_fall_cycle = cycle;
      intx_level = level;
      adjust_latency();
    end
  endtask

  // The memory has one B latency per master. A write paired since the last
  // cycle is moved to its AWID's latency before it can fall due, which gives
  // B out of order across the ports of one master.
  function void adjust_latency();
    foreach (id_latency[m, id]) begin
      int first_new;
      if (id_latency[m][id] == 0) continue;
      first_new = 0;
      for (int i = env.mem[m].b_pending[id].size() - 1; i >= 0; i--) begin
        if (env.mem[m].b_pending[id][i] == last_adjusted[m][id]) begin
          first_new = i + 1;
          break;
        end
      end
      for (int i = first_new; i < env.mem[m].b_pending[id].size(); i++) begin
        trv_mem_write write;
        write = env.mem[m].b_pending[id][i];
        write.due = write.due - longint'(env.mem[m].b_latency) + longint'(id_latency[m][id]);
        last_adjusted[m][id] = write;
      end
    end
  endfunction

  // Fixed latencies, no backpressure, so that each case runs the same way
  function void quiet_memory(int b_latency, int r_latency = 60);
    foreach (env.mem[m]) begin
      env.mem[m].b_latency = b_latency;
      env.mem[m].r_latency = r_latency;
      env.mem[m].jitter = 0;
      env.mem[m].aw_ready_pct = 100;
      env.mem[m].w_ready_pct = 100;
      env.mem[m].ar_ready_pct = 100;
      env.mem[m].b_valid_pct = 100;
      env.mem[m].r_valid_pct = 100;
    end
  endfunction

  // ==========================================================================
  // Write lookup and order checks
  // ==========================================================================
  function trv_mem_write seen_of(int port, trv_tlp tlp, string name);
    foreach (env.sb.wr_hist[port][i]) begin
      if (env.sb.wr_hist[port][i].tlp == tlp) begin
        if (env.sb.wr_hist[port][i].seen == null || env.sb.wr_hist[port][i].seen.b_cycle == 0)
          break;
        return env.sb.wr_hist[port][i].seen;
      end
    end
    tb_error($sformatf("port %0d %s never became visible", port, name));
    return null;
  endfunction

  // The later write is issued and made visible only after the earlier one
  // has its B
  function void expect_after(int port, trv_tlp later, string later_name, trv_tlp earlier,
                             string earlier_name);
    trv_mem_write later_seen;
    trv_mem_write earlier_seen;
    later_seen = seen_of(port, later, later_name);
    earlier_seen = seen_of(port, earlier, earlier_name);
    if (later_seen == null || earlier_seen == null) return;
    tb_check(later_seen.aw_cycle > earlier_seen.b_cycle,
             $sformatf("%s issued on AW at cycle %0d, %s had its B at %0d", later_name,
                       later_seen.aw_cycle, earlier_name, earlier_seen.b_cycle));
    tb_check(later_seen.b_cycle > earlier_seen.b_cycle,
             $sformatf("%s visible at cycle %0d, before %s at %0d", later_name,
                       later_seen.b_cycle, earlier_name, earlier_seen.b_cycle));
  endfunction

  // A later write on the same AWID may be issued at once but must become
  // visible after the earlier one
  function void expect_behind(int port, trv_tlp later, string later_name, trv_tlp earlier,
                              string earlier_name);
    trv_mem_write later_seen;
    trv_mem_write earlier_seen;
    later_seen = seen_of(port, later, later_name);
    earlier_seen = seen_of(port, earlier, earlier_name);
    if (later_seen == null || earlier_seen == null) return;
    tb_check(later_seen.aw_cycle > earlier_seen.aw_cycle,
             $sformatf("%s issued on AW at cycle %0d, ahead of %s at %0d", later_name,
                       later_seen.aw_cycle, earlier_name, earlier_seen.aw_cycle));
    tb_check(later_seen.b_cycle > earlier_seen.b_cycle,
             $sformatf("%s visible at cycle %0d, before %s at %0d", later_name,
                       later_seen.b_cycle, earlier_name, earlier_seen.b_cycle));
  endfunction

  // A case proves nothing unless the later TLP arrived while the earlier
  // write was still in flight
  function void expect_overlap(int port, trv_tlp later, string later_name, trv_tlp earlier,
                               string earlier_name);
    trv_mem_write earlier_seen;
    earlier_seen = seen_of(port, earlier, earlier_name);
    if (earlier_seen == null) return;
    tb_check(later.last_cycle != 0 && later.last_cycle < earlier_seen.b_cycle,
             $sformatf("stimulus: %s arrived at cycle %0d, %s was visible at %0d", later_name,
                       later.last_cycle, earlier_name, earlier_seen.b_cycle));
  endfunction

  function longint last_b_cycle(int port, trv_tlp writes[$], string name);
    longint latest;
    latest = 0;
    foreach (writes[i]) begin
      trv_mem_write seen;
      seen = seen_of(port, writes[i], $sformatf("%s %0d", name, i));
      if (seen != null && seen.b_cycle > latest) latest = seen.b_cycle;
    end
    return latest;
  endfunction

  function void finish_ports(bit [PORTS-1:0] mask);
    env.check_host_memory();
    for (int p = 0; p < PORTS; p++) begin
      if (mask[p]) env.check_credits(p);
    end
  endfunction

  // ==========================================================================
  // Traffic helpers
  // ==========================================================================
  static function byte_queue_t payload(int seed, int count);
    byte_queue_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(pattern_byte(seed, i));
    return bytes;
  endfunction

  function trv_tlp send_write(int port, bit [63:0] addr, int size, int seed, bit [2:0] attr = 0,
                              int func = 0);
    trv_tlp tlp;
    tlp = trv_tlp::mem_write(addr, payload(seed, size), device_rid(port, func), env.tag(port),
                             attr);
    env.ib_send(port, tlp);
    return tlp;
  endfunction

  // Relaxed writes from another port on the slow master, answered fast
  function void background(int port, int round);
    for (int n = 0; n < 6; n++)
      void'(send_write(port, DMA_BASE + (64'(port) << 24) + 64'(round) * 64'h2000 + 64'(n) * 64'h80,
                       64, 200 + n, 3'b010));
  endfunction

  // ==========================================================================
  // ord_cex_dest_return, ord_cex_dest_return_ido
  // ==========================================================================
  task cex_dest_return(bit ido);
    start_monitor();
    env.bring_up(4'b0011);
    quiet_memory(20);
    id_latency[0][0] = 400;

    for (int round = 0; round < 4; round++) begin
      trv_tlp first;
      trv_tlp second;
      trv_tlp third;
      bit [63:0] base;
      base = DMA_BASE + 64'h10_0000 + 64'(round) * 64'h2000;

      // W1 master 0 slow, W2 and W3 master 1 fast
      if (ido) begin
        first = send_write(0, base, 128, round, 3'b000, 0);
        second = send_write(0, base + 64'h1000, 64, round + 10, 3'b100, 1);
        third = send_write(0, base + 64'h1040, 64, round + 20, 3'b100, 0);
      end else begin
        first = send_write(0, base, 128, round, round[0] ? 3'b010 : 3'b000);
        second = send_write(0, base + 64'h1000, 64, round + 10, 3'b010);
        third = send_write(0, base + 64'h1040, 64, round + 20, 3'b000);
      end
      if (round >= 2) background(1, round);
      env.drain(8000);

      expect_overlap(0, third, "W3", first, "W1");
      expect_after(0, third, "W3", first, "W1");
    end
    finish_ports(4'b0011);
  endtask

  // ==========================================================================
  // ord_cex_dest_return_msi
  // ==========================================================================
  task cex_dest_return_msi();
    start_monitor();
    env.bring_up(4'b0011);
    quiet_memory(20);
    id_latency[0][0] = 400;

    for (int round = 0; round < 4; round++) begin
      trv_tlp first_msi;
      trv_tlp second_msi;
      trv_tlp data;
      bit [63:0] msi;
      msi = MSI_ADDR + 64'(round) * 64'h2000;

      first_msi = send_write(0, msi, 4, round);
      second_msi = send_write(0, msi + 64'h1000, 4, round + 10, 3'b110);
      data = send_write(0, DMA_BASE + 64'h20_1000 + 64'(round) * 64'h2000, 64, round + 20);
      if (round >= 2) background(1, round);
      env.drain(8000);

      expect_overlap(0, data, "MWr", first_msi, "first MSI");
      expect_after(0, data, "MWr", first_msi, "first MSI");
    end
    finish_ports(4'b0011);
  endtask

  // ==========================================================================
  // dr01_dest_flag
  // ==========================================================================
  task dest_flag();
    trv_tlp data[$];
    trv_tlp flag;
    trv_tlp doorbell;
    bit [63:0] bell_addr;
    longint data_done;
    longint took;
    bit found;

    start_monitor();
    env.bring_up(4'b0111);
    quiet_memory(20);
    id_latency[0][0] = 400;

    // Data on master 0, flag on master 1
    for (int n = 0; n < 16; n++)
      data.push_back(send_write(0, DMA_BASE + 64'h30_0000 + 64'(n) * 64'h100, 256, n));
    flag = send_write(0, DMA_BASE + 64'h30_1000, 4, 99);
    background(2, 0);
    env.drain(10000);

    expect_overlap(0, flag, "flag", data[$], "last data write");
    foreach (data[i]) expect_after(0, flag, "flag", data[i], $sformatf("data write %0d", i));

    // Same with a doorbell to port 1, which port 0 reaches as a peer
    env.reg_write(port_reg(0, REG_PORT_CTRL), env.model.shadow[0].port_ctrl() | 32'h400);
    env.commit(4'b0001, took);
    data.delete();
    env.sb.keep_log = 1;
    env.sb.tx_log[1].delete();
    bell_addr = mem_window(1) + 64'h100;
    for (int n = 0; n < 16; n++)
      data.push_back(send_write(0, DMA_BASE + 64'h32_0000 + 64'(n) * 64'h100, 256, 40 + n));
    doorbell = send_write(0, bell_addr, 4, 77);
    env.drain(10000);
    env.sb.keep_log = 0;

    data_done = last_b_cycle(0, data, "data write");
    found = 0;
    foreach (env.sb.tx_log[1][i]) begin
      trv_tlp sent;
      sent = env.sb.tx_log[1][i];
      if (sent.is_mwr() && sent.requester == device_rid(0) && sent.addr == bell_addr) begin
        found = 1;
        tb_check(doorbell.last_cycle < data_done,
                 $sformatf("stimulus: doorbell arrived at cycle %0d, data done at %0d",
                           doorbell.last_cycle, data_done));
        tb_check(sent.present_cycle > data_done,
                 $sformatf("peer doorbell sent at cycle %0d, last data write visible at %0d",
                           sent.present_cycle, data_done));
      end
    end
    tb_check(found, "peer doorbell never sent on port 1");
    finish_ports(4'b0111);
  endtask

  // ==========================================================================
  // dr11_intx_after_write
  // ==========================================================================
  task intx_after_write();
    trv_tlp write;
    trv_tlp message;
    trv_mem_write seen;

    intx_port = 0;
    start_monitor();
    env.bring_up(4'b0001);
    quiet_memory(20);
    id_latency[0][0] = 400;
    id_latency[1][0] = 300;
    env.reg_write(port_reg(0, REG_INTX_INT_EN), 32'h1);

    // Assert behind a slow write on master 0
    write = send_write(0, DMA_BASE + 64'h40_0000, 64, 1);
    message = trv_tlp::message(`TRV_MSG_ASSERT_INTA, device_rid(0), 3'b100);
    env.ib_send(0, message);
    env.drain(5000);
    seen = seen_of(0, write, "write before Assert_INTA");
    if (seen != null) begin
      tb_check(message.last_cycle != 0 && message.last_cycle < seen.b_cycle,
               "stimulus: Assert_INTA arrived after the write was visible");
      tb_check(intx_rise_cycle > seen.b_cycle,
               $sformatf("irq_intx rose at cycle %0d, the write had its B at %0d",
                         intx_rise_cycle, seen.b_cycle));
    end
    env.reg_expect(port_reg(0, REG_INTX_STATUS), 32'h1, "INTX_STATUS after Assert_INTA");

    // Deassert behind a slow write on master 1
    write = send_write(0, DMA_BASE + 64'h40_1000, 64, 2);
    message = trv_tlp::message(`TRV_MSG_DEASSERT_INTA, device_rid(0), 3'b100);
    env.ib_send(0, message);
    env.drain(5000);
    seen = seen_of(0, write, "write before Deassert_INTA");
    if (seen != null) begin
      tb_check(message.last_cycle != 0 && message.last_cycle < seen.b_cycle,
               "stimulus: Deassert_INTA arrived after the write was visible");
      tb_check(intx_fall_cycle > seen.b_cycle,
               $sformatf("irq_intx fell at cycle %0d, the write had its B at %0d",
                         intx_fall_cycle, seen.b_cycle));
    end
    env.reg_expect(port_reg(0, REG_INTX_STATUS), 32'h0, "INTX_STATUS after Deassert_INTA");
    finish_ports(4'b0001);
  endtask

  // ==========================================================================
  // zero_len_flush
  // ==========================================================================
  task zero_len_flush();
    trv_tlp writes[$];
    trv_tlp flush;
    longint ar_start[MASTERS];
    longint writes_done;
    bit found;

    start_monitor();
    env.bring_up(4'b0001);
    quiet_memory(20);
    id_latency[0][0] = 400;
    id_latency[1][0] = 300;

    for (int round = 0; round < 2; round++) begin
      bit [63:0] base;
      base = DMA_BASE + 64'h50_0000 + 64'(round) * 64'h2000;
      writes.delete();
      env.sb.keep_log = 1;
      env.sb.tx_log[0].delete();
      foreach (ar_start[m]) ar_start[m] = ar_count[m];

      // RO changes nothing for the writes a read waits on
      for (int n = 0; n < 6; n++)
        writes.push_back(send_write(0, base + 64'(n % 2) * 64'h1000 + 64'(n) * 64'h40, 64,
                                    round * 8 + n, n == 1 || n == 4 ? 3'b010 : 3'b000));
      flush = trv_tlp::mem_read(base + 64'h8, 0, device_rid(0), env.tag(0));
      env.ib_send(0, flush);
      env.drain(5000);
      env.sb.keep_log = 0;

      writes_done = last_b_cycle(0, writes, "write");
      tb_check(flush.last_cycle < writes_done,
               "stimulus: the flush arrived after every write was visible");
      foreach (ar_start[m])
        tb_check(ar_count[m] == ar_start[m],
                 $sformatf("zero-length read issued %0d ARs on m_axi%0d",
                           ar_count[m] - ar_start[m], m));
      found = 0;
      foreach (env.sb.tx_log[0][i]) begin
        trv_tlp cpl;
        cpl = env.sb.tx_log[0][i];
        if (!cpl.is_cpl() || cpl.tag != flush.tag) continue;
        found = 1;
        tb_check(cpl.status == `TRV_CPL_SC && cpl.length == 1 && cpl.data.size() == 4 &&
                 cpl.byte_count == 1,
                 $sformatf("flush answered with %s", cpl.show()));
        tb_check(cpl.present_cycle > writes_done,
                 $sformatf("flush completion sent at cycle %0d, last write visible at %0d",
                           cpl.present_cycle, writes_done));
      end
      tb_check(found, "zero-length read never answered");
    end
    finish_ports(4'b0001);
  endtask

  // ==========================================================================
  // dr02_ring_full_msi
  // ==========================================================================
  task ring_full_msi();
    trv_tlp earlier[$];
    trv_tlp later[$];
    trv_tlp msi;
    trv_mem_write msi_seen;
    longint earlier_done;
    bit [63:0] base;

    start_monitor();
    env.bring_up(4'b0001);
    quiet_memory(20, 40);
    id_latency[0][0] = 700;
    base = DMA_BASE + 64'h60_0000;

    // Each read closes the epoch of the write before it, 31 closed epochs
    // fill the ring
    for (int n = 0; n < 31; n++) begin
      earlier.push_back(send_write(0, base + 64'(n) * 64'h40, 64, n));
      env.ib_send(0, trv_tlp::mem_read(base + 64'(n) * 64'h40, 64, device_rid(0), env.tag(0)));
    end

    // The MSI must close the open epoch and waits at enqueue
    earlier.push_back(send_write(0, base + 64'h800, 64, 31));
    msi = send_write(0, MSI_ADDR + 64'h40, 4, 55);
    for (int n = 0; n < 4; n++) later.push_back(send_write(0, base + 64'hC00 + 64'(n) * 64'h40, 64,
                                                          60 + n));
    env.drain(12000);

    earlier_done = last_b_cycle(0, earlier, "write before the MSI");
    expect_overlap(0, msi, "MSI", earlier[0], "first write");
    foreach (earlier[i])
      expect_after(0, msi, "MSI", earlier[i], $sformatf("write %0d before it", i));
    foreach (later[i])
      expect_behind(0, later[i], $sformatf("write %0d after the MSI", i), msi, "MSI");
    msi_seen = seen_of(0, msi, "MSI");
    if (msi_seen != null)
      tb_check(msi_seen.aw_cycle - earlier_done < longint'(id_latency[0][0]),
               $sformatf("MSI issued %0d cycles after the last earlier B",
                         msi_seen.aw_cycle - earlier_done));
    finish_ports(4'b0001);
  endtask

endclass

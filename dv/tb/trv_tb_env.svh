// ============================================================================
// trv_tb_env.svh : environment, register sequences and golden images
// ============================================================================

class trv_env;
  trv_dll_model  dll[PORTS];
  trv_axi_mem    mem[MASTERS];
  trv_axi_cpu    cpu;
  trv_apb        apb;
  trv_ref_model  model;
  trv_scoreboard sb;
  virtual trv_dll_if clock_vif;
  string         golden_dir;
  bit [7:0]      next_tag[PORTS];

  function new(virtual trv_dll_if dll_vif[PORTS], virtual trv_mem_if mem_vif[MASTERS],
               virtual trv_cpu_if cpu_vif, virtual trv_apb_if apb_vif);
    model = new();
    sb = new(model);
    foreach (dll[p]) begin
      dll[p] = new(dll_vif[p], p);
      sb.dll[p] = dll[p];
    end
    foreach (mem[m]) begin
      mem[m] = new(mem_vif[m], m);
      sb.mem[m] = mem[m];
    end
    cpu = new(cpu_vif);
    sb.cpu = cpu;
    apb = new(apb_vif);
    clock_vif = dll_vif[0];
    find_golden();
  endfunction

  task start();
    apb.drive_idle();
    foreach (dll[p]) begin
      automatic int index = p;
      fork
        dll[index].run();
      join_none
    end
    foreach (mem[m]) begin
      automatic int index = m;
      fork
        mem[index].run();
      join_none
    end
    fork
      cpu.run();
      scoreboard_loop();
    join_none
  endtask

  task scoreboard_loop();
    forever begin
      @(posedge clock_vif.clk);
      if (clock_vif.rst_n) sb.step();
    end
  endtask

  task cycles(int count);
    repeat (count) @(posedge clock_vif.clk);
  endtask

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  task reg_write(int addr, bit [31:0] value, bit expect_error = 0);
    bit [31:0] unused;
    bit error;
    apb.access(1, 16'(addr), value, 4'hF, unused, error);
    tb_check(error == expect_error, $sformatf("APB write %04x PSLVERR %0d", addr, error));
    if (error) return;
    if (addr == REG_ECAM_BASE) model.ecam_base = value[19:0];
    else if (addr >= 'h1000 && addr < 'h1000 + 'h400 * PORTS && (addr & 'h3FF) < 'h100)
      model.shadow[(addr-'h1000)/'h400].write(addr & 'h3FF, value);
  endtask

  task reg_read(int addr, output bit [31:0] value, input bit expect_error = 0);
    bit error;
    apb.access(0, 16'(addr), 0, 4'h0, value, error);
    tb_check(error == expect_error, $sformatf("APB read %04x PSLVERR %0d", addr, error));
  endtask

  task reg_expect(int addr, bit [31:0] expected, string what, bit [31:0] mask = '1);
    bit [31:0] value;
    reg_read(addr, value);
    tb_check((value & mask) == (expected & mask),
             $sformatf("%s (%04x) reads %08x, expected %08x", what, addr, value & mask,
                       expected & mask));
  endtask

  task configure_port(int port, int mps = 1, bit rcb = 0, bit relaxed = 0, bit err_mode = 0);
    bit [43:0] pref;
    pref = pref_base_mb(port);
    reg_write(port_reg(port, REG_BUS), {16'd0, sub_bus(port), sec_bus(port)});
    reg_write(port_reg(port, REG_MEM_BASE), 32'(mem_base_mb(port)));
    reg_write(port_reg(port, REG_MEM_LIMIT), 32'(mem_base_mb(port) + 12'h3F));
    reg_write(port_reg(port, REG_PREF_BASE_LO), pref[31:0]);
    reg_write(port_reg(port, REG_PREF_BASE_HI), 32'(pref[43:32]));
    reg_write(port_reg(port, REG_PREF_LIMIT_LO), 32'(pref + 44'hFFF));
    reg_write(port_reg(port, REG_PREF_LIMIT_HI), 32'((pref + 44'hFFF) >> 32));
    reg_write(port_reg(port, REG_MSI_BASE_LO), MSI_BASE_REG[31:0]);
    reg_write(port_reg(port, REG_MSI_BASE_HI), 32'(MSI_BASE_REG >> 32));
    reg_write(port_reg(port, REG_MSI_LIMIT_LO), MSI_LIMIT_REG[31:0]);
    reg_write(port_reg(port, REG_MSI_LIMIT_HI), 32'(MSI_LIMIT_REG >> 32));
    reg_write(port_reg(port, REG_PORT_CTRL),
              32'(mps) | (32'(rcb) << 4) | (32'(err_mode) << 8) | (32'(relaxed) << 9) |
              (32'd1 << 16) | (32'd1 << 17));
  endtask

  task commit(bit [PORTS-1:0] mask, output longint took);
    bit [31:0] pending;
    longint start_cycle;
    int polls;
    start_cycle = cycle;
    reg_write(REG_COMMIT, 32'(mask));
    polls = 0;
    do begin
      reg_read(REG_COMMIT, pending);
      polls++;
    end while ((pending & 32'(mask)) != 0 && polls < 200);
    took = cycle - start_cycle;
    tb_check((pending & 32'(mask)) == 0, $sformatf("commit of ports %b never completed", mask));
    for (int p = 0; p < PORTS; p++) begin
      if (mask[p]) model.commit(p, dll[p].link_up);
    end
  endtask

  task wait_link(int port, bit level, int limit = 2000);
    int waited;
    waited = 0;
    while (dll[port].link_up != level && waited < limit) begin
      cycles(1);
      waited++;
    end
    tb_check(dll[port].link_up == level, $sformatf("port %0d link_up never went %0d", port,
                                                    level));
  endtask

  task bring_up(bit [PORTS-1:0] mask, int mps[PORTS] = '{1, 1, 1, 1},
                bit rcb[PORTS] = '{0, 0, 0, 0});
    longint took;
    reg_write(REG_ECAM_BASE, 32'(ECAM_BASE_REG));
    for (int p = 0; p < PORTS; p++) begin
      if (mask[p]) configure_port(p, mps[p], rcb[p]);
    end
    for (int p = 0; p < PORTS; p++) begin
      if (mask[p]) reg_write(port_reg(p, REG_LINK_CTRL), 32'd1);
    end
    for (int p = 0; p < PORTS; p++) begin
      if (mask[p]) wait_link(p, 1);
    end
    commit(mask, took);
    for (int p = 0; p < PORTS; p++) begin
      if (mask[p])
        reg_expect(port_reg(p, REG_LINK_STATUS), 32'h11, $sformatf("port %0d LINK_STATUS", p),
                   32'h31);
    end
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  function void ib_send(int port, trv_tlp tlp);
    sb.expect_inbound(port, tlp);
    dll[port].send(tlp);
  endfunction

  function void cpu_issue(trv_cpu_req req);
    sb.cpu_request(req);
    cpu.issue(req);
  endfunction

  function bit [7:0] tag(int port);
    next_tag[port]++;
    return next_tag[port];
  endfunction

  function bit quiet();
    bit idle;
    idle = sb.open_items() == 0 && cpu.idle();
    foreach (dll[p]) idle &= dll[p].rx_idle() && !dll[p].tx_in_tlp;
    foreach (mem[m]) idle &= mem[m].idle();
    return idle;
  endfunction

  task drain(int limit);
    int waited;
    waited = 0;
    while (!quiet() && waited < limit) begin
      cycles(16);
      waited += 16;
    end
    cycles(50);
    if (!quiet()) tb_error($sformatf("traffic did not drain within %0d cycles", limit));
    sb.report_open();
  endtask

  // Credits return to the advertised totals once a port is idle
  function void check_credits(int port);
    for (int c = 0; c < 4; c++) begin
      tb_check(dll[port].credits_free(c) == longint'(ADVERTISED[c]),
               $sformatf("port %0d credit class %0d holds %0d of %0d", port, c,
                         dll[port].credits_free(c), ADVERTISED[c]));
    end
  endfunction

  function void check_host_memory();
    foreach (model.host[addr]) begin
      bit [7:0] value;
      value = mem[addr[12]].peek(addr);
      if (value != model.host[addr]) begin
        tb_error($sformatf("memory at %h is %02x, expected %02x", addr, value, model.host[addr]));
        break;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Golden images
  // --------------------------------------------------------------------------
  function void find_golden();
    string candidates[4];
    if ($value$plusargs("GOLDEN=%s", golden_dir)) return;
    candidates = '{"dv/tests/cases/golden", "../dv/tests/cases/golden",
                   "../../dv/tests/cases/golden", "../../../dv/tests/cases/golden"};
    foreach (candidates[i]) begin
      int handle;
      handle = $fopen({candidates[i], "/ib_mrd_64.hex"}, "r");
      if (handle != 0) begin
        $fclose(handle);
        golden_dir = candidates[i];
        return;
      end
    end
    golden_dir = "";
  endfunction

  // Words past the end of the file keep a marker, because the simulator has no
  // X to leave in them.
  function void load_words(string name, output bit [31:0] words[$], input int count = 4096);
    bit [31:0] image[4096];
    string path;
    foreach (image[i]) image[i] = 32'hBAD0_0000 ^ 32'(i);
    words.delete();
    path = {golden_dir, "/", name};
    if (golden_dir == "") begin
      tb_error($sformatf("golden image %s not found (use +GOLDEN=<folder>)", name));
      return;
    end
    $readmemh(path, image);
    for (int i = 0; i < count; i++) words.push_back(image[i]);
    if (count < 4096 && image[count-1] == (32'hBAD0_0000 ^ 32'(count - 1)))
      tb_error($sformatf("golden image %s holds fewer than %0d words", path, count));
  endfunction

  function void load_tlps(string name, output trv_tlp tlps[$]);
    bit [31:0] words[$];
    int index;
    load_words(name, words);
    tlps.delete();
    index = 0;
    while (index < words.size() && words[index] != 0) begin
      dw_queue_t dws;
      trv_tlp tlp = new();
      string problem;
      for (int i = 1; i <= int'(words[index]); i++) dws.push_back(words[index+i]);
      problem = tlp.unpack(dws);
      if (problem != "") tb_error($sformatf("golden %s: %s", name, problem));
      tlps.push_back(tlp);
      index += int'(words[index]) + 1;
    end
  endfunction

  // The testbench encoder must give the golden image for the same request
  function void check_encoder(string name, trv_tlp built, trv_tlp golden);
    string problem;
    problem = compare_dws(built.pack(), golden.pack());
    tb_check(problem == "", $sformatf("encoder differs from golden %s: %s", name, problem));
  endfunction
endclass

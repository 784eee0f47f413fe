// ============================================================================
// trv_tb_mem.svh : out-of-order AXI4 memory behind one master
// ============================================================================

typedef struct {
  bit [`TRV_M_ID_W-1:0]   id;
  bit [`TRV_M_ADDR_W-1:0] addr;
  bit [7:0]               len;
  bit [2:0]               size;
  bit [1:0]               burst;
  bit [3:0]               cache;
  bit [2:0]               prot;
  bit [`TRV_M_USER_W-1:0] user;
} trv_axi_addr_t;

class trv_mem_write;
  int                     master;
  trv_axi_addr_t          aw;
  bit [`TRV_DATA_W-1:0]   data[$];
  bit [`TRV_STRB_W-1:0]   strb[$];
  longint                 aw_cycle;
  longint                 w_cycle;
  longint                 due;
  longint                 b_cycle;
  bit                     matched;
  bit [1:0]               resp;
endclass

class trv_mem_read;
  int                     master;
  trv_axi_addr_t          ar;
  longint                 ar_cycle;
  longint                 due;
  int                     beat;
  bit [`TRV_DATA_W-1:0]   beats[$];
  longint                 last_cycle;
  int                     error_beat = -1;
  bit [1:0]               error_resp;
endclass

class trv_axi_mem;
  virtual trv_mem_if vif;
  int                master;

  // Latency and backpressure
  int     b_latency = 300;
  int     r_latency = 400;
  int     jitter = 60;
  int     aw_ready_pct = 85;
  int     w_ready_pct = 90;
  int     ar_ready_pct = 85;
  int     b_valid_pct = 90;
  int     r_valid_pct = 90;
  bit [1:0] bresp = `TRV_AXI_RESP_OKAY;

  // While r_any_order is set, a free R channel takes a ready read at random,
  // the oldest of its ARID, instead of the read that became ready first
  bit     r_any_order;
  longint r_reordered;

  // Error responses drawn per burst, in percent
  int     bresp_error_pct;
  int     rresp_error_pct;

  // Storage and state
  bit [7:0]       mem[bit [63:0]];
  trv_axi_addr_t  aw_queue[$];
  longint         aw_cycles[$];
  bit [`TRV_DATA_W-1:0] w_data[$];
  bit [`TRV_STRB_W-1:0] w_strb[$];
  bit             w_last[$];
  longint         w_cycles[$];
  trv_mem_write   b_pending[64][$];
  trv_mem_write   b_current;
  trv_mem_read    r_pending[64][$];
  trv_mem_read    r_current;
  int             writes_out;
  int             reads_out;
  int             max_writes_out;
  int             max_reads_out;

  // Logs read by the scoreboard
  trv_mem_write   write_log[$];
  trv_mem_write   visible_log[$];
  trv_mem_read    read_log[$];
  longint         w_beats;
  longint         r_beats;
  longint         first_w_cycle;
  longint         last_w_cycle;

  // AR count, and fetches per 64-byte line while count_lines is set
  longint         ar_count;
  bit             count_lines;
  int             line_fetches[bit [63:0]];

  // AR held from the cycle before, and ARID reuse while unique_arid is set
  bit             ar_waiting;
  trv_axi_addr_t  ar_held;
  int             ar_hold_faults;
  bit             unique_arid;
  int             arid_reuse_faults;

  // While pace_ar is set, ARREADY rises only the cycle after ARVALID, and
  // an AR inside the paced range waits unless pass_ars allows it
  bit             pace_ar;
  bit [63:0]      paced_first;
  bit [63:0]      paced_last;
  int             pass_ars;

  function new(virtual trv_mem_if vif_handle, int index);
    vif = vif_handle;
    master = index;
  endfunction

  // --------------------------------------------------------------------------
  // Backdoor
  // --------------------------------------------------------------------------
  function bit [7:0] peek(bit [63:0] addr);
    return mem.exists(addr) ? mem[addr] : mem_init_byte(addr);
  endfunction

  function void poke(bit [63:0] addr, bit [7:0] value);
    mem[addr] = value;
  endfunction

  function bit idle();
    return writes_out == 0 && reads_out == 0 && w_data.size() == 0;
  endfunction

  // --------------------------------------------------------------------------
  // Clocked behaviour
  // --------------------------------------------------------------------------
  task run();
    drive_reset();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) drive_reset();
      else step();
    end
  endtask

  function void drive_reset();
    b_current = null;
    r_current = null;
    vif.bvalid <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bid <= 6'($urandom);
    vif.bresp <= 2'($urandom);
    vif.rid <= 6'($urandom);
    vif.rlast <= 1'($urandom);
    vif.rresp <= 2'($urandom);
    vif.awready <= 1'($urandom);
    vif.wready <= 1'($urandom);
    vif.arready <= 1'($urandom);
    ar_waiting = 0;
  endfunction

  function void check_addr(string channel, trv_axi_addr_t ax);
    longint span;
    span = (longint'(ax.len) + 1) * 64;
    tb_check(ax.size == 3'd6, $sformatf("m_axi%0d %s size %0d", master, channel, ax.size));
    tb_check(ax.burst == `TRV_AXI_BURST_INCR, $sformatf("m_axi%0d %s burst %0d", master, channel,
                                                        ax.burst));
    tb_check(ax.cache == 4'b0011 && ax.prot == 3'b000,
             $sformatf("m_axi%0d %s cache %h prot %h", master, channel, ax.cache, ax.prot));
    tb_check(ax.addr[5:0] == 0, $sformatf("m_axi%0d %s address %h not aligned", master, channel,
                                          ax.addr));
    tb_check(longint'(ax.addr[11:0]) + span <= 4096,
             $sformatf("m_axi%0d %s at %h len %0d crosses 4 KB", master, channel, ax.addr, ax.len));
    tb_check(ax.addr[12] == 1'(master), $sformatf("m_axi%0d %s at %h on the wrong master", master,
                                                  channel, ax.addr));
  endfunction

  function void step();
    // Address and data channels
    if (vif.awvalid && vif.awready) begin
      trv_axi_addr_t aw;
      aw.id = vif.awid;
      aw.addr = vif.awaddr;
      aw.len = vif.awlen;
      aw.size = vif.awsize;
      aw.burst = vif.awburst;
      aw.cache = vif.awcache;
      aw.prot = vif.awprot;
      aw.user = vif.awuser;
      check_addr("AW", aw);
      aw_queue.push_back(aw);
      aw_cycles.push_back(cycle);
      writes_out++;
      if (writes_out > max_writes_out) max_writes_out = writes_out;
      if (writes_out > `TRV_WR_OUTSTANDING)
        tb_error($sformatf("m_axi%0d has %0d writes outstanding", master, writes_out));
    end
    if (vif.wvalid && vif.wready) begin
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
      w_cycles.push_back(cycle);
      w_beats++;
      if (first_w_cycle == 0) first_w_cycle = cycle;
      last_w_cycle = cycle;
    end
    check_ar_hold();
    if (vif.arvalid && vif.arready) begin
      trv_mem_read read = new();
      read.master = master;
      read.ar.id = vif.arid;
      read.ar.addr = vif.araddr;
      read.ar.len = vif.arlen;
      read.ar.size = vif.arsize;
      read.ar.burst = vif.arburst;
      read.ar.cache = vif.arcache;
      read.ar.prot = vif.arprot;
      read.ar.user = vif.aruser;
      read.ar_cycle = cycle;
      read.due = cycle + longint'(r_latency) + longint'(rand_range(0, jitter));
      if (rresp_error_pct > 0 && chance(rresp_error_pct)) begin
        read.error_beat = rand_range(0, int'(read.ar.len));
        read.error_resp = chance(50) ? `TRV_AXI_RESP_SLVERR : `TRV_AXI_RESP_DECERR;
      end
      check_addr("AR", read.ar);
      tb_check(read.ar.len <= 8, $sformatf("m_axi%0d AR len %0d above 512 bytes", master,
                                           read.ar.len));
      if (r_pending[read.ar.id].size() > 0 && r_pending[read.ar.id][$].due >= read.due)
        read.due = r_pending[read.ar.id][$].due + 1;
      r_pending[read.ar.id].push_back(read);
      read_log.push_back(read);
      ar_count++;
      if (count_lines)
        for (int beat = 0; beat <= int'(read.ar.len); beat++)
          line_fetches[read.ar.addr+64'(beat*64)]++;
      reads_out++;
      if (reads_out > max_reads_out) max_reads_out = reads_out;
      if (reads_out > `TRV_AR_SLOTS)
        tb_error($sformatf("m_axi%0d has %0d reads outstanding", master, reads_out));
    end
    pair_writes();

    // Responses
    step_b();
    step_r();

    vif.awready <= chance(aw_ready_pct);
    vif.wready <= chance(w_ready_pct);
    if (pace_ar) vif.arready <= paced_ready();
    else vif.arready <= chance(ar_ready_pct);
  endfunction

  function trv_axi_addr_t ar_pins();
    trv_axi_addr_t ar;
    ar.id = vif.arid;
    ar.addr = vif.araddr;
    ar.len = vif.arlen;
    ar.size = vif.arsize;
    ar.burst = vif.arburst;
    ar.cache = vif.arcache;
    ar.prot = vif.arprot;
    ar.user = vif.aruser;
    return ar;
  endfunction

  // An AR stays presented and unchanged until taken. A new AR must not
  // carry the ARID of a read whose last R beat has not been taken, except
  // in the cycle that takes that beat.
  function void check_ar_hold();
    trv_axi_addr_t ar;
    string problem;
    bit ending;
    ar = ar_pins();
    problem = hold_problem(ar_waiting, ar_held, vif.arvalid === 1'b1, ar);
    if (problem != "") begin
      ar_hold_faults++;
      tb_error($sformatf("m_axi%0d %s", master, problem));
    end
    ending = vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1 && vif.rid == ar.id;
    if (unique_arid && vif.arvalid === 1'b1 && !ar_waiting && arid_busy(ar.id, ending)) begin
      arid_reuse_faults++;
      tb_error($sformatf("m_axi%0d AR at %h presents ARID %02x of a read still outstanding", master,
                         ar.addr, ar.id));
    end
    ar_waiting = vif.arvalid === 1'b1 && vif.arready !== 1'b1;
    ar_held = ar;
  endfunction

  static function string hold_problem(bit waiting, trv_axi_addr_t held, bit valid, trv_axi_addr_t now);
    if (!waiting) return "";
    if (!valid) return $sformatf("AR id %02x at %h dropped before ARREADY", held.id, held.addr);
    if (!same_ar(now, held)) return $sformatf("AR id %02x at %h changed before ARREADY", held.id, held.addr);
    return "";
  endfunction

  static function bit same_ar(trv_axi_addr_t a, trv_axi_addr_t b);
    return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst &&
        a.cache == b.cache && a.prot == b.prot && a.user == b.user;
  endfunction

  // A read is outstanding until its last R beat is taken
  function bit arid_busy(bit [`TRV_M_ID_W-1:0] id, bit ending);
    if (r_pending[id].size() > 0) return 1;
    return r_current != null && r_current.ar.id == id && !ending;
  endfunction

  function bit paced_ready();
    bit paced;
    if (vif.arvalid !== 1'b1) return 0;
    paced = vif.araddr <= paced_last && vif.araddr + 64'((int'(vif.arlen) + 1) * 64) > paced_first;
    if (vif.arready === 1'b1) begin
      if (paced && pass_ars > 0) pass_ars--;
      return 0;
    end
    return !paced || pass_ars > 0;
  endfunction

  function void pair_writes();
    while (aw_queue.size() > 0 && w_data.size() > int'(aw_queue[0].len)) begin
      trv_mem_write write = new();
      write.master = master;
      write.aw = aw_queue.pop_front();
      write.aw_cycle = aw_cycles.pop_front();
      for (int i = 0; i <= int'(write.aw.len); i++) begin
        bit last;
        write.data.push_back(w_data.pop_front());
        write.strb.push_back(w_strb.pop_front());
        write.w_cycle = w_cycles.pop_front();
        last = w_last.pop_front();
        tb_check(last == (i == int'(write.aw.len)),
                 $sformatf("m_axi%0d WLAST wrong on beat %0d of %0d", master, i, write.aw.len + 1));
      end
      write.due = cycle + longint'(b_latency) + longint'(rand_range(0, jitter));
      write.resp = (bresp_error_pct > 0 && chance(bresp_error_pct)) ? `TRV_AXI_RESP_SLVERR : bresp;
      b_pending[write.aw.id].push_back(write);
      write_log.push_back(write);
    end
  endfunction

  function void step_b();
    if (b_current != null && vif.bready) begin
      apply(b_current);
      b_current.b_cycle = cycle;
      visible_log.push_back(b_current);
      writes_out--;
      b_current = null;
    end
    if (b_current == null && chance(b_valid_pct)) begin
      longint best;
      int best_id;
      best_id = -1;
      foreach (b_pending[id]) begin
        if (b_pending[id].size() > 0 && b_pending[id][0].due <= cycle &&
            (best_id < 0 || b_pending[id][0].due < best)) begin
          best = b_pending[id][0].due;
          best_id = id;
        end
      end
      if (best_id >= 0) b_current = b_pending[best_id].pop_front();
    end
    if (b_current != null) begin
      vif.bvalid <= 1'b1;
      vif.bid <= b_current.aw.id;
      vif.bresp <= b_current.resp;
    end else vif.bvalid <= 1'b0;
  endfunction

  function void apply(trv_mem_write write);
    for (int beat = 0; beat <= int'(write.aw.len); beat++) begin
      for (int lane = 0; lane < `TRV_BEAT_BYTES; lane++) begin
        if (write.strb[beat][lane])
          mem[write.aw.addr+64'(beat*64+lane)] = write.data[beat][8*lane+:8];
      end
    end
  endfunction

  // The data of a burst is read when its first beat is presented, so a beat
  // held by RREADY never changes under a later write.
  function void snapshot(trv_mem_read read);
    for (int beat = 0; beat <= int'(read.ar.len); beat++) begin
      bit [`TRV_DATA_W-1:0] data;
      for (int lane = 0; lane < `TRV_BEAT_BYTES; lane++)
        data[8*lane+:8] = peek(read.ar.addr + 64'(beat * 64 + lane));
      read.beats.push_back(data);
    end
  endfunction

  function void step_r();
    if (r_current != null && vif.rvalid && vif.rready) begin
      r_beats++;
      r_current.beat++;
      if (r_current.beat > int'(r_current.ar.len)) begin
        r_current.last_cycle = cycle;
        reads_out--;
        r_current = null;
      end
    end
    if (r_current == null) begin
      longint best;
      int best_id;
      int ready_ids[$];
      best_id = -1;
      foreach (r_pending[id]) begin
        if (r_pending[id].size() > 0 && r_pending[id][0].due <= cycle) begin
          ready_ids.push_back(id);
          if (best_id < 0 || r_pending[id][0].due < best) begin
            best = r_pending[id][0].due;
            best_id = id;
          end
        end
      end
      if (r_any_order && ready_ids.size() > 1) begin
        int pick;
        pick = ready_ids[rand_range(0, ready_ids.size() - 1)];
        if (pick != best_id) r_reordered++;
        best_id = pick;
      end
      if (best_id >= 0) begin
        r_current = r_pending[best_id].pop_front();
        snapshot(r_current);
      end
    end
    if (r_current != null && (vif.rvalid && !vif.rready || chance(r_valid_pct))) begin
      vif.rvalid <= 1'b1;
      vif.rid <= r_current.ar.id;
      vif.rdata <= r_current.beats[r_current.beat];
      vif.rresp <= (r_current.error_beat >= 0 && r_current.beat >= r_current.error_beat) ?
          r_current.error_resp : `TRV_AXI_RESP_OKAY;
      vif.rlast <= (r_current.beat == int'(r_current.ar.len));
    end else vif.rvalid <= 1'b0;
  endfunction
endclass

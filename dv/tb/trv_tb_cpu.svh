// ============================================================================
// trv_tb_cpu.svh : CPU master on s_axi and APB4 driver
// ============================================================================

class trv_cpu_req;
  bit                   write;
  bit [`TRV_S_ID_W-1:0]   id;
  bit [`TRV_S_ADDR_W-1:0] addr;
  bit [7:0]             len;
  bit [2:0]             size = 3'd6;
  bit [1:0]             burst = `TRV_AXI_BURST_INCR;
  bit [`TRV_DATA_W-1:0] wdata[$];
  bit [`TRV_STRB_W-1:0] wstrb[$];

  // Results
  bit [1:0]             resp;
  bit [`TRV_DATA_W-1:0] rdata[$];
  bit [1:0]             rresp[$];
  longint               issue_cycle;
  longint               addr_cycle;
  longint               w_last_cycle;
  longint               first_resp_cycle;
  longint               resp_cycle;
  bit                   done;

  // Expectations, filled by the scoreboard
  bit                   exp_known;
  bit [1:0]             exp_resp;
  bit [7:0]             exp_bytes[bit [63:0]];
  bit                   exp_all_ones;
  string                note;
  int                   port;
  trv_tlp               last_cpl;

  function string kind();
    if (write) return "write";
    return "read";
  endfunction

  // Bytes the transfer spans, start and end (exclusive)
  function bit [63:0] span_start();
    return 64'(addr);
  endfunction

  function bit [63:0] span_end();
    bit [63:0] aligned;
    aligned = 64'(addr) & ~((64'd1 << size) - 1);
    return aligned + (64'(len) + 1) * (64'd1 << size);
  endfunction

  function int beats();
    return int'(len) + 1;
  endfunction

  static function trv_cpu_req make_read(bit [7:0] id_value, bit [47:0] addr_value, int bytes);
    trv_cpu_req req = new();
    req.write = 0;
    req.id = id_value;
    req.addr = addr_value;
    if (bytes <= 64 && (int'(addr_value[5:0]) + bytes) <= 64) begin
      int size_log;
      size_log = 0;
      while ((1 << size_log) < bytes) size_log++;
      req.size = 3'(size_log);
      req.len = 0;
    end else begin
      req.size = 3'd6;
      req.len = 8'((int'(addr_value[5:0]) + bytes + 63) / 64 - 1);
    end
    return req;
  endfunction

  // A write of a contiguous byte range, strobes cleared outside it
  static function trv_cpu_req make_write(bit [7:0] id_value, bit [47:0] addr_value,
                                         byte_queue_t bytes);
    trv_cpu_req req = new();
    int first;
    int count;
    req.write = 1;
    req.id = id_value;
    req.addr = addr_value;
    req.size = 3'd6;
    first = int'(addr_value[5:0]);
    count = (first + bytes.size() + 63) / 64;
    req.len = 8'(count - 1);
    for (int beat = 0; beat < count; beat++) begin
      bit [`TRV_DATA_W-1:0] data;
      bit [`TRV_STRB_W-1:0] strb;
      for (int lane = 0; lane < 64; lane++) begin
        int index;
        index = beat * 64 + lane - first;
        data[8*lane+:8] = 8'($urandom);
        strb[lane] = 0;
        if (index >= 0 && index < bytes.size()) begin
          data[8*lane+:8] = bytes[index];
          strb[lane] = 1;
        end
      end
      req.wdata.push_back(data);
      req.wstrb.push_back(strb);
    end
    return req;
  endfunction
endclass

class trv_axi_cpu;
  virtual trv_cpu_if vif;

  int         valid_pct = 85;
  int         ready_pct = 85;
  trv_cpu_req aw_queue[$];
  trv_cpu_req w_queue[$];
  trv_cpu_req ar_queue[$];
  trv_cpu_req b_wait[bit [7:0]][$];
  trv_cpu_req r_wait[bit [7:0]][$];
  trv_cpu_req done_queue[$];
  bit         aw_on;
  bit         w_on;
  bit         ar_on;
  int         w_beat;
  int         outstanding;

  // With w_lag set, each W beat waits that many cycles after the AW
  // handshake of its write and after the W handshake before it
  int         w_lag;
  longint     w_taken_cycle;

  function new(virtual trv_cpu_if vif_handle);
    vif = vif_handle;
  endfunction

  function void issue(trv_cpu_req req);
    req.issue_cycle = cycle;
    outstanding++;
    if (req.write) begin
      aw_queue.push_back(req);
      w_queue.push_back(req);
      b_wait[req.id].push_back(req);
    end else begin
      ar_queue.push_back(req);
      r_wait[req.id].push_back(req);
    end
  endfunction

  function bit idle();
    return outstanding == 0;
  endfunction

  task run();
    drive_reset();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) drive_reset();
      else step();
    end
  endtask

  function void drive_reset();
    aw_on = 0;
    w_on = 0;
    ar_on = 0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.awaddr <= 48'({$urandom, $urandom});
    vif.araddr <= 48'({$urandom, $urandom});
    vif.awid <= 8'($urandom);
    vif.arid <= 8'($urandom);
    vif.awlen <= 8'($urandom);
    vif.arlen <= 8'($urandom);
    vif.wlast <= 1'($urandom);
    vif.wstrb <= {$urandom, $urandom};
    vif.bready <= 1'($urandom);
    vif.rready <= 1'($urandom);
  endfunction

  function void step();
    // Requests
    if (aw_on && vif.awready) begin
      aw_queue[0].addr_cycle = cycle;
      void'(aw_queue.pop_front());
      aw_on = 0;
    end
    if (w_on && vif.wready) begin
      w_beat++;
      w_on = 0;
      w_taken_cycle = cycle;
      if (w_beat == w_queue[0].beats()) begin
        w_queue[0].w_last_cycle = cycle;
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end
    if (ar_on && vif.arready) begin
      ar_queue[0].addr_cycle = cycle;
      void'(ar_queue.pop_front());
      ar_on = 0;
    end

    // Responses
    if (vif.bvalid) begin
      check_b_after_w(vif.bid);
      response_seen(b_wait, vif.bid, "B");
    end
    if (vif.rvalid) response_seen(r_wait, vif.rid, "R");
    if (vif.bvalid && vif.bready) begin
      trv_cpu_req req;
      if (!b_wait.exists(vif.bid) || b_wait[vif.bid].size() == 0)
        tb_error($sformatf("s_axi B with ID %02x and no write outstanding", vif.bid));
      else begin
        req = b_wait[vif.bid].pop_front();
        req.resp = vif.bresp;
        finish(req);
      end
    end
    if (vif.rvalid && vif.rready) begin
      trv_cpu_req req;
      if (!r_wait.exists(vif.rid) || r_wait[vif.rid].size() == 0)
        tb_error($sformatf("s_axi R with ID %02x and no read outstanding", vif.rid));
      else begin
        // Beats of other IDs may come between those of one read, so RLAST
        // is checked against the beat count of the read of this ID
        req = r_wait[vif.rid][0];
        req.rdata.push_back(vif.rdata);
        req.rresp.push_back(vif.rresp);
        check_count++;
        if (vif.rlast ? req.rdata.size() != req.beats() : req.rdata.size() == req.beats())
          tb_error($sformatf("s_axi R id %02x at %h: RLAST %0d on beat %0d of %0d", vif.rid, req.addr, vif.rlast,
                             req.rdata.size(), req.beats()));
        if (vif.rlast) begin
          void'(r_wait[vif.rid].pop_front());
          req.resp = vif.rresp;
          finish(req);
        end
      end
    end

    drive();
  endfunction

  function void response_seen(ref trv_cpu_req waiting[bit [7:0]][$], input bit [7:0] id,
                              input string channel);
    if (waiting.exists(id) && waiting[id].size() > 0 && waiting[id][0].first_resp_cycle == 0)
      waiting[id][0].first_resp_cycle = cycle;
  endfunction

  // AXI4 lets BVALID rise only after the last W handshake of its write
  function void check_b_after_w(bit [7:0] id);
    trv_cpu_req req;
    int taken;
    if (!b_wait.exists(id) || b_wait[id].size() == 0 || b_wait[id][0].first_resp_cycle != 0) return;
    req = b_wait[id][0];
    check_count++;
    if (req.w_last_cycle == cycle)
      tb_error($sformatf("s_axi BVALID for write id %02x at %h in the cycle of its last W handshake", id,
                         req.addr));
    if (req.w_last_cycle != 0) return;
    taken = (w_queue.size() > 0 && w_queue[0] == req) ? w_beat : 0;
    tb_error($sformatf("s_axi BVALID for write id %02x at %h with %0d of its %0d W beats taken", id, req.addr,
                       taken, req.beats()));
  endfunction

  function bit w_due();
    if (w_lag == 0) return 1;
    if (w_queue[0].addr_cycle == 0) return 0;
    return cycle >= w_queue[0].addr_cycle + longint'(w_lag) && cycle >= w_taken_cycle + longint'(w_lag);
  endfunction

  function void finish(trv_cpu_req req);
    req.resp_cycle = cycle;
    req.done = 1;
    outstanding--;
    done_queue.push_back(req);
  endfunction

  function void drive();
    if (!aw_on && aw_queue.size() > 0 && chance(valid_pct)) begin
      aw_on = 1;
      vif.awid <= aw_queue[0].id;
      vif.awaddr <= aw_queue[0].addr;
      vif.awlen <= aw_queue[0].len;
      vif.awsize <= aw_queue[0].size;
      vif.awburst <= aw_queue[0].burst;
      vif.awlock <= 1'b0;
      vif.awcache <= 4'b0011;
      vif.awprot <= 3'b000;
    end
    vif.awvalid <= aw_on;

    if (!w_on && w_queue.size() > 0 && chance(valid_pct) && w_due()) begin
      w_on = 1;
      vif.wdata <= w_queue[0].wdata[w_beat];
      vif.wstrb <= w_queue[0].wstrb[w_beat];
      vif.wlast <= (w_beat == w_queue[0].beats() - 1);
    end
    vif.wvalid <= w_on;

    if (!ar_on && ar_queue.size() > 0 && chance(valid_pct)) begin
      ar_on = 1;
      vif.arid <= ar_queue[0].id;
      vif.araddr <= ar_queue[0].addr;
      vif.arlen <= ar_queue[0].len;
      vif.arsize <= ar_queue[0].size;
      vif.arburst <= ar_queue[0].burst;
      vif.arlock <= 1'b0;
      vif.arcache <= 4'b0011;
      vif.arprot <= 3'b000;
    end
    vif.arvalid <= ar_on;

    vif.bready <= chance(ready_pct);
    vif.rready <= chance(ready_pct);
  endfunction
endclass

// ----------------------------------------------------------------------------
// APB4 driver
// ----------------------------------------------------------------------------
class trv_apb;
  virtual trv_apb_if vif;
  semaphore          lock;
  int                wait_limit = 64;

  function new(virtual trv_apb_if vif_handle);
    vif = vif_handle;
    lock = new(1);
  endfunction

  function void drive_idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'($urandom);
    vif.paddr <= 16'($urandom);
    vif.pwdata <= $urandom;
    vif.pstrb <= 4'($urandom);
    vif.pprot <= 3'($urandom);
  endfunction

  // With at_once set the setup phase starts in the current cycle, which lets a
  // test place an access in the first cycle after reset.
  task access(input bit write, input bit [15:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
              output bit [31:0] rdata, output bit slverr, input bit at_once = 0);
    int waits;
    lock.get();
    if (!at_once) @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (!vif.pready && waits < wait_limit);
    if (!vif.pready) tb_error($sformatf("APB access to %04x never completed", addr));
    rdata = vif.prdata;
    slverr = vif.pslverr;
    drive_idle();
    lock.put();
  endtask
endclass

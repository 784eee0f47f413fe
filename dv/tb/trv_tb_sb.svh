// ============================================================================
// trv_tb_sb.svh : scoreboard and endpoint models
// ============================================================================

class trv_ib_write;
  int                   port;
  int                   seq;
  trv_tlp               tlp;
  trv_route_e           route;
  int                   master;
  int                   target;
  bit [63:0]            aw_addr;
  int                   beats;
  bit [`TRV_DATA_W-1:0] data[$];
  bit [`TRV_STRB_W-1:0] strb[$];
  trv_mem_write         seen;
  bit                   must_write;
  bit                   may_write;

  function bit complete_before(longint limit);
    return seen != null && seen.b_cycle != 0 && seen.b_cycle < limit;
  endfunction
endclass

class trv_ib_read;
  int     port;
  int     seq;
  trv_tlp tlp;
  trv_tlp cpls[$];
  int     next;
  longint first_cycle;
  bit     rresp_error;
endclass

class trv_ob_write;
  trv_cpu_req req;
  int         port;
  bit [7:0]   bytes[bit [63:0]];
  bit [63:0]  next_addr;
  bit [63:0]  end_addr;
  int         tlps;
endclass

class trv_ob_read;
  trv_cpu_req  req;
  int          port;
  trv_decode_e kind;
  trv_tlp      expected;
  trv_tlp      sent;
  int          cpl_count;
  int          cpl_sent;
  longint      posted_b_cycle;
endclass

class trv_scoreboard;
  trv_ref_model  model;
  trv_dll_model  dll[PORTS];
  trv_axi_mem    mem[MASTERS];
  trv_axi_cpu    cpu;

  // Inbound expectations
  int            seq[PORTS];
  trv_ib_write   wr_hist[PORTS][$];
  trv_ib_write   wr_wait[MASTERS][PORTS][$];
  trv_ib_read    rd_wait[PORTS][$];
  trv_tlp        peer_wait[PORTS][$];

  // INTx levels as released, and the messages still to change them
  bit            intx_level[PORTS][4];
  bit            intx_seen[PORTS][4];
  trv_tlp        intx_wait[PORTS][4][$];

  // Outbound expectations
  trv_ob_write   obw_wait[PORTS][$];
  trv_ob_read    obr_wait[PORTS][$];
  trv_ob_read    obr_tag[PORTS][32];
  trv_ob_read    np_seen[PORTS][$];
  trv_ob_read    obr_open[$];
  trv_cpu_req    cpu_open[$];

  // Endpoint behind each port
  bit            auto_respond[PORTS];
  bit [7:0]      dev_mem[PORTS][bit [63:0]];
  trv_tlp        resp_queue[$];
  longint        resp_due[$];
  int            resp_delay_min = 20;
  int            resp_delay_max = 120;
  int            split_pct = 30;

  // Error completions and poisoned data from the endpoint, in percent
  int            cpl_error_pct;
  int            poison_pct;

  // Work of a contained port that may still reach memory, and the s_axi
  // requests that may be answered either normally or with the error response
  trv_ib_write   ghost_writes[$];
  trv_ib_read    ghost_reads[$];
  trv_cpu_req    either_req[$];
  bit [1:0]      either_resp[$];
  bit            either_ones[$];
  bit            intx_cleared[PORTS];

  // Transmit log for golden comparisons
  bit            keep_log;
  trv_tlp        tx_log[PORTS][$];

  // Statistics
  int            writes_checked;
  int            reads_checked;
  int            cpls_checked;
  int            ob_tlps_checked;
  int            cpu_checked;
  int            intx_checked;
  int            rresp_error_cpls;
  int            error_cpls_sent;
  int            poisoned_sent;
  int            reads_done[PORTS];
  longint        cpl_bytes[PORTS];
  longint        cpl_first_cycle[PORTS];
  longint        cpl_last_cycle[PORTS];
  longint        cpl_beats[PORTS];

  function new(trv_ref_model model_handle);
    model = model_handle;
    foreach (auto_respond[p]) auto_respond[p] = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Inbound TLPs, registered in the order they enter the DLL model
  // --------------------------------------------------------------------------
  function void expect_inbound(int port, trv_tlp tlp);
    string drop;
    bit answer_ur;
    tlp.seq = seq[port]++;
    if (trace) $display("[%0d] port %0d rx %0d %s", cycle, port, tlp.seq, tlp.show());
    drop = model.inbound_check(port, tlp, answer_ur);
    if (drop != "") begin
      trv_ib_write write = new();
      write.port = port;
      write.seq = tlp.seq;
      write.tlp = tlp;
      write.route = ROUTE_DROP;
      if (tlp.is_mwr()) wr_hist[port].push_back(write);
      if (answer_ur) begin
        trv_ib_read read = new();
        read.port = port;
        read.seq = tlp.seq;
        read.tlp = tlp;
        read.cpls.push_back(model.ur_completion(port, tlp));
        rd_wait[port].push_back(read);
      end
      return;
    end
    if (tlp.is_mwr()) expect_write(port, tlp);
    else if (tlp.is_msg() && tlp.msg_code >= `TRV_MSG_ASSERT_INTA &&
             tlp.msg_code <= `TRV_MSG_DEASSERT_INTD) begin
      int pin;
      bit level;
      pin = int'(tlp.msg_code[1:0]);
      level = tlp.msg_code < `TRV_MSG_DEASSERT_INTA;
      if (level != intx_level[port][pin]) intx_wait[port][pin].push_back(tlp);
      intx_level[port][pin] = level;
    end else if (tlp.is_mrd()) begin
      trv_ib_read read = new();
      read.port = port;
      read.seq = tlp.seq;
      read.tlp = tlp;
      model.read_completions(port, tlp, read.cpls);
      rd_wait[port].push_back(read);
    end else if (!tlp.is_cpl() && !tlp.is_msg() && tlp.tlp_class() == CLASS_NP) begin
      trv_ib_read read = new();
      read.port = port;
      read.seq = tlp.seq;
      read.tlp = tlp;
      read.cpls.push_back(model.ur_completion(port, tlp));
      rd_wait[port].push_back(read);
    end
  endfunction

  function void expect_write(int port, trv_tlp tlp);
    trv_ib_write write = new();
    write.port = port;
    write.seq = tlp.seq;
    write.tlp = tlp;
    write.route = model.route_write(port, tlp, write.target);
    write.master = int'(tlp.addr[12]);
    wr_hist[port].push_back(write);
    case (write.route)
      ROUTE_MEM, ROUTE_MSI: begin
        model.write_image(tlp, write.aw_addr, write.beats, write.data, write.strb);
        model.apply_write(tlp);
        wr_wait[write.master][port].push_back(write);
      end
      ROUTE_PEER: peer_wait[write.target].push_back(tlp);
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Memory writes seen on m_axi
  // --------------------------------------------------------------------------
  function void match_write(trv_mem_write seen);
    int port;
    int found;
    trv_ib_write write;
    port = int'(seen.aw.id);
    if (port >= PORTS) begin
      tb_error($sformatf("m_axi%0d AWID %0d is no port", seen.master, seen.aw.id));
      return;
    end
    found = -1;
    foreach (wr_wait[seen.master][port][i]) begin
      trv_ib_write candidate;
      candidate = wr_wait[seen.master][port][i];
      if (candidate.aw_addr == seen.aw.addr && candidate.beats == int'(seen.aw.len) + 1 &&
          image_equal(candidate, seen)) begin
        found = i;
        break;
      end
    end
    if (found < 0 && match_ghost(seen)) return;
    if (found < 0) begin
      string detail;
      detail = "no write of the port expected";
      if (wr_wait[seen.master][port].size() > 0)
        detail = image_difference(wr_wait[seen.master][port][0], seen);
      tb_error($sformatf("m_axi%0d write at %h len %0d from port %0d unexpected: %s", seen.master,
                         seen.aw.addr, seen.aw.len, port, detail));
      return;
    end
    write = wr_wait[seen.master][port][found];
    if (found > 0 && !write.tlp.relaxed())
      tb_error($sformatf("port %0d write %0d overtook write %0d on one AWID", port, write.seq,
                         wr_wait[seen.master][port][0].seq));
    wr_wait[seen.master][port].delete(found);
    write.seen = seen;
    seen.matched = 1;
    writes_checked++;
    tb_check(seen.aw.user == write.tlp.requester,
             $sformatf("port %0d write AWUSER %04x, expected %04x", port, seen.aw.user,
                       write.tlp.requester));
    check_write_order(write);
  endfunction

  // A write of a contained port that arrives after the port was forgotten
  function bit match_ghost(trv_mem_write seen);
    foreach (ghost_writes[i]) begin
      trv_ib_write write;
      write = ghost_writes[i];
      if (write.master != seen.master || write.port != int'(seen.aw.id) ||
          write.aw_addr != seen.aw.addr || write.beats != int'(seen.aw.len) + 1 ||
          !image_equal(write, seen))
        continue;
      if (!write.may_write)
        tb_error($sformatf("port %0d write %0d reached memory though received after the cutoff",
                           write.port, write.seq));
      write.seen = seen;
      seen.matched = 1;
      writes_checked++;
      ghost_writes.delete(i);
      return 1;
    end
    return 0;
  endfunction

  function bit image_equal(trv_ib_write write, trv_mem_write seen);
    for (int beat = 0; beat < write.beats; beat++) begin
      if (seen.strb[beat] != write.strb[beat]) return 0;
      for (int lane = 0; lane < `TRV_BEAT_BYTES; lane++) begin
        if (write.strb[beat][lane] && seen.data[beat][8*lane+:8] != write.data[beat][8*lane+:8])
          return 0;
      end
    end
    return 1;
  endfunction

  function string image_difference(trv_ib_write write, trv_mem_write seen);
    if (write.aw_addr != seen.aw.addr || write.beats != int'(seen.aw.len) + 1)
      return $sformatf("oldest expected is %h len %0d", write.aw_addr, write.beats - 1);
    for (int beat = 0; beat < write.beats; beat++) begin
      if (seen.strb[beat] != write.strb[beat])
        return $sformatf("beat %0d WSTRB %h, expected %h", beat, seen.strb[beat], write.strb[beat]);
      for (int lane = 0; lane < `TRV_BEAT_BYTES; lane++) begin
        if (write.strb[beat][lane] && seen.data[beat][8*lane+:8] != write.data[beat][8*lane+:8])
          return $sformatf("beat %0d lane %0d is %02x, expected %02x", beat, lane,
                           seen.data[beat][8*lane+:8], write.data[beat][8*lane+:8]);
      end
    end
    return "same image";
  endfunction

  // A write waits for earlier writes of its port on another destination, and
  // an MSI-window write for every earlier write.
  function void check_write_order(trv_ib_write write);
    bit barrier;
    if (write.tlp.relaxed()) return;
    barrier = write.route == ROUTE_MSI;
    foreach (wr_hist[write.port][i]) begin
      trv_ib_write earlier;
      earlier = wr_hist[write.port][i];
      if (earlier.seq >= write.seq) break;
      if (earlier.route != ROUTE_MEM && earlier.route != ROUTE_MSI) continue;
      if (write.tlp.id_ordered() && earlier.tlp.requester[1:0] != write.tlp.requester[1:0])
        continue;
      if (!barrier && (model.active[write.port].relaxed || earlier.master == write.master))
        continue;
      if (!earlier.complete_before(write.seen.aw_cycle))
        tb_error($sformatf("port %0d write %0d issued on AW before earlier write %0d had its B",
                           write.port, write.seq, earlier.seq));
    end
  endfunction

  function void check_barrier(int port, int barrier_seq, trv_tlp tlp, longint limit, string what);
    if (tlp.relaxed() && tlp.is_cpl()) return;
    foreach (wr_hist[port][i]) begin
      trv_ib_write earlier;
      earlier = wr_hist[port][i];
      if (earlier.seq >= barrier_seq) break;
      if (earlier.route != ROUTE_MEM && earlier.route != ROUTE_MSI) continue;
      if (tlp.id_ordered() && earlier.tlp.requester[1:0] != tlp.requester[1:0]) continue;
      if (!earlier.complete_before(limit))
        tb_error($sformatf("port %0d %s %0d released before earlier write %0d had its B", port,
                           what, barrier_seq, earlier.seq));
    end
  endfunction

  // The same rule as a test, to tell which of two identical reads was answered
  function bit barrier_met(int port, trv_tlp cpl, longint limit);
    if (cpl.relaxed()) return 1;
    foreach (wr_hist[port][i]) begin
      trv_ib_write earlier;
      earlier = wr_hist[port][i];
      if (earlier.seq >= cpl.seq) break;
      if (earlier.route != ROUTE_MEM && earlier.route != ROUTE_MSI) continue;
      if (cpl.id_ordered() && earlier.tlp.requester[1:0] != cpl.requester[1:0]) continue;
      if (!earlier.complete_before(limit)) return 0;
    end
    return 1;
  endfunction

  // Every AR must serve an open read of the same requester that it overlaps,
  // and a zero-length read must not reach memory.
  function void check_read_burst(trv_mem_read seen);
    bit [63:0] first;
    bit [63:0] last;
    bit served;
    first = seen.ar.addr;
    last = seen.ar.addr + (64'(seen.ar.len) + 1) * 64 - 1;
    served = 0;
    foreach (rd_wait[p]) begin
      foreach (rd_wait[p][i]) begin
        if (read_overlaps(rd_wait[p][i], seen.ar.user, first, last)) begin
          served = 1;
          if (seen.error_beat >= 0) rd_wait[p][i].rresp_error = 1;
        end
      end
    end
    foreach (ghost_reads[i]) served |= read_overlaps(ghost_reads[i], seen.ar.user, first, last);
    if (served) return;
    tb_error($sformatf("m_axi%0d AR at %h len %0d ARUSER %04x serves no open read", seen.master,
                       seen.ar.addr, seen.ar.len, seen.ar.user));
  endfunction

  function bit read_overlaps(trv_ib_read read, bit [15:0] user, bit [63:0] first,
                             bit [63:0] last);
    trv_tlp tlp;
    tlp = read.tlp;
    return tlp.is_mrd() && tlp.requester == user && !(tlp.length == 1 && tlp.fbe == 0) &&
        tlp.addr <= last && tlp.addr + 64'(tlp.length_dws() * 4) > first;
  endfunction

  // --------------------------------------------------------------------------
  // TLPs seen on a transmit stream
  // --------------------------------------------------------------------------
  function void transmit(int port, trv_tlp tlp);
    if (trace) $display("[%0d] port %0d tx %s", cycle, port, tlp.show());
    if (keep_log) tx_log[port].push_back(tlp);
    if (tlp.is_cpl()) inbound_completion(port, tlp);
    else if (tlp.is_mwr() && tlp.requester != port_rid(port)) peer_write(port, tlp);
    else if (tlp.is_mwr()) outbound_write(port, tlp);
    else if (tlp.is_mrd() || tlp.is_cfg()) outbound_request(port, tlp);
    else tb_error($sformatf("port %0d transmitted an unexpected TLP: %s", port, tlp.show()));
  endfunction

  function void inbound_completion(int port, trv_tlp tlp);
    int found;
    trv_ib_read read;
    trv_tlp want;
    string problem;
    int beats;
    longint passed;
    found = find_read(port, tlp);
    if (found < 0) begin
      tb_error($sformatf("port %0d completion for no open read: %s", port, tlp.show()));
      return;
    end
    read = rd_wait[port][found];
    want = read.cpls[read.next];
    passed = posted_passed(port, read, tlp);
    if (passed != 0)
      tb_error($sformatf("port %0d completion of read %0d passed a posted write answered at cycle %0d",
                         port, read.seq, passed));

    // An RRESP error ends the read with CA or UR for the bytes still owed
    if (read.rresp_error && tlp.status != `TRV_CPL_SC && want.status == `TRV_CPL_SC) begin
      tb_check((tlp.status == `TRV_CPL_CA || tlp.status == `TRV_CPL_UR) && tlp.data.size() == 0 &&
               tlp.byte_count == want.byte_count && tlp.completer == want.completer,
               $sformatf("port %0d read %0d ended by an RRESP error with %s, expected CA or UR for %0d bytes",
                         port, read.seq, tlp.show(), want.byte_count));
      cpls_checked++;
      rresp_error_cpls++;
      rd_wait[port].delete(found);
      reads_checked++;
      reads_done[port]++;
      return;
    end
    problem = compare_completion(read, tlp, want);
    if (problem != "")
      tb_error($sformatf("port %0d completion %0d of read %0d: %s (got %s, expected %s)", port,
                         read.next, read.seq, problem, tlp.show(), want.show()));
    if (read.next == 0) begin
      read.first_cycle = tlp.present_cycle;
      check_barrier(port, read.seq, read.tlp, tlp.present_cycle, "read");
    end
    cpls_checked++;
    if (cpl_first_cycle[port] == 0) cpl_first_cycle[port] = tlp.first_cycle;
    cpl_last_cycle[port] = tlp.last_cycle;
    cpl_bytes[port] += longint'(tlp.data.size());
    beats = (tlp.size_dws() + 15) / 16;
    cpl_beats[port] += longint'(beats);
    read.next++;
    if (read.next == read.cpls.size()) begin
      rd_wait[port].delete(found);
      reads_checked++;
      reads_done[port]++;
    end
  endfunction

  // Completions of different reads of a port may leave in any order, so a
  // completion is matched by Requester ID and tag. Where two open reads share
  // both, the one whose next completion it is takes it.
  function int find_read(int port, trv_tlp tlp);
    int found;
    found = -1;
    foreach (rd_wait[port][i]) begin
      trv_ib_read read;
      read = rd_wait[port][i];
      if (read.tlp.requester != tlp.requester || read.tlp.tag != tlp.tag) continue;
      if (found < 0) found = i;
      if (compare_completion(read, tlp, read.cpls[read.next]) == "") return i;
    end
    return found;
  endfunction

  // A completion without RO must follow every posted TLP of its port queued
  // before it. An s_axi write is queued by its B response, and the completion
  // no earlier than the eop of its request. Gives the B cycle of a write that
  // it passed, or 0.
  function longint posted_passed(int port, trv_ib_read read, trv_tlp tlp);
    if (tlp.relaxed() || read.tlp.last_cycle == 0) return 0;
    foreach (obw_wait[port][i]) begin
      longint answered;
      answered = obw_wait[port][i].req.resp_cycle;
      if (answered != 0 && answered < read.tlp.last_cycle) return answered;
    end
    return 0;
  endfunction

  function string compare_completion(trv_ib_read read, trv_tlp got, trv_tlp want);
    dw_queue_t got_dws;
    dw_queue_t want_dws;
    bit [63:0] start;
    bit [63:0] stop;
    bit [63:0] dw_addr;
    got_dws = got.pack();
    want_dws = want.pack();
    for (int i = 0; i < 3; i++) begin
      if (got_dws[i] != want_dws[i])
        return $sformatf("header DW %0d is %08x, expected %08x", i, got_dws[i], want_dws[i]);
    end
    if (got.data.size() != want.data.size()) return "payload size";
    if (want.status != `TRV_CPL_SC || (read.tlp.length == 1 && read.tlp.fbe == 0)) return "";
    start = read.tlp.addr + 64'(read.tlp.first_offset());
    stop = start + 64'(read.tlp.enabled_bytes());
    dw_addr = want.addr;
    for (int i = 0; i < want.data.size(); i++) begin
      bit [63:0] byte_addr;
      byte_addr = dw_addr + 64'(i);
      if (byte_addr >= start && byte_addr < stop && got.data[i] != want.data[i] &&
          !model.read_may_differ(read.tlp, byte_addr))
        return $sformatf("byte at %h is %02x, expected %02x", byte_addr, got.data[i], want.data[i]);
    end
    return "";
  endfunction

  function void peer_write(int port, trv_tlp tlp);
    dw_queue_t got;
    got = tlp.pack();
    foreach (peer_wait[port][i]) begin
      if (compare_dws(got, peer_wait[port][i].pack()) == "") begin
        peer_wait[port].delete(i);
        ob_tlps_checked++;
        return;
      end
    end
    tb_error($sformatf("port %0d peer write not expected: %s", port, tlp.show()));
  endfunction

  // Outbound MWr, checked byte for byte against the oldest open s_axi write
  function void outbound_write(int port, trv_tlp tlp);
    trv_ob_write write;
    int mps;
    bit [63:0] first;
    if (obw_wait[port].size() == 0) begin
      tb_error($sformatf("port %0d MWr with no s_axi write open: %s", port, tlp.show()));
      return;
    end
    write = obw_wait[port][0];
    mps = model.active[port].mps_bytes();
    first = tlp.addr + 64'(tlp.first_offset());
    tb_check(tlp.tc == 0 && tlp.attr == 0 && !tlp.ep && !tlp.td && tlp.at == 0,
             $sformatf("port %0d MWr TC, attributes or flags set: %s", port, tlp.show()));
    tb_check(tlp.header_dws() == ((tlp.addr > 64'hFFFF_FFFF) ? 4 : 3),
             $sformatf("port %0d MWr header size: %s", port, tlp.show()));
    tb_check(first == write.next_addr,
             $sformatf("port %0d MWr starts at %h, expected %h", port, first, write.next_addr));
    tb_check(tlp.length_dws() * 4 <= mps,
             $sformatf("port %0d MWr of %0d DW above MPS %0d", port, tlp.length_dws(), mps));
    tb_check(tlp.length_dws() == 1 ? tlp.lbe == 0 : (tlp.lbe != 0 && tlp.fbe != 0),
             $sformatf("port %0d MWr byte enables: %s", port, tlp.show()));
    for (int i = 0; i < tlp.length_dws() * 4; i++) begin
      bit [63:0] byte_addr;
      byte_addr = tlp.addr + 64'(i);
      if (tlp.byte_enabled(i)) begin
        if (!write.bytes.exists(byte_addr)) begin
          tb_error($sformatf("port %0d MWr writes %h, not strobed", port, byte_addr));
          break;
        end
        if (tlp.data[i] != write.bytes[byte_addr]) begin
          tb_error($sformatf("port %0d MWr byte %h is %02x, expected %02x", port, byte_addr,
                             tlp.data[i], write.bytes[byte_addr]));
          break;
        end
        write.bytes.delete(byte_addr);
        dev_mem[port][byte_addr] = tlp.data[i];
        write.next_addr = byte_addr + 1;
      end else if (write.bytes.exists(byte_addr) && byte_addr > first) begin
        tb_error($sformatf("port %0d MWr skips strobed byte %h", port, byte_addr));
        break;
      end
    end
    write.tlps++;
    ob_tlps_checked++;
    if (write.bytes.size() == 0) void'(obw_wait[port].pop_front());
    else if (tlp.length_dws() * 4 != mps && ((tlp.addr + 64'(tlp.length_dws() * 4)) & 64'(mps - 1)) != 0)
      tb_error($sformatf("port %0d MWr split at %h, neither MPS long nor MPS aligned", port,
                         write.next_addr));
    else if (!write.bytes.exists(write.next_addr)) begin
      // Next strobed byte after a hole
      bit [63:0] next;
      void'(write.bytes.first(next));
      write.next_addr = next;
    end
  endfunction

  function void outbound_request(int port, trv_tlp tlp);
    trv_ob_read read;
    int found;
    found = -1;
    foreach (obr_wait[port][i]) begin
      if (obr_wait[port][i].sent == null &&
          compare_dws(tlp.pack(), obr_wait[port][i].expected.pack(), 1, 32'h0000_FF00) == "") begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      string detail;
      detail = (obr_wait[port].size() > 0) ? obr_wait[port][0].expected.show() : "none";
      tb_error($sformatf("port %0d request not expected: %s (oldest open %s)", port, tlp.show(),
                         detail));
      return;
    end
    read = obr_wait[port][found];
    read.sent = tlp;
    ob_tlps_checked++;
    if (obr_tag[port][tlp.tag[4:0]] != null)
      tb_error($sformatf("port %0d tag %02x reused while outstanding", port, tlp.tag));
    obr_tag[port][tlp.tag[4:0]] = read;

    // A posted TLP whose B was seen before this request's address must lead
    foreach (obw_wait[port][i]) begin
      longint answered;
      answered = obw_wait[port][i].req.resp_cycle;
      if (answered != 0 && (read.posted_b_cycle == 0 || answered < read.posted_b_cycle))
        read.posted_b_cycle = answered;
    end
    check_posted_lead(port, read);

    if (auto_respond[port]) respond(port, read);
    else np_seen[port].push_back(read);
  endfunction

  function void check_posted_lead(int port, trv_ob_read read);
    if (read.posted_b_cycle != 0 && read.posted_b_cycle < read.req.addr_cycle)
      tb_error($sformatf("port %0d request passed a posted write answered at cycle %0d", port,
                         read.posted_b_cycle));
  endfunction

  // --------------------------------------------------------------------------
  // Endpoint behind a port
  // --------------------------------------------------------------------------
  function bit [7:0] device_byte(int port, bit [63:0] addr);
    return dev_mem[port].exists(addr) ? dev_mem[port][addr] : mem_init_byte(addr ^ 64'h33);
  endfunction

  function bit [31:0] config_value(trv_tlp request);
    return {8'h00, request.bus, request.dev, request.func, request.reg_dw[7:0]} ^ 32'hC0DE_0000;
  endfunction

  function void respond(int port, trv_ob_read read);
    trv_tlp request;
    trv_tlp cpls[$];
    request = read.sent;
    if (cpl_error_pct > 0 && chance(cpl_error_pct)) begin
      respond_error(port, read);
      return;
    end
    if (request.is_cfg()) begin
      byte_queue_t bytes;
      if (request.has_data()) begin
        cpls.push_back(trv_tlp::completion(request, device_rid(port), `TRV_CPL_SC, 4, 0, bytes));
        read.req.exp_resp = `TRV_AXI_RESP_OKAY;
      end else begin
        bit [31:0] value;
        value = config_value(request);
        for (int i = 0; i < 4; i++) bytes.push_back(value[8*i+:8]);
        cpls.push_back(trv_tlp::completion(request, device_rid(port), `TRV_CPL_SC, 4, 0, bytes));
        for (int i = 0; i < 4; i++)
          read.req.exp_bytes[{16'd0, read.req.addr[47:2], 2'b00}+64'(i)] = bytes[i];
        read.req.exp_resp = `TRV_AXI_RESP_OKAY;
      end
    end else begin
      int remaining;
      bit [63:0] dw_addr;
      bit [63:0] stop_dw;
      int first;
      remaining = request.enabled_bytes();
      first = request.first_offset();
      dw_addr = request.addr;
      stop_dw = request.addr + 64'(request.length_dws() * 4);
      for (bit [63:0] a = request.addr + 64'(first); a < request.addr + 64'(first + remaining); a++)
        read.req.exp_bytes[a] = device_byte(port, a);
      while (dw_addr < stop_dw) begin
        bit [63:0] next;
        byte_queue_t bytes;
        int count;
        next = stop_dw;
        if (next - dw_addr > 64'(model.active[port].mps_bytes()))
          next = (dw_addr + 64'(model.active[port].mps_bytes())) & ~64'h3F;
        if (chance(split_pct) && ((dw_addr | 63) + 1) < next) next = (dw_addr | 63) + 1;
        for (bit [63:0] a = dw_addr; a < next; a++) bytes.push_back(device_byte(port, a));
        cpls.push_back(trv_tlp::completion(request, device_rid(port), `TRV_CPL_SC, remaining,
                                           7'(dw_addr[6:0] + 64'(first)), bytes));
        count = int'(next - dw_addr) - first;
        if (next == stop_dw) count = remaining;
        remaining -= count;
        first = 0;
        dw_addr = next;
      end
      read.req.exp_resp = `TRV_AXI_RESP_OKAY;
      if (poison_pct > 0 && chance(poison_pct)) begin
        cpls[$].ep = 1;
        poisoned_sent++;
        read.req.exp_resp = model.error_resp(port);
        read.req.exp_all_ones = model.active[port].err_mode;
      end
    end
    read.cpl_count = cpls.size();
    foreach (cpls[i]) begin
      resp_queue.push_back(cpls[i]);
      resp_due.push_back(cycle + longint'(rand_range(resp_delay_min, resp_delay_max)));
      cpls[i].port = port;
    end
    read.req.exp_known = 1;
  endfunction

  // One completion with status UR or CA answers the whole request
  function void respond_error(int port, trv_ob_read read);
    trv_tlp request;
    trv_tlp cpl;
    byte_queue_t none;
    int count;
    bit [6:0] low;
    request = read.sent;
    count = request.is_cfg() ? 4 : request.enabled_bytes();
    low = request.is_cfg() ? 7'd0 : 7'(request.addr[6:0] + 64'(request.first_offset()));
    cpl = trv_tlp::completion(request, device_rid(port), chance(50) ? `TRV_CPL_UR : `TRV_CPL_CA,
                              count, low, none);
    cpl.port = port;
    if (request.is_cfg()) begin
      read.req.exp_resp = `TRV_AXI_RESP_OKAY;
      read.req.exp_all_ones = !request.has_data();
    end else begin
      read.req.exp_resp = model.error_resp(port);
      read.req.exp_all_ones = model.active[port].err_mode;
    end
    read.cpl_count = 1;
    error_cpls_sent++;
    resp_queue.push_back(cpl);
    resp_due.push_back(cycle + longint'(rand_range(resp_delay_min, resp_delay_max)));
    read.req.exp_known = 1;
  endfunction

  // Completions toward the block, registered when the DLL model takes them
  function void completion_sent(int port, trv_tlp cpl);
    trv_ob_read read;
    read = obr_tag[port][cpl.tag[4:0]];
    if (read == null) return;
    read.cpl_sent++;
    if (read.cpl_sent == read.cpl_count) begin
      read.req.last_cpl = cpl;
      read.req.port = port;
      obr_tag[port][cpl.tag[4:0]] = null;
      foreach (obr_wait[port][i]) begin
        if (obr_wait[port][i] == read) begin
          obr_wait[port].delete(i);
          break;
        end
      end
    end
  endfunction

  function void inject(int port, trv_tlp cpl);
    cpl.port = port;
    expect_inbound(port, cpl);
    dll[port].send(cpl);
    completion_sent(port, cpl);
  endfunction

  // --------------------------------------------------------------------------
  // s_axi requests and their responses
  // --------------------------------------------------------------------------
  function void cpu_request(trv_cpu_req req);
    int port;
    trv_decode_e kind;
    bit [63:0] span;
    kind = model.decode(req.addr, port);
    if (trace)
      $display("[%0d] s_axi %s id %02x at %h len %0d size %0d", cycle, req.kind(), req.id, req.addr,
               req.len, req.size);
    req.exp_known = 1;
    req.exp_resp = `TRV_AXI_RESP_OKAY;
    span = req.span_end() - req.span_start();
    cpu_open.push_back(req);

    // The local SLVERR cases come ahead of the decode
    if (req.burst != `TRV_AXI_BURST_INCR || (!req.write && (span > 512 || req.beats() > 64)) ||
        (kind != DEC_MEM && kind != DEC_DECERR && req.beats() > 1)) begin
      req.exp_resp = `TRV_AXI_RESP_SLVERR;
      req.note = "unsupported";
      return;
    end
    if (kind == DEC_DECERR) begin
      req.exp_resp = `TRV_AXI_RESP_DECERR;
      req.note = "decode miss";
      return;
    end
    case (kind)
      DEC_ROOT_HEADER: begin
        if (!req.write) begin
          bit [31:0] value;
          value = model.header_dw(port, int'({req.addr[11:2], 2'b00}), dll[port].link_up);
          for (int i = 0; i < 4; i++) req.exp_bytes[{16'd0, req.addr[47:2], 2'b00}+64'(i)] = value[8*i+:8];
        end
        req.note = "root header";
      end
      DEC_LOCAL: begin
        req.exp_all_ones = !req.write;
        req.note = "local configuration";
      end
      default: begin
        bit is_cfg;
        is_cfg = kind != DEC_MEM;
        if (!model.running[port]) begin
          req.note = "port not running";
          if (is_cfg) req.exp_all_ones = !req.write;
          else if (req.write) req.exp_resp = model.error_resp(port);
          else begin
            req.exp_resp = model.error_resp(port);
            req.exp_all_ones = model.active[port].err_mode;
          end
        end else if (req.write && !is_cfg) begin
          trv_ob_write write = new();
          write.req = req;
          write.port = port;
          for (int beat = 0; beat < req.beats(); beat++) begin
            for (int lane = 0; lane < 64; lane++) begin
              if (req.wstrb[beat][lane])
                write.bytes[{16'd0, req.addr[47:6], 6'd0}+64'(beat*64+lane)] =
                    req.wdata[beat][8*lane+:8];
            end
          end
          void'(write.bytes.first(write.next_addr));
          obw_wait[port].push_back(write);
          req.note = "memory write";
        end else begin
          trv_ob_read read = new();
          read.req = req;
          read.port = port;
          read.kind = kind;
          read.expected = is_cfg ? model.config_request(port, kind, req) :
              model.read_request(port, req);
          obr_wait[port].push_back(read);
          obr_open.push_back(read);
          req.exp_known = 0;
          req.note = is_cfg ? "configuration request" : "memory read";
        end
      end
    endcase
  endfunction

  function void cpu_response(trv_cpu_req req);
    string name;
    string problem;
    name = $sformatf("s_axi %s id %02x at %h (%s)", req.kind(), req.id, req.addr,
                     req.note);
    cpu_checked++;
    if (trace) $display("[%0d] %s answered %0d", cycle, name, req.resp);
    foreach (cpu_open[i]) begin
      if (cpu_open[i] == req) begin
        cpu_open.delete(i);
        break;
      end
    end
    claim_twin_request(req);
    if (answered_either(req)) return;
    problem = answer_problem(req);
    if (problem != "") tb_error($sformatf("%s %s", name, problem));
  endfunction

  // First way in which an answer departs from what is credited to its request
  function string answer_problem(trv_cpu_req req);
    if (!req.exp_known) return "answered before its TLP was seen";
    if (req.resp != req.exp_resp)
      return $sformatf("response %0d, expected %0d", req.resp, req.exp_resp);
    if (req.last_cpl != null) begin
      if (req.last_cpl.last_cycle == 0 || req.first_resp_cycle <= req.last_cpl.last_cycle)
        return "answered before its last completion arrived";
      if (!barrier_met(req.port, req.last_cpl, req.first_resp_cycle))
        return $sformatf("completion %0d released before an earlier write of port %0d had its B",
                         req.last_cpl.seq, req.port);
    end
    if (req.write) return "";
    if (req.rdata.size() != req.beats())
      return $sformatf("returned %0d beats, expected %0d", req.rdata.size(), req.beats());
    foreach (req.rresp[i]) begin
      if (req.rresp[i] != req.exp_resp)
        return $sformatf("beat %0d RRESP %0d, expected %0d", i, req.rresp[i], req.exp_resp);
    end
    if (req.exp_resp != `TRV_AXI_RESP_OKAY) return "";

    // A narrow burst carries one transfer a beat, each in its address lanes
    for (bit [63:0] a = req.span_start(); a < req.span_end(); a++) begin
      int beat;
      bit [7:0] got;
      bit [7:0] want;
      beat = int'((a >> req.size) - (req.span_start() >> req.size));
      if (beat >= req.rdata.size()) break;
      got = req.rdata[beat][8*int'(a[5:0])+:8];
      if (req.exp_all_ones) want = 8'hFF;
      else if (req.exp_bytes.exists(a)) want = req.exp_bytes[a];
      else continue;
      if (got != want) return $sformatf("byte %h is %02x, expected %02x", a, got, want);
    end
    return "";
  endfunction

  // Two open reads with equal headers and different IDs may send their TLPs in
  // either order, so the TLP credited to one of them changes owner when the
  // answer fits only the completion of the other.
  function void claim_twin_request(trv_cpu_req req);
    trv_ob_read own;
    trv_ob_read twin;
    trv_cpu_req other;
    bit own_tlp;
    bit own_arrived;
    int index;
    int slot;
    index = -1;
    foreach (obr_open[i]) begin
      if (obr_open[i].req == req) begin
        index = i;
        break;
      end
    end
    if (index < 0) return;
    own = obr_open[index];
    obr_open.delete(index);
    own_tlp = own.sent != null || req.exp_known;
    own_arrived = own_tlp && arrived(req);
    if (own_arrived && (answer_problem(req) == "" || either_accepts(req))) return;

    // A request whose own TLP is still unanswered takes a twin whose last
    // completion has arrived, and one whose own TLP has arrived takes only a
    // twin whose completion its answer matches
    slot = -1;
    foreach (obr_open[i]) begin
      trv_ob_read candidate;
      bit fits;
      candidate = obr_open[i];
      if (candidate.port != own.port || candidate.sent == null || candidate.req.done ||
          candidate.req.id == req.id || candidate.req.write != req.write)
        continue;
      if (own_tlp && !arrived(candidate.req)) continue;
      if (compare_dws(candidate.expected.pack(), own.expected.pack(), 1, 32'h0000_FF00) != "")
        continue;
      swap_expectations(req, candidate.req);
      fits = answer_problem(req) == "";
      swap_expectations(req, candidate.req);
      if (!fits && own_arrived) continue;
      if (slot < 0 || fits) begin
        twin = candidate;
        slot = i;
      end
      if (fits) break;
    end
    if (twin == null) return;
    if (trace)
      $display("[%0d] s_axi id %02x takes the TLP credited to id %02x", cycle, req.id, twin.req.id);

    // Requests trade places, expectations follow their TLP
    other = twin.req;
    twin.req = req;
    own.req = other;
    obr_open[slot] = own;
    swap_expectations(req, other);
    check_posted_lead(twin.port, twin);
  endfunction

  // The last completion has arrived and may have been released by now
  function bit arrived(trv_cpu_req req);
    return req.last_cpl != null && req.last_cpl.last_cycle != 0 &&
           barrier_met(req.port, req.last_cpl, cycle);
  endfunction

  function void swap_expectations(trv_cpu_req first, trv_cpu_req second);
    bit known;
    bit [1:0] resp;
    bit [7:0] bytes[bit [63:0]];
    bit ones;
    int port;
    trv_tlp cpl;
    known = first.exp_known;
    resp = first.exp_resp;
    bytes = first.exp_bytes;
    ones = first.exp_all_ones;
    port = first.port;
    cpl = first.last_cpl;
    first.exp_known = second.exp_known;
    first.exp_resp = second.exp_resp;
    first.exp_bytes = second.exp_bytes;
    first.exp_all_ones = second.exp_all_ones;
    first.port = second.port;
    first.last_cpl = second.last_cpl;
    second.exp_known = known;
    second.exp_resp = resp;
    second.exp_bytes = bytes;
    second.exp_all_ones = ones;
    second.port = port;
    second.last_cpl = cpl;
  endfunction

  // The error response is accepted in place of the normal answer
  function bit answered_either(trv_cpu_req req);
    int index;
    bit fits;
    index = either_index(req);
    if (index < 0) return 0;
    fits = either_fits(req, index);
    either_req.delete(index);
    either_resp.delete(index);
    either_ones.delete(index);
    if (!fits) return 0;
    drop_unsent(req);
    return 1;
  endfunction

  function bit either_accepts(trv_cpu_req req);
    int index;
    index = either_index(req);
    return index >= 0 && either_fits(req, index);
  endfunction

  function int either_index(trv_cpu_req req);
    foreach (either_req[i]) if (either_req[i] == req) return i;
    return -1;
  endfunction

  function bit either_fits(trv_cpu_req req, int index);
    if (req.resp != either_resp[index]) return 0;
    if (req.write || !either_ones[index]) return 1;
    for (bit [63:0] a = req.span_start(); a < req.span_end(); a++) begin
      int beat;
      beat = int'((a >> 6) - (req.span_start() >> 6));
      if (beat >= req.rdata.size() || req.rdata[beat][8*int'(a[5:0])+:8] != 8'hFF) return 0;
    end
    return 1;
  endfunction

  // A request answered with the error response sends no TLP after it
  function void drop_unsent(trv_cpu_req req);
    foreach (obr_wait[p]) begin
      for (int i = obr_wait[p].size() - 1; i >= 0; i--)
        if (obr_wait[p][i].req == req && obr_wait[p][i].sent == null) obr_wait[p].delete(i);
      for (int i = obw_wait[p].size() - 1; i >= 0; i--)
        if (obw_wait[p][i].req == req && obw_wait[p][i].tlps == 0) obw_wait[p].delete(i);
    end
  endfunction

  // A request dropped from every expectation, to be registered again
  function void forget_request(trv_cpu_req req);
    foreach (cpu_open[i]) begin
      if (cpu_open[i] == req) begin
        cpu_open.delete(i);
        break;
      end
    end
    for (int i = obr_open.size() - 1; i >= 0; i--)
      if (obr_open[i].req == req) obr_open.delete(i);
    for (int i = either_req.size() - 1; i >= 0; i--) begin
      if (either_req[i] == req) begin
        either_req.delete(i);
        either_resp.delete(i);
        either_ones.delete(i);
      end
    end
  endfunction

  // An INTx level changes only after the writes before its message
  function void check_intx();
    foreach (intx_seen[p, pin]) begin
      bit level;
      level = dll[p].vif.irq_intx[pin];
      if (level == intx_seen[p][pin]) continue;
      intx_seen[p][pin] = level;
      if (intx_cleared[p] && !level) begin
        intx_wait[p][pin].delete();
        continue;
      end
      if (intx_wait[p][pin].size() == 0) begin
        tb_error($sformatf("port %0d INT%c went %0d with no message", p, 8'("A" + pin), level));
        continue;
      end
      check_barrier(p, intx_wait[p][pin][0].seq, intx_wait[p][pin][0], cycle, "INTx message");
      intx_checked++;
      void'(intx_wait[p][pin].pop_front());
    end
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle processing
  // --------------------------------------------------------------------------
  function void step();
    foreach (mem[m]) begin
      while (mem[m].write_log.size() > 0) match_write(mem[m].write_log.pop_front());
      while (mem[m].read_log.size() > 0) check_read_burst(mem[m].read_log.pop_front());
    end
    foreach (dll[p]) begin
      while (dll[p].tx_got.size() > 0) transmit(p, dll[p].tx_got.pop_front());
    end
    while (cpu.done_queue.size() > 0) cpu_response(cpu.done_queue.pop_front());
    check_intx();
    for (int i = 0; i < resp_queue.size(); i++) begin
      if (resp_due[i] <= cycle) begin
        trv_tlp cpl;
        cpl = resp_queue[i];
        for (int j = 0; j < i; j++) begin
          if (resp_queue[j].port == cpl.port) begin
            cpl = null;
            break;
          end
        end
        if (cpl != null) begin
          resp_queue.delete(i);
          resp_due.delete(i);
          expect_inbound(cpl.port, cpl);
          dll[cpl.port].send(cpl);
          completion_sent(cpl.port, cpl);
          i--;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Containment of a port with a cutoff known to lie in [t_low, t_high]
  // --------------------------------------------------------------------------
  // Writes whose eop beat was taken before cycle t_low + 3 must reach memory,
  // those taken from cycle t_high + 3 on, or never sent, must not.
  function void contain_port(int port, longint t_low, longint t_high);
    foreach (wr_hist[port][i]) begin
      trv_ib_write write;
      longint taken;
      write = wr_hist[port][i];
      if (write.route != ROUTE_MEM && write.route != ROUTE_MSI) continue;
      taken = write.tlp.last_cycle;
      write.must_write = taken != 0 && taken < t_low + 3;
      write.may_write = taken != 0 && taken < t_high + 3;
      if (write.seen != null && !write.may_write)
        tb_error($sformatf("port %0d write %0d reached memory though received after the cutoff",
                           port, write.seq));
    end
    for (int m = 0; m < MASTERS; m++) begin
      foreach (wr_wait[m][port][i]) begin
        trv_ib_write write;
        write = wr_wait[m][port][i];
        write.route = ROUTE_DROP;
        ghost_writes.push_back(write);
        if (!write.must_write) begin
          for (int b = 0; b < write.tlp.length_dws() * 4; b++)
            if (write.tlp.byte_enabled(b)) model.host.delete(write.tlp.addr + 64'(b));
        end
      end
      wr_wait[m][port].delete();
    end
    foreach (rd_wait[port][i]) ghost_reads.push_back(rd_wait[port][i]);
    rd_wait[port].delete();
  endfunction

  function void report_ghosts();
    foreach (ghost_writes[i]) begin
      if (ghost_writes[i].must_write)
        tb_error($sformatf("port %0d write %0d received before the cutoff never reached memory",
                           ghost_writes[i].port, ghost_writes[i].seq));
    end
  endfunction

  function int open_items();
    int count;
    count = cpu_open.size() + resp_queue.size();
    foreach (rd_wait[p]) count += rd_wait[p].size() + peer_wait[p].size() + obw_wait[p].size();
    foreach (wr_wait[m, p]) count += wr_wait[m][p].size();
    foreach (intx_wait[p, pin]) count += intx_wait[p][pin].size();
    return count;
  endfunction

  function void report_open();
    foreach (wr_wait[m, p]) begin
      if (wr_wait[m][p].size() > 0)
        tb_error($sformatf("port %0d has %0d writes never seen on m_axi%0d, first at %h", p,
                           wr_wait[m][p].size(), m, wr_wait[m][p][0].aw_addr));
    end
    foreach (rd_wait[p]) begin
      if (rd_wait[p].size() > 0)
        tb_error($sformatf("port %0d has %0d reads not completed, first %s", p, rd_wait[p].size(),
                           rd_wait[p][0].tlp.show()));
      if (peer_wait[p].size() > 0)
        tb_error($sformatf("port %0d has %0d peer writes never sent", p, peer_wait[p].size()));
      if (obw_wait[p].size() > 0)
        tb_error($sformatf("port %0d has %0d s_axi writes not sent whole", p,
                           obw_wait[p].size()));
      for (int pin = 0; pin < 4; pin++) begin
        if (intx_wait[p][pin].size() > 0)
          tb_error($sformatf("port %0d INT%c level never followed its message", p, 8'("A" + pin)));
      end
    end
    foreach (cpu_open[i]) begin
      tb_error($sformatf("s_axi %s id %02x at %h never answered", cpu_open[i].kind(),
                         cpu_open[i].id, cpu_open[i].addr));
      break;
    end
  endfunction
endclass

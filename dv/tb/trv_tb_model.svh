// ============================================================================
// trv_tb_model.svh : transaction-level reference model
// ============================================================================

// ----------------------------------------------------------------------------
// Register set of one port
// ----------------------------------------------------------------------------
class trv_port_regs;
  bit [7:0]  sec;
  bit [7:0]  sub;
  bit [11:0] mem_base = 12'hFFF;
  bit [11:0] mem_limit;
  bit [43:0] pref_base = '1;
  bit [43:0] pref_limit;
  bit [51:0] msi_base = '1;
  bit [51:0] msi_limit;
  bit [31:0] cpl_timeout = 32'h0010_0000;
  bit [31:0] stall_timeout = 32'h0010_0000;
  bit [2:0]  mps;
  bit        rcb;
  bit        err_mode;
  bit        relaxed;
  bit        p2p_en;
  bit        mem_en;
  bit        bme;
  bit [4:0]  trig_en;
  bit [7:0]  int_line;

  function trv_port_regs copy();
    trv_port_regs other = new();
    other.sec = sec;
    other.sub = sub;
    other.mem_base = mem_base;
    other.mem_limit = mem_limit;
    other.pref_base = pref_base;
    other.pref_limit = pref_limit;
    other.msi_base = msi_base;
    other.msi_limit = msi_limit;
    other.cpl_timeout = cpl_timeout;
    other.stall_timeout = stall_timeout;
    other.mps = mps;
    other.rcb = rcb;
    other.err_mode = err_mode;
    other.relaxed = relaxed;
    other.p2p_en = p2p_en;
    other.mem_en = mem_en;
    other.bme = bme;
    other.trig_en = trig_en;
    other.int_line = int_line;
    return other;
  endfunction

  function bit [31:0] port_ctrl();
    return {14'd0, bme, mem_en, 5'd0, p2p_en, relaxed, err_mode, 3'd0, rcb, 1'b0, mps};
  endfunction

  // Read value of a configuration register at its block offset
  function bit [31:0] read(int offset);
    case (offset)
      REG_BUS:           return {16'd0, sub, sec};
      REG_MEM_BASE:      return {20'd0, mem_base};
      REG_MEM_LIMIT:     return {20'd0, mem_limit};
      REG_PREF_BASE_LO:  return pref_base[31:0];
      REG_PREF_BASE_HI:  return {20'd0, pref_base[43:32]};
      REG_PREF_LIMIT_LO: return pref_limit[31:0];
      REG_PREF_LIMIT_HI: return {20'd0, pref_limit[43:32]};
      REG_MSI_BASE_LO:   return msi_base[31:0];
      REG_MSI_BASE_HI:   return {12'd0, msi_base[51:32]};
      REG_MSI_LIMIT_LO:  return msi_limit[31:0];
      REG_MSI_LIMIT_HI:  return {12'd0, msi_limit[51:32]};
      REG_COMPLETION_TIMEOUT:   return cpl_timeout;
      REG_STALL_TIMEOUT: return stall_timeout;
      REG_PORT_CTRL:     return port_ctrl();
      REG_TRIG_EN:       return {27'd0, trig_en};
      default:                return 32'd0;
    endcase
  endfunction

  function void write(int offset, bit [31:0] value);
    case (offset)
      REG_BUS: {sub, sec} = value[15:0];
      REG_MEM_BASE: mem_base = value[11:0];
      REG_MEM_LIMIT: mem_limit = value[11:0];
      REG_PREF_BASE_LO: pref_base[31:0] = value;
      REG_PREF_BASE_HI: pref_base[43:32] = value[11:0];
      REG_PREF_LIMIT_LO: pref_limit[31:0] = value;
      REG_PREF_LIMIT_HI: pref_limit[43:32] = value[11:0];
      REG_MSI_BASE_LO: msi_base[31:0] = value;
      REG_MSI_BASE_HI: msi_base[51:32] = value[19:0];
      REG_MSI_LIMIT_LO: msi_limit[31:0] = value;
      REG_MSI_LIMIT_HI: msi_limit[51:32] = value[19:0];
      REG_COMPLETION_TIMEOUT: cpl_timeout = value;
      REG_STALL_TIMEOUT: stall_timeout = value;
      REG_PORT_CTRL: begin
        mps = (value[2:0] > 3'd2) ? 3'd2 : value[2:0];
        rcb = value[4];
        err_mode = value[8];
        relaxed = value[9];
        p2p_en = value[10];
        mem_en = value[16];
        bme = value[17];
      end
      REG_TRIG_EN: trig_en = value[4:0];
      default: ;
    endcase
  endfunction

  function int mps_bytes();
    return 128 << mps;
  endfunction

  function int rcb_bytes();
    return rcb ? 128 : 64;
  endfunction

  function bit in_mem(bit [63:0] addr);
    return addr[63:32] == 0 && mem_base <= mem_limit && addr[31:20] >= mem_base &&
        addr[31:20] <= mem_limit;
  endfunction

  function bit in_pref(bit [63:0] addr);
    return pref_base <= pref_limit && addr[63:20] >= pref_base && addr[63:20] <= pref_limit;
  endfunction

  function bit in_msi(bit [63:0] addr);
    return msi_base <= msi_limit && addr[63:12] >= msi_base && addr[63:12] <= msi_limit;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Outcomes
// ----------------------------------------------------------------------------
typedef enum int {
  ROUTE_MEM,
  ROUTE_MSI,
  ROUTE_PEER,
  ROUTE_DROP
} trv_route_e;

typedef enum int {
  DEC_ROOT_HEADER,
  DEC_LOCAL,
  DEC_CFG0,
  DEC_CFG1,
  DEC_MEM,
  DEC_DECERR
} trv_decode_e;

class trv_ref_model;
  trv_port_regs shadow[PORTS];
  trv_port_regs active[PORTS];
  bit [19:0]    ecam_base;
  bit           running[PORTS];
  bit [31:0]    golden_header[PORTS][HEADER_DWS];

  // Host memory as the block must leave it, and the Requester ID streams
  // that wrote each byte
  bit [7:0]     host[bit [63:0]];
  bit [3:0]     host_streams[bit [63:0]];

  function new();
    foreach (shadow[p]) begin
      shadow[p] = new();
      active[p] = new();
    end
  endfunction

  function void commit(int port, bit link_up);
    active[port] = shadow[port].copy();
    if (link_up) running[port] = 1;
  endfunction

  function bit [7:0] host_byte(bit [63:0] addr);
    return host.exists(addr) ? host[addr] : mem_init_byte(addr);
  endfunction

  // --------------------------------------------------------------------------
  // Inbound checks, the reason a TLP is dropped
  // --------------------------------------------------------------------------
  function string inbound_check(int port, trv_tlp tlp, output bit answer_ur);
    bit [7:0] bus;
    answer_ur = 0;
    if (!tlp.has_class() || tlp.td) return "malformed";
    if (tlp.has_data() && tlp.length_dws() * 4 > active[port].mps_bytes())
      return "payload above MPS";
    if (tlp.is_mem() && int'(tlp.addr[11:0]) + tlp.length_dws() * 4 > 4096)
      return "crosses 4 KB";
    if (!tlp.is_cpl() && !tlp.is_msg() && !byte_enables_valid(tlp)) return "byte enables";
    if (tlp.is_cpl()) return "";
    bus = tlp.requester[15:8];
    if (bus < active[port].sec || bus > active[port].sub) begin
      answer_ur = tlp.tlp_class() == CLASS_NP;
      return "bus range";
    end
    // Poison is checked on memory writes and messages with data only. Other
    // requests with data are unsupported and answered with UR whatever EP is.
    if (tlp.ep && tlp.has_data() && (tlp.is_mwr() || tlp.is_msg())) return "poisoned";
    if (tlp.is_mrd()) begin
      for (int q = 0; q < PORTS; q++) begin
        if (in_port_window(q, tlp.addr)) begin
          answer_ur = 1;
          return "peer read";
        end
      end
    end
    return "";
  endfunction

  // LBE is zero exactly when the request is one DW long
  function bit byte_enables_valid(trv_tlp tlp);
    return (tlp.length_dws() > 1) == (tlp.lbe != 0);
  endfunction

  // --------------------------------------------------------------------------
  // Inbound posted routing
  // --------------------------------------------------------------------------
  function bit in_port_window(int port, bit [63:0] addr);
    return active[port].in_mem(addr) || active[port].in_pref(addr);
  endfunction

  function trv_route_e route_write(int port, trv_tlp tlp, output int target);
    target = -1;
    if (active[port].in_msi(tlp.addr)) return ROUTE_MSI;
    if (in_port_window(port, tlp.addr)) return ROUTE_DROP;
    for (int q = 0; q < PORTS; q++) begin
      if (q != port && (active[q].in_mem(tlp.addr) || active[q].in_pref(tlp.addr))) begin
        target = q;
        return (active[port].p2p_en && running[q]) ? ROUTE_PEER : ROUTE_DROP;
      end
    end
    return ROUTE_MEM;
  endfunction

  // AXI image of a posted write
  function void write_image(trv_tlp tlp, output bit [63:0] aw_addr, output int beats,
                            output bit [`TRV_DATA_W-1:0] data[$],
                            output bit [`TRV_STRB_W-1:0] strb[$]);
    bit [63:0] last;
    aw_addr = {tlp.addr[63:6], 6'd0};
    last = tlp.addr + 64'(tlp.length_dws() * 4) - 1;
    beats = int'((last >> 6) - (tlp.addr >> 6)) + 1;
    data.delete();
    strb.delete();
    for (int beat = 0; beat < beats; beat++) begin
      data.push_back('0);
      strb.push_back('0);
    end
    for (int i = 0; i < tlp.length_dws() * 4; i++) begin
      bit [63:0] byte_addr;
      int offset;
      byte_addr = tlp.addr + 64'(i);
      offset = int'(byte_addr - aw_addr);
      if (tlp.byte_enabled(i)) begin
        data[offset/64][8*(offset%64)+:8] = tlp.data[i];
        strb[offset/64][offset%64] = 1'b1;
      end
    end
  endfunction

  function void apply_write(trv_tlp tlp);
    for (int i = 0; i < tlp.length_dws() * 4; i++) begin
      if (tlp.byte_enabled(i)) begin
        host[tlp.addr+64'(i)] = tlp.data[i];
        host_streams[tlp.addr+64'(i)] |= 4'b0001 << tlp.requester[1:0];
      end
    end
  endfunction

  // A read with IDO need not wait for writes of other streams, so a byte one
  // of them wrote may be read old or new.
  function bit read_may_differ(trv_tlp request, bit [63:0] addr);
    if (!request.id_ordered() || !host_streams.exists(addr)) return 0;
    return (host_streams[addr] & ~(4'b0001 << request.requester[1:0])) != 0;
  endfunction

  // --------------------------------------------------------------------------
  // Completions of an inbound read
  // --------------------------------------------------------------------------
  function void read_completions(int port, trv_tlp request, output trv_tlp cpls[$]);
    int total_dws;
    int done_dws;
    int remaining;
    bit [63:0] dw_addr;
    int mps;
    int rcb;
    cpls.delete();
    mps = active[port].mps_bytes();
    rcb = active[port].rcb_bytes();

    if (request.length == 1 && request.fbe == 0) begin
      byte_queue_t bytes;
      for (int i = 0; i < 4; i++) bytes.push_back(host_byte(request.addr + 64'(i)));
      cpls.push_back(trv_tlp::completion(request, port_rid(port), `TRV_CPL_SC, 1,
                                         {request.addr[6:2], 2'b00}, bytes));
      cpls[0].addr = request.addr;
      return;
    end

    total_dws = request.length_dws();
    remaining = request.enabled_bytes();
    dw_addr = request.addr;
    done_dws = 0;
    while (done_dws < total_dws) begin
      int dws;
      int first;
      int bytes_here;
      byte_queue_t bytes;
      dws = total_dws - done_dws;
      if (dws * 4 > mps) dws = (mps - int'(dw_addr % 64'(rcb))) / 4;
      first = (done_dws == 0) ? request.first_offset() : 0;
      for (int i = 0; i < dws * 4; i++) bytes.push_back(host_byte(dw_addr + 64'(i)));
      cpls.push_back(trv_tlp::completion(request, port_rid(port), `TRV_CPL_SC, remaining,
                                         7'(dw_addr[6:0] + 64'(first)), bytes));
      cpls[$].addr = dw_addr;
      bytes_here = dws * 4 - first;
      if (done_dws + dws == total_dws) bytes_here = remaining;
      remaining -= bytes_here;
      done_dws += dws;
      dw_addr += 64'(dws * 4);
    end
  endfunction

  function trv_tlp ur_completion(int port, trv_tlp request);
    byte_queue_t none;
    return trv_tlp::completion(request, port_rid(port), `TRV_CPL_UR, 4, 7'd0, none);
  endfunction

  // --------------------------------------------------------------------------
  // Outbound decode
  // --------------------------------------------------------------------------
  function trv_decode_e decode(bit [47:0] addr, output int port);
    port = -1;
    if (addr[47:28] == ecam_base) begin
      bit [7:0] bus;
      bit [4:0] dev;
      bit [2:0] func;
      bus = addr[27:20];
      dev = addr[19:15];
      func = addr[14:12];
      if (bus == 0) begin
        if (int'(dev) < PORTS && func == 0) begin
          port = int'(dev);
          return DEC_ROOT_HEADER;
        end
        return DEC_LOCAL;
      end

      // Where bus ranges overlap the lowest port claims the bus, as its
      // secondary bus or as one above it up to its subordinate bus
      for (int p = 0; p < PORTS; p++) begin
        if (active[p].sec == bus) begin
          port = p;
          return (dev == 0) ? DEC_CFG0 : DEC_LOCAL;
        end
        if (bus > active[p].sec && bus <= active[p].sub) begin
          port = p;
          return DEC_CFG1;
        end
      end
      return DEC_LOCAL;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (active[p].in_mem(64'(addr)) || active[p].in_pref(64'(addr))) begin
        port = p;
        return DEC_MEM;
      end
    end
    return DEC_DECERR;
  endfunction

  function bit [1:0] error_resp(int port);
    return active[port].err_mode ? `TRV_AXI_RESP_OKAY : `TRV_AXI_RESP_SLVERR;
  endfunction

  // Outbound MRd for an s_axi read
  function trv_tlp read_request(int port, trv_cpu_req req);
    return trv_tlp::mem_read(req.span_start(), int'(req.span_end() - req.span_start()),
                             port_rid(port), 8'h00);
  endfunction

  function trv_tlp config_request(int port, trv_decode_e kind, trv_cpu_req req);
    trv_tlp tlp = new();
    tlp.fmt = req.write ? `TRV_FMT_3DW_DATA : `TRV_FMT_3DW;
    tlp.tlp_type = (kind == DEC_CFG0) ? `TRV_TYPE_CFG0 : `TRV_TYPE_CFG1;
    tlp.length = 1;
    tlp.requester = port_rid(port);
    tlp.bus = req.addr[27:20];
    tlp.dev = req.addr[19:15];
    tlp.func = req.addr[14:12];
    tlp.reg_dw = req.addr[11:2];
    tlp.addr = 64'({req.addr[11:2], 2'b00});
    if (req.write) begin
      int lane;
      lane = int'({req.addr[5:2], 2'b00});
      tlp.fbe = req.wstrb[0][lane+:4];
      for (int i = 0; i < 4; i++) tlp.data.push_back(req.wdata[0][8*(lane+i)+:8]);
    end else tlp.fbe = 4'hF;
    return tlp;
  endfunction

  // --------------------------------------------------------------------------
  // Root port header
  // --------------------------------------------------------------------------
  function bit [31:0] header_dw(int port, int offset, bit link_up);
    trv_port_regs regs;
    regs = shadow[port];
    case (offset)
      'h00: return {16'h5250, 16'h1234};
      'h04: return {11'd0, 1'b1, 17'd0, regs.bme, regs.mem_en, 1'b0};
      'h08: return {24'h060400, 8'h00};
      'h0C: return 32'h0001_0000;
      'h18: return {8'h00, regs.sub, regs.sec, 8'h00};
      'h20: return {regs.mem_limit, 4'h0, regs.mem_base, 4'h0};
      'h24: return {regs.pref_limit[11:0], 4'h1, regs.pref_base[11:0], 4'h1};
      'h28: return regs.pref_base[43:12];
      'h2C: return regs.pref_limit[43:12];
      'h34: return 32'h0000_0040;
      'h3C: return {24'd0, regs.int_line};
      'h40: return 32'h0042_0010;
      'h44: return 32'h0000_8002;
      'h48: return {17'd0, 3'd2, 4'd0, regs.mps, 5'd0};
      'h4C: return 32'h0010_0045 + (32'(port) << 24);
      'h50: return {2'b00, link_up, 3'd0, 6'd4, 4'd5, 12'd0, regs.rcb, 3'd0};
      'h6C: return 32'h0000_003E;
      'h70: return 32'h0000_0005;
      default: return 32'h0;
    endcase
  endfunction

  // Bits of each header DW that the block shares with cocotbext-pcie, used to
  // compare this model with the golden header
  function bit [31:0] header_same_mask(int offset);
    case (offset)
      'h00: return 32'h0000_FFFF;
      'h04: return 32'h0010_0006;
      'h08: return 32'hFFFF_FFFF;
      'h0C: return 32'h00FF_0000;
      'h18: return 32'h00FF_FF00;
      'h20: return 32'hFFF0_FFF0;
      'h24: return 32'hFFFF_FFFF;
      'h28: return 32'hFFFF_FFFF;
      'h2C: return 32'hFFFF_FFFF;
      'h40: return 32'hFFFF_FFFF;
      'h48: return 32'h0000_70E0;
      'h50: return 32'h0000_0008;
      default: return 32'h0;
    endcase
  endfunction
endclass

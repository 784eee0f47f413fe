// ============================================================================
// trv_tb_tlp.svh : TLP object with encode and decode
// ============================================================================

typedef bit [31:0] dw_queue_t[$];
typedef bit [7:0] byte_queue_t[$];

class trv_tlp;
  bit [2:0]  fmt;
  bit [4:0]  tlp_type;
  bit [2:0]  tc;
  bit [2:0]  attr;
  bit        th;
  bit        td;
  bit        ep;
  bit [1:0]  at;
  bit [9:0]  length;
  bit [15:0] requester;
  bit [15:0] completer;
  bit [7:0]  tag;
  bit [3:0]  fbe;
  bit [3:0]  lbe;
  bit [63:0] addr;
  bit [2:0]  status;
  bit        bcm;
  bit [11:0] byte_count;
  bit [6:0]  lower_addr;
  bit [7:0]  msg_code;
  bit [31:0] msg_dw2;
  bit [31:0] msg_dw3;
  bit [7:0]  bus;
  bit [4:0]  dev;
  bit [2:0]  func;
  bit [9:0]  reg_dw;
  bit [7:0]  data[$];

  // Set by the models
  longint    first_cycle;
  longint    last_cycle;
  longint    present_cycle;
  int        port;
  int        seq;

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------
  function bit has_data();
    return fmt[1];
  endfunction

  function int header_dws();
    return fmt[0] ? 4 : 3;
  endfunction

  function int length_dws();
    return (length == 0) ? 1024 : int'(length);
  endfunction

  function int payload_dws();
    return has_data() ? length_dws() : 0;
  endfunction

  function int size_dws();
    return header_dws() + payload_dws();
  endfunction

  // Fmt 101 to 111 are reserved and name no credit class
  function bit has_class();
    return fmt < 3'b101;
  endfunction

  function bit is_mem();
    return tlp_type == `TRV_TYPE_MEM && fmt[2] == 1'b0;
  endfunction

  function bit is_mrd();
    return is_mem() && !has_data();
  endfunction

  function bit is_mwr();
    return is_mem() && has_data();
  endfunction

  function bit is_cfg();
    return (tlp_type == `TRV_TYPE_CFG0 || tlp_type == `TRV_TYPE_CFG1) && !fmt[0];
  endfunction

  function bit is_cpl();
    return tlp_type == `TRV_TYPE_CPL && !fmt[0];
  endfunction

  function bit is_msg();
    return (tlp_type & `TRV_TYPE_MSG_MASK) == `TRV_TYPE_MSG && fmt[0];
  endfunction

  function int tlp_class();
    if (is_cpl()) return CLASS_CPL;
    if (is_mwr() || is_msg()) return CLASS_P;
    return CLASS_NP;
  endfunction

  function int data_credits();
    return has_data() ? (length_dws() + 3) / 4 : 0;
  endfunction

  function bit relaxed();
    return attr[1];
  endfunction

  function bit id_ordered();
    return attr[2];
  endfunction

  // --------------------------------------------------------------------------
  // Byte enables from a byte range, as cocotbext-pcie sets them
  // --------------------------------------------------------------------------
  function void set_addr_be(bit [63:0] byte_addr, int byte_length);
    int first_pad;
    int last_pad;
    int dws;
    first_pad = int'(byte_addr[1:0]);
    last_pad = 3 - int'((byte_addr + 64'(byte_length) - 1) % 4);
    addr = {byte_addr[63:2], 2'b00};
    dws = (byte_length + first_pad + last_pad + 3) / 4;
    fbe = 4'(4'hF << first_pad);
    lbe = 4'(4'hF >> last_pad);
    if (byte_length == 0) begin
      dws = 1;
      fbe = 4'h0;
      lbe = 4'h0;
    end else if (dws == 1) begin
      fbe = fbe & lbe;
      lbe = 4'h0;
    end
    length = 10'(dws);
  endfunction

  function void set_payload(bit [63:0] byte_addr, byte_queue_t bytes);
    int first_pad;
    set_addr_be(byte_addr, bytes.size());
    first_pad = int'(byte_addr[1:0]);
    data.delete();
    for (int i = 0; i < length_dws() * 4; i++) begin
      if (i >= first_pad && i - first_pad < bytes.size()) data.push_back(bytes[i-first_pad]);
      else data.push_back(8'h00);
    end
  endfunction

  function int first_offset();
    if (fbe[0]) return 0;
    if (fbe[1]) return 1;
    if (fbe[2]) return 2;
    return 3;
  endfunction

  function int enabled_bytes();
    bit [3:0] last;
    int tail;
    if (length == 1 && fbe == 0) return 0;
    last = (length == 1) ? fbe : lbe;
    tail = last[3] ? 0 : last[2] ? 1 : last[1] ? 2 : 3;
    return length_dws() * 4 - first_offset() - tail;
  endfunction

  function bit byte_enabled(int index);
    int dw_index;
    dw_index = index / 4;
    if (dw_index == 0) return fbe[index%4];
    if (dw_index == length_dws() - 1) return lbe[index%4];
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Constructors
  // --------------------------------------------------------------------------
  static function trv_tlp mem_write(bit [63:0] byte_addr, byte_queue_t bytes, bit [15:0] rid,
                                    bit [7:0] tag_value = 0, bit [2:0] attr_value = 0);
    trv_tlp tlp = new();
    tlp.fmt = (byte_addr > 64'hFFFF_FFFF) ? `TRV_FMT_4DW_DATA : `TRV_FMT_3DW_DATA;
    tlp.tlp_type = `TRV_TYPE_MEM;
    tlp.requester = rid;
    tlp.tag = tag_value;
    tlp.attr = attr_value;
    tlp.set_payload(byte_addr, bytes);
    return tlp;
  endfunction

  static function trv_tlp mem_read(bit [63:0] byte_addr, int byte_length, bit [15:0] rid,
                                   bit [7:0] tag_value, bit [2:0] attr_value = 0);
    trv_tlp tlp = new();
    tlp.fmt = (byte_addr > 64'hFFFF_FFFF) ? `TRV_FMT_4DW : `TRV_FMT_3DW;
    tlp.tlp_type = `TRV_TYPE_MEM;
    tlp.requester = rid;
    tlp.tag = tag_value;
    tlp.attr = attr_value;
    tlp.set_addr_be(byte_addr, byte_length);
    return tlp;
  endfunction

  static function trv_tlp completion(trv_tlp request, bit [15:0] cid, bit [2:0] status_value,
                                     int count, bit [6:0] low, byte_queue_t dws_bytes);
    trv_tlp tlp = new();
    tlp.fmt = (dws_bytes.size() > 0) ? `TRV_FMT_3DW_DATA : `TRV_FMT_3DW;
    tlp.tlp_type = `TRV_TYPE_CPL;
    tlp.requester = request.requester;
    tlp.completer = cid;
    tlp.tag = request.tag;
    tlp.tc = request.tc;
    tlp.attr = request.attr;
    tlp.status = status_value;
    tlp.byte_count = 12'(count);
    tlp.lower_addr = low;
    tlp.data = dws_bytes;
    tlp.length = 10'(dws_bytes.size() / 4);
    return tlp;
  endfunction

  static function trv_tlp message(bit [7:0] code, bit [15:0] rid, bit [2:0] routing = 3'b000);
    trv_tlp tlp = new();
    tlp.fmt = `TRV_FMT_4DW;
    tlp.tlp_type = {2'b10, routing};
    tlp.requester = rid;
    tlp.msg_code = code;
    return tlp;
  endfunction

  function trv_tlp copy();
    trv_tlp tlp = new();
    void'(tlp.unpack(pack()));
    tlp.first_cycle = first_cycle;
    tlp.last_cycle = last_cycle;
    tlp.present_cycle = present_cycle;
    tlp.port = port;
    tlp.seq = seq;
    return tlp;
  endfunction

  // --------------------------------------------------------------------------
  // Encode
  // --------------------------------------------------------------------------
  function dw_queue_t pack();
    dw_queue_t dws;
    dws.push_back({fmt, tlp_type, 1'b0, tc, 1'b0, attr[2], 1'b0, th, td, ep, attr[1:0], at, length});
    if (is_cpl()) begin
      dws.push_back({completer, status, bcm, byte_count});
      dws.push_back({requester, tag, 1'b0, lower_addr});
    end else if (is_msg()) begin
      dws.push_back({requester, tag, msg_code});
      dws.push_back(msg_dw2);
      dws.push_back(msg_dw3);
    end else begin
      dws.push_back({requester, tag, lbe, fbe});
      if (is_cfg()) dws.push_back({bus, dev, func, 4'h0, reg_dw, 2'b00});
      else if (fmt[0]) begin
        dws.push_back(addr[63:32]);
        dws.push_back({addr[31:2], 2'b00});
      end else dws.push_back({addr[31:2], 2'b00});
    end
    if (has_data()) begin
      for (int i = 0; i < length_dws(); i++) begin
        dws.push_back({data[4*i+3], data[4*i+2], data[4*i+1], data[4*i]});
      end
    end
    return dws;
  endfunction

  // --------------------------------------------------------------------------
  // Decode, returns an empty string when the DW count fits the header
  // --------------------------------------------------------------------------
  function string unpack(dw_queue_t dws);
    bit [31:0] dw0;
    if (dws.size() < 3) return $sformatf("TLP of %0d DW", dws.size());
    dw0 = dws[0];
    fmt = dw0[31:29];
    tlp_type = dw0[28:24];
    tc = dw0[22:20];
    attr = {dw0[18], dw0[13:12]};
    th = dw0[16];
    td = dw0[15];
    ep = dw0[14];
    at = dw0[11:10];
    length = dw0[9:0];
    if (dws.size() < header_dws()) return $sformatf("TLP of %0d DW, header needs %0d", dws.size(),
                                                     header_dws());
    if (is_cpl()) begin
      {completer, status, bcm, byte_count} = dws[1];
      requester = dws[2][31:16];
      tag = dws[2][15:8];
      lower_addr = dws[2][6:0];
    end else if (is_msg()) begin
      {requester, tag, msg_code} = dws[1];
      msg_dw2 = dws[2];
      msg_dw3 = dws[3];
    end else begin
      {requester, tag, lbe, fbe} = dws[1];
      if (is_cfg()) begin
        {bus, dev, func} = dws[2][31:16];
        reg_dw = dws[2][11:2];
        addr = 64'(dws[2][11:0]);
      end else if (fmt[0]) addr = {dws[2], dws[3][31:2], 2'b00};
      else addr = {32'h0, dws[2][31:2], 2'b00};
    end
    data.delete();
    for (int i = header_dws(); i < dws.size(); i++) begin
      for (int lane = 0; lane < 4; lane++) data.push_back(dws[i][8*lane+:8]);
    end
    if (dws.size() != size_dws())
      return $sformatf("TLP of %0d DW, header says %0d", dws.size(), size_dws());
    return "";
  endfunction

  function string show();
    string text;
    if (is_cpl())
      text = $sformatf("%s cid %04x rid %04x tag %02x st %0d bc %0d la %02x len %0d",
                       has_data() ? "CplD" : "Cpl", completer, requester, tag, status, byte_count,
                       lower_addr, length);
    else if (is_msg())
      text = $sformatf("Msg code %02x rid %04x", msg_code, requester);
    else if (is_cfg())
      text = $sformatf("Cfg%s%0d %02x:%02x.%0d reg %03x rid %04x tag %02x fbe %h",
                       has_data() ? "Wr" : "Rd", tlp_type[0], bus, dev, func, reg_dw, requester,
                       tag, fbe);
    else
      text = $sformatf("%s%0d addr %h len %0d fbe %h lbe %h rid %04x tag %02x attr %0d",
                       has_data() ? "MWr" : "MRd", header_dws(), addr, length, fbe, lbe,
                       requester, tag, attr);
    return text;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Compare two DW images, skipping the bits of a mask, empty when equal
// ----------------------------------------------------------------------------
function automatic string compare_dws(dw_queue_t got, dw_queue_t want, int skip_dw = -1,
                                      bit [31:0] skip_mask = 0);
  if (got.size() != want.size())
    return $sformatf("%0d DW, expected %0d", got.size(), want.size());
  for (int i = 0; i < got.size(); i++) begin
    bit [31:0] mask;
    mask = (i == skip_dw) ? ~skip_mask : 32'hFFFF_FFFF;
    if ((got[i] & mask) != (want[i] & mask))
      return $sformatf("DW %0d is %08x, expected %08x", i, got[i], want[i]);
  end
  return "";
endfunction

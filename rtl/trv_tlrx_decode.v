// ============================================================================
// trv_tlrx_decode.v : receive header decode and routing, held from sop
// ============================================================================

`include "trv_defs.vh"

module trv_tlrx_decode #(
    parameter NUM_PORTS = 4,
    parameter PORT_ID   = 0
) (
    input wire clk,
    input wire sop_start,

    // Header of the sop beat and state it is decoded against
    input wire [                                 127:0] hdr_raw,
    input wire [              NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire [               (1<<`TRV_TAG_IDX_W)-1:0] tag_pending,
    input wire [(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Payload rotation of the sop beat itself
    output wire [3:0] sop_pos_sel,

    // Decode results held from sop
    output wire [               127:0] tlp_raw,
    output wire                        tlp_is_posted,
    output wire                        tlp_is_cpl,
    output wire                        tlp_hdr_malformed,
    output wire [                 6:0] tlp_exp_last_beat,
    output wire [  `TRV_LAST_DW_W-1:0] tlp_exp_last_dw,
    output wire [                 8:0] tlp_pd_credits,
    output wire [                 3:0] tlp_pos_sel,
    output wire                        tlp_lag,
    output wire [`TRV_PB_NLINES_W-1:0] tlp_nlines,
    output wire                        tlp_store,
    output wire [                 2:0] tlp_pkind,
    output wire [                 2:0] tlp_dest,
    output wire                        tlp_peer_check,
    output wire [                 1:0] tlp_peer_port,
    output wire                        tlp_np_desc,
    output wire [                 2:0] tlp_np_kind,
    output wire                        tlp_cpl_expected,
    output wire                        tlp_cpl_store,
    output wire                        tlp_intx_msg,
    output wire [                 2:0] tlp_intx,
    output wire                        tlp_msg_fatal,
    output wire                        tlp_msg_nonfatal,
    output wire [       `TRV_EV_W-1:0] tlp_ev_mask,
    output wire [                63:0] tlp_addr,
    output wire [                 9:0] tlp_len_field,
    output wire [                 3:0] tlp_fbe,
    output wire [                 3:0] tlp_lbe,
    output wire [                15:0] tlp_rid,
    output wire [      `TRV_TAG_W-1:0] tlp_tag,
    output wire [                 2:0] tlp_tc,
    output wire                        tlp_ro,
    output wire                        tlp_ido,
    output wire                        tlp_ns,
    output wire                        tlp_ep,
    output wire [                 2:0] tlp_status,
    output wire [                12:0] tlp_bytecnt,
    output wire [                 6:0] tlp_lowaddr,
    output wire                        tlp_has_data
);

  // ==========================================================================
  // Decode results
  // ==========================================================================
  wire                        is_posted;
  wire                        is_cpl;
  wire                        malformed;
  wire [                 6:0] exp_last_beat;
  wire [  `TRV_LAST_DW_W-1:0] exp_last_dw;
  wire [                 8:0] pd_credits;
  wire [                 3:0] pos_sel;
  wire                        lag;
  wire [`TRV_PB_NLINES_W-1:0] nlines;
  wire                        store;
  wire [                 2:0] pkind;
  wire [                 2:0] dest;
  wire                        peer_check;
  wire [                 1:0] peer_port;
  wire                        np_desc;
  wire [                 2:0] np_kind;
  wire                        cpl_expected;
  wire                        cpl_store;
  wire                        intx_msg;
  wire [                 2:0] intx;
  wire                        msg_fatal;
  wire                        msg_nonfatal;
  wire [       `TRV_EV_W-1:0] ev_mask;
  wire [                63:0] addr;
  wire [                 9:0] len_field;
  wire [                 3:0] fbe;
  wire [                 3:0] lbe;
  wire [                15:0] rid;
  wire [      `TRV_TAG_W-1:0] tag;
  wire [                 2:0] tc;
  wire                        ro;
  wire                        ido;
  wire                        ns;
  wire                        ep;
  wire [                 2:0] status;
  wire [                12:0] bytecnt;
  wire [                 6:0] lowaddr;
  wire                        has_data;

  // ==========================================================================
  // Header fields
  // ==========================================================================
  wire                        prefixed;
  wire                        is_np;
  wire                        p_is_np;
  wire                        p_is_posted;
  wire                        p_is_cpl;
  wire                        p_malformed;
  wire                        p_has_data;
  wire [                 9:0] p_len_field;
  wire [                10:0] p_len_dw;
  wire [                63:0] p_addr;
  wire [                 3:0] p_fbe;
  wire [                 3:0] p_lbe;
  wire [                15:0] p_rid;
  wire [                 7:0] p_tag;
  wire [                 2:0] p_tc;
  wire                        p_ro;
  wire                        p_ns;
  wire                        p_ido;
  wire                        p_ep;
  wire [                 2:0] p_status;
  wire [                12:0] p_bytecnt;
  wire [                 6:0] p_lowaddr;
  wire                        rid_own;
  wire [                31:0] h1;
  wire [                31:0] h2;
  // Reserved and unsupported header bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                31:0] h0;
  wire [                31:0] h3;
  wire [                31:0] g0;
  wire [                 2:0] g_fmt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 2:0] fmt;
  wire [                 4:0] ttype;
  wire                        four_dw;
  wire [                 2:0] inner_hdr_dw;

  assign prefixed     = (hdr_raw[31:29] == `TRV_FMT_PREFIX);
  assign h0           = hdr_raw[31:0];
  assign h1           = hdr_raw[63:32];
  assign h2           = hdr_raw[95:64];
  assign h3           = hdr_raw[127:96];

  assign fmt          = h0[`TRV_H0_FMT];
  assign ttype        = h0[`TRV_H0_TYPE];
  assign four_dw      = fmt[0];
  assign p_has_data   = fmt[1];
  assign p_len_field  = h0[`TRV_H0_LEN];
  assign p_len_dw     = (p_len_field == 10'd0) ? 11'd1024 : {1'b0, p_len_field};
  assign inner_hdr_dw = four_dw ? 3'd4 : 3'd3;

  assign p_addr       = four_dw ? {h2, h3[31:2], 2'b00} : {32'h0, h2[31:2], 2'b00};
  assign p_fbe        = h1[`TRV_H1_FBE];
  assign p_lbe        = h1[`TRV_H1_LBE];
  assign p_tc         = h0[`TRV_H0_TC];
  assign p_ro         = h0[13];
  assign p_ns         = h0[12];
  assign p_ido        = h0[`TRV_H0_ATTR2];
  assign p_ep         = h0[`TRV_H0_EP];
  assign p_status     = h1[`TRV_H1_STATUS];
  assign p_lowaddr    = h2[`TRV_H2_LOWADDR];
  assign p_bytecnt    = (h1[`TRV_H1_BYTECNT] == 12'd0) ? 13'd4096 : {1'b0, h1[`TRV_H1_BYTECNT]};

  // Completions carry the Completer ID in DW1 and the requester's tag in DW2
  assign p_rid        = p_is_cpl ? h1[`TRV_H1_CID] : h1[`TRV_H1_RID];
  assign p_tag        = p_is_cpl ? h2[`TRV_H2_TAG] : h1[`TRV_H1_TAG];

  // ==========================================================================
  // Header behind a prefix
  // ==========================================================================
  // A prefixed TLP is malformed. The header behind one prefix is decoded only
  // for its class and length, so its credits can still be returned.
  wire [ 4:0] g_type;
  wire [10:0] g_len_dw;
  wire        g_mem;
  wire        g_is_np;
  wire        g_is_posted;
  wire        g_is_cpl;

  assign g0 = hdr_raw[63:32];
  assign g_fmt = g0[`TRV_H0_FMT];
  assign g_type = g0[`TRV_H0_TYPE];
  assign g_len_dw = (g0[`TRV_H0_LEN] == 10'd0) ? 11'd1024 : {1'b0, g0[`TRV_H0_LEN]};
  assign g_mem = (g_type == `TRV_TYPE_MEM);
  // Fmt 1xx behind the prefix is a second prefix or reserved and has no class
  assign g_is_cpl    = !g_fmt[2] && ((g_type == `TRV_TYPE_CPL) || (g_type == `TRV_TYPE_CPLLK)) &&
                       !g_fmt[0];
  assign g_is_posted = !g_fmt[2] && ((g_mem && g_fmt[1]) ||
                       (((g_type & `TRV_TYPE_MSG_MASK) == `TRV_TYPE_MSG) && g_fmt[0]));
  assign g_is_np     = !g_fmt[2] && ((g_mem && !g_fmt[1]) ||
                       ((g_type == `TRV_TYPE_MEMLK) && !g_fmt[1]) ||
                       (((g_type == `TRV_TYPE_IO) || (g_type == `TRV_TYPE_CFG0) ||
                         (g_type == `TRV_TYPE_CFG1)) && !g_fmt[0]) ||
                       (((g_type == `TRV_TYPE_FETCHADD) || (g_type == `TRV_TYPE_SWAP) ||
                         (g_type == `TRV_TYPE_CAS)) && g_fmt[1]));

  // ==========================================================================
  // Selected header
  // ==========================================================================
  wire [ 2:0] hdr_dw;
  wire [10:0] sel_len_dw;

  assign is_posted  = prefixed ? g_is_posted : p_is_posted;
  assign is_np      = prefixed ? g_is_np : p_is_np;
  assign is_cpl     = prefixed ? g_is_cpl : p_is_cpl;
  assign malformed  = prefixed || p_malformed;
  assign has_data   = prefixed ? g_fmt[1] : p_has_data;
  assign len_field  = prefixed ? g0[`TRV_H0_LEN] : p_len_field;
  assign sel_len_dw = prefixed ? g_len_dw : p_len_dw;
  assign hdr_dw     = prefixed ? (g_fmt[0] ? 3'd5 : 3'd4) : inner_hdr_dw;

  assign addr       = p_addr;
  assign fbe        = p_fbe;
  assign lbe        = p_lbe;
  assign rid        = p_rid;
  assign tag        = p_tag;
  assign tc         = p_tc;
  assign ro         = p_ro;
  assign ns         = p_ns;
  assign ido        = p_ido;
  assign ep         = p_ep;
  assign status     = p_status;
  assign lowaddr    = p_lowaddr;
  assign bytecnt    = p_bytecnt;

  // ==========================================================================
  // Fmt and Type
  // ==========================================================================
  wire t_mem;
  wire t_memlk;
  wire t_io;
  wire t_cfg;
  wire t_cpl;
  wire t_cpllk;
  wire t_atomic;
  wire t_msg;
  wire k_mrd;
  wire k_mwr;
  wire k_mrdlk;
  wire k_io;
  wire k_cfg;
  wire k_atomic;
  wire k_msg;
  wire k_cpl;
  wire k_cpllk;
  wire fmt_defined;
  wire type_ok;

  assign t_mem = (ttype == `TRV_TYPE_MEM);
  assign t_memlk = (ttype == `TRV_TYPE_MEMLK);
  assign t_io = (ttype == `TRV_TYPE_IO);
  assign t_cfg = (ttype == `TRV_TYPE_CFG0) || (ttype == `TRV_TYPE_CFG1);
  assign t_cpl = (ttype == `TRV_TYPE_CPL);
  assign t_cpllk = (ttype == `TRV_TYPE_CPLLK);
  assign t_atomic = (ttype == `TRV_TYPE_FETCHADD) || (ttype == `TRV_TYPE_SWAP) ||
                    (ttype == `TRV_TYPE_CAS);
  assign t_msg = ((ttype & `TRV_TYPE_MSG_MASK) == `TRV_TYPE_MSG);

  // Fmt 101, 110 and 111 are reserved. Every kind, and with it the credit
  // class, needs Fmt bit 2 clear, so that such a TLP returns no credit.
  assign fmt_defined = !fmt[2];

  assign k_mrd = fmt_defined && t_mem && !p_has_data;
  assign k_mwr = fmt_defined && t_mem && p_has_data;
  assign k_mrdlk = fmt_defined && t_memlk && !p_has_data;
  assign k_io = fmt_defined && t_io && !four_dw;
  assign k_cfg = fmt_defined && t_cfg && !four_dw;
  assign k_atomic = fmt_defined && t_atomic && p_has_data;
  assign k_msg = fmt_defined && t_msg && four_dw;
  assign k_cpl = fmt_defined && t_cpl && !four_dw;
  assign k_cpllk = fmt_defined && t_cpllk && !four_dw;

  assign type_ok = k_mrd || k_mwr || k_mrdlk || k_io || k_cfg || k_atomic || k_msg || k_cpl ||
                   k_cpllk;

  assign p_is_posted = k_mwr || k_msg;
  assign p_is_np = k_mrd || k_mrdlk || k_io || k_cfg || k_atomic;
  assign p_is_cpl = k_cpl || k_cpllk;

  // ==========================================================================
  // Length, size and byte-enable checks
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TRV_CFG_W-1:0] own_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           2:0] mps;
  wire [          10:0] mps_dw;
  wire [          10:0] total_dw;
  wire [          10:0] last_index;
  wire                  over_mps;
  wire                  cross_4k;
  wire                  fbe_contig;
  wire                  lbe_contig;
  wire                  contig_needed;
  wire                  be_error;
  wire                  mem_request;

  assign own_cfg = cfg_all[PORT_ID*`TRV_CFG_W+:`TRV_CFG_W];
  assign mps = own_cfg[`TRV_CFG_MPS];
  assign mps_dw = (mps == `TRV_MPS_128) ? 11'd32 : (mps == `TRV_MPS_256) ? 11'd64 : 11'd128;

  assign total_dw = {8'd0, hdr_dw} + (has_data ? sel_len_dw : 11'd0);
  assign last_index = total_dw - 11'd1;
  assign exp_last_beat = last_index[10:4];
  assign exp_last_dw = last_index[3:0];
  assign pd_credits = has_data ? sel_len_dw[10:2] + {8'd0, (sel_len_dw[1:0] != 2'b00)} : 9'd0;

  assign mem_request = k_mrd || k_mwr;
  assign over_mps = p_has_data && (p_len_dw > mps_dw);
  assign cross_4k = mem_request && (({1'b0, p_addr[11:2]} + p_len_dw) > 11'd1024);

  assign fbe_contig = (p_fbe == 4'b1111) || (p_fbe == 4'b1110) || (p_fbe == 4'b1100) || (p_fbe == 4'b1000);
  assign lbe_contig = (p_lbe == 4'b1111) || (p_lbe == 4'b0111) || (p_lbe == 4'b0011) || (p_lbe == 4'b0001);
  assign contig_needed = (p_len_dw > 11'd2) || ((p_len_dw == 11'd2) && p_addr[2]);

  // The zero-length read (one DW, no byte enabled) passes these rules
  assign be_error      = mem_request && ((p_len_dw == 11'd1) ? (p_lbe != 4'b0000) :
                         ((p_fbe == 4'b0000) || (p_lbe == 4'b0000) ||
                          (contig_needed && !(fbe_contig && lbe_contig))));

  // ECRC is not carried, so a TLP with TD set is malformed
  assign p_malformed = !type_ok || h0[`TRV_H0_TD] || over_mps || cross_4k || be_error;

  // ==========================================================================
  // Payload placement in address lanes
  // ==========================================================================
  wire [ 3:0] addr_dw;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] lines_span;
  /* verilator lint_on UNUSEDSIGNAL */

  assign addr_dw    = p_addr[5:2];
  assign pos_sel    = {1'b0, inner_hdr_dw} - addr_dw - 4'd1;
  assign lag        = ({1'b0, addr_dw} < {2'b00, inner_hdr_dw});
  assign lines_span = {7'd0, addr_dw} + p_len_dw + 11'd15;
  assign nlines     = lines_span[4+:`TRV_PB_NLINES_W];

  // ==========================================================================
  // Windows
  // ==========================================================================
  wire [NUM_PORTS-1:0] window_hit;
  wire [NUM_PORTS-1:0] peer_hit;
  wire                 own_hit;
  wire                 msi_hit;
  wire                 bus_ok;
  wire [          7:0] rid_bus;
  wire [         51:0] msi_base;
  wire [         51:0] msi_limit;

  genvar q;
  generate
    for (q = 0; q < NUM_PORTS; q = q + 1) begin : g_window
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TRV_CFG_W-1:0] port_cfg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [          11:0] mem_base;
      wire [          11:0] mem_limit;
      wire [          43:0] pref_base;
      wire [          43:0] pref_limit;
      wire                  mem_hit;
      wire                  pref_hit;

      assign port_cfg = cfg_all[q*`TRV_CFG_W+:`TRV_CFG_W];
      assign mem_base = port_cfg[`TRV_CFG_MEM_BASE];
      assign mem_limit = port_cfg[`TRV_CFG_MEM_LIMIT];
      assign pref_base = port_cfg[`TRV_CFG_PREF_BASE];
      assign pref_limit = port_cfg[`TRV_CFG_PREF_LIMIT];

      assign mem_hit       = (p_addr[63:32] == 32'h0) && (mem_base <= mem_limit) &&
                             (p_addr[31:20] >= mem_base) && (p_addr[31:20] <= mem_limit);
      assign pref_hit      = (pref_base <= pref_limit) && (p_addr[63:20] >= pref_base) &&
                             (p_addr[63:20] <= pref_limit);
      assign window_hit[q] = mem_hit || pref_hit;
      assign peer_hit[q] = window_hit[q] && (q != PORT_ID);
    end
  endgenerate

  assign own_hit   = window_hit[PORT_ID];
  assign msi_base  = own_cfg[`TRV_CFG_MSI_BASE];
  assign msi_limit = own_cfg[`TRV_CFG_MSI_LIMIT];
  assign msi_hit   = (p_addr[63:12] >= msi_base) && (p_addr[63:12] <= msi_limit);

  // Lowest peer port hit
  reg     [1:0] peer_index;
  integer       p;
  always @(*) begin
    peer_index = 2'd0;
    for (p = NUM_PORTS - 1; p >= 0; p = p - 1) begin
      if (peer_hit[p]) begin
        peer_index = p[1:0];
      end
    end
  end

  assign rid_bus = h1[31:24];
  assign bus_ok  = (rid_bus >= own_cfg[`TRV_CFG_SEC_BUS]) && (rid_bus <= own_cfg[`TRV_CFG_SUB_BUS]);

  // ==========================================================================
  // Routing
  // ==========================================================================
  wire       plain;
  wire       request_ok;
  wire       any_peer;
  wire       p2p_en;
  wire       unsupported_np;
  wire       mwr_poisoned;
  wire       mwr_bus_fail;
  wire       mwr_msi;
  wire       mwr_own;
  wire       mwr_peer;
  wire       mwr_peer_drop;
  wire       mwr_routed;
  wire       mwr_master_off;
  wire       mrd_window;
  wire       mrd_master_off;
  wire       master_enabled;
  wire       msg_poisoned;
  wire       msg_bus_fail;
  wire       msg_ok;
  wire [7:0] msg_code;
  wire       msg_err_cor;
  wire       msg_pme;
  wire       msg_other;

  assign plain = !malformed;
  assign request_ok = plain && bus_ok;
  assign any_peer = |peer_hit;
  assign p2p_en = own_cfg[`TRV_CFG_P2P_EN];
  assign master_enabled = own_cfg[`TRV_CFG_BME];

  // Memory write
  assign mwr_bus_fail = plain && k_mwr && !bus_ok;
  assign mwr_poisoned = request_ok && k_mwr && p_ep;
  assign mwr_master_off = request_ok && k_mwr && !p_ep && !master_enabled;
  assign mwr_routed = request_ok && k_mwr && !p_ep && master_enabled;
  assign mwr_msi = mwr_routed && msi_hit;
  assign mwr_own = mwr_routed && !msi_hit && own_hit;
  assign mwr_peer = mwr_routed && !msi_hit && !own_hit && any_peer && p2p_en;
  assign mwr_peer_drop = mwr_routed && !msi_hit && !own_hit && any_peer && !p2p_en;

  assign store = mwr_routed && !mwr_own && !mwr_peer_drop;
  assign pkind          = mwr_msi ? `TRV_PK_MSI : mwr_peer ? `TRV_PK_PEER :
                          intx_msg ? `TRV_PK_INTX : `TRV_PK_MEM;
  assign dest = mwr_peer ? {1'b1, peer_index} : {2'b00, p_addr[12]};
  assign peer_check = mwr_peer;
  assign peer_port = peer_index;

  // Non-posted
  assign mrd_master_off = request_ok && k_mrd && !master_enabled;
  assign mrd_window = request_ok && k_mrd && master_enabled && (own_hit || any_peer);
  assign unsupported_np = is_np && (!k_mrd || !bus_ok || mrd_window || mrd_master_off);
  assign np_desc = is_np;
  assign np_kind = unsupported_np ? `TRV_NK_UR : `TRV_NK_MRD;

  // Completion
  wire [`TRV_TAG_IDX_W-1:0] tag_index;
  wire [`TRV_TAG_GEN_W-1:0] tag_generation;
  wire                      tag_live;

  assign tag_index = p_tag[`TRV_TAG_IDX_W-1:0];
  assign tag_generation = tag_gen[tag_index*`TRV_TAG_GEN_W+:`TRV_TAG_GEN_W];
  assign rid_own = (h2[`TRV_H2_RID] == {8'h00, PORT_ID[4:0], 3'b000});
  assign tag_live = tag_pending[tag_index] && (tag_generation == p_tag[`TRV_TAG_W-1:`TRV_TAG_IDX_W]);
  assign cpl_expected = plain && k_cpl && rid_own && tag_live;
  assign cpl_store = cpl_expected && p_has_data;

  // Messages
  assign msg_code = h1[`TRV_H1_MSGCODE];
  assign msg_bus_fail = plain && k_msg && !bus_ok;
  assign msg_poisoned = request_ok && k_msg && p_has_data && p_ep;
  assign msg_ok = request_ok && k_msg && !(p_has_data && p_ep);
  assign intx_msg = msg_ok && (msg_code[7:3] == 5'b00100);
  assign intx = {!msg_code[2], msg_code[1:0]};
  assign msg_fatal = msg_ok && (msg_code == `TRV_MSG_ERR_FATAL);
  assign msg_nonfatal = msg_ok && (msg_code == `TRV_MSG_ERR_NONFATAL);
  assign msg_err_cor = msg_ok && (msg_code == `TRV_MSG_ERR_COR);
  assign msg_pme = msg_ok && (msg_code == `TRV_MSG_PM_PME);
  assign msg_other = msg_ok && !intx_msg && !msg_fatal && !msg_nonfatal && !msg_err_cor && !msg_pme;


  // ==========================================================================
  // Events known from the header
  // ==========================================================================
  reg [`TRV_EV_W-1:0] events;
  always @(*) begin
    events = {`TRV_EV_W{1'b0}};
    events[`TRV_EV_MALFORMED] = malformed;
    events[`TRV_EV_UNSUP_REQ]    = (request_ok && is_np && (!k_mrd || mrd_window)) ||
                                   mwr_own || mwr_master_off || mrd_master_off;
    events[`TRV_EV_UNEXP_CPL] = plain && k_cpllk;
    events[`TRV_EV_POISONED] = mwr_poisoned || msg_poisoned || (cpl_store && p_ep);
    events[`TRV_EV_BUS_RANGE] = mwr_bus_fail || msg_bus_fail || (plain && is_np && !bus_ok);
    events[`TRV_EV_P2P_DROP] = mwr_peer_drop;
    events[`TRV_EV_MSG_OTHER] = msg_other;
    events[`TRV_EV_PME] = msg_pme;
    events[`TRV_EV_ERR_COR] = msg_err_cor;
    events[`TRV_EV_ERR_NONFATAL] = msg_nonfatal;
    events[`TRV_EV_ERR_FATAL] = msg_fatal;
  end

  assign ev_mask = events;


  // ==========================================================================
  // Held from sop
  // ==========================================================================
  // DW3 of the sop beat belongs to the header of 4DW and prefixed TLPs only
  wire                        hdr_dw3;
  reg  [               127:0] raw_reg;
  reg                         is_posted_reg;
  reg                         is_cpl_reg;
  reg                         malformed_reg;
  reg  [                 6:0] exp_last_beat_reg;
  reg  [  `TRV_LAST_DW_W-1:0] exp_last_dw_reg;
  reg  [                 8:0] pd_credits_reg;
  reg  [                 3:0] pos_sel_reg;
  reg                         lag_reg;
  reg  [`TRV_PB_NLINES_W-1:0] nlines_reg;
  reg                         store_reg;
  reg  [                 2:0] pkind_reg;
  reg  [                 2:0] dest_reg;
  reg                         peer_check_reg;
  reg  [                 1:0] peer_port_reg;
  reg                         np_desc_reg;
  reg  [                 2:0] np_kind_reg;
  reg                         cpl_expected_reg;
  reg                         cpl_store_reg;
  reg                         intx_msg_reg;
  reg  [                 2:0] intx_reg;
  reg                         msg_fatal_reg;
  reg                         msg_nonfatal_reg;
  reg  [       `TRV_EV_W-1:0] ev_mask_reg;
  reg  [                63:0] addr_reg;
  reg  [                 9:0] len_field_reg;
  reg  [                 3:0] fbe_reg;
  reg  [                 3:0] lbe_reg;
  reg  [                15:0] rid_reg;
  reg  [      `TRV_TAG_W-1:0] tag_reg;
  reg  [                 2:0] tc_reg;
  reg                         ro_reg;
  reg                         ido_reg;
  reg                         ns_reg;
  reg                         ep_reg;
  reg  [                 2:0] status_reg;
  reg  [                12:0] bytecnt_reg;
  reg  [                 6:0] lowaddr_reg;
  reg                         has_data_reg;

  assign hdr_dw3 = hdr_raw[29] || hdr_raw[31];

  always @(posedge clk) begin
    if (sop_start) begin
      raw_reg           <= {hdr_raw[127:96] & {32{hdr_dw3}}, hdr_raw[95:0]};
      is_posted_reg     <= is_posted;
      is_cpl_reg        <= is_cpl;
      malformed_reg     <= malformed;
      exp_last_beat_reg <= exp_last_beat;
      exp_last_dw_reg   <= exp_last_dw;
      pd_credits_reg    <= pd_credits;
      pos_sel_reg       <= pos_sel;
      lag_reg           <= lag;
      nlines_reg        <= nlines;
      store_reg         <= store;
      pkind_reg         <= pkind;
      dest_reg          <= dest;
      peer_check_reg    <= peer_check;
      peer_port_reg     <= peer_port;
      np_desc_reg       <= np_desc;
      np_kind_reg       <= np_kind;
      cpl_expected_reg  <= cpl_expected;
      cpl_store_reg     <= cpl_store;
      intx_msg_reg      <= intx_msg;
      intx_reg          <= intx;
      msg_fatal_reg     <= msg_fatal;
      msg_nonfatal_reg  <= msg_nonfatal;
      ev_mask_reg       <= ev_mask;
      addr_reg          <= addr;
      len_field_reg     <= len_field;
      fbe_reg           <= fbe;
      lbe_reg           <= lbe;
      rid_reg           <= rid;
      tag_reg           <= tag;
      tc_reg            <= tc;
      ro_reg            <= ro;
      ido_reg           <= ido;
      ns_reg            <= ns;
      ep_reg            <= ep;
      status_reg        <= status;
      bytecnt_reg       <= bytecnt;
      lowaddr_reg       <= lowaddr;
      has_data_reg      <= has_data;
    end
  end

  assign sop_pos_sel       = pos_sel;
  assign tlp_raw           = raw_reg;
  assign tlp_is_posted     = is_posted_reg;
  assign tlp_is_cpl        = is_cpl_reg;
  assign tlp_hdr_malformed = malformed_reg;
  assign tlp_exp_last_beat = exp_last_beat_reg;
  assign tlp_exp_last_dw   = exp_last_dw_reg;
  assign tlp_pd_credits    = pd_credits_reg;
  assign tlp_pos_sel       = pos_sel_reg;
  assign tlp_lag           = lag_reg;
  assign tlp_nlines        = nlines_reg;
  assign tlp_store         = store_reg;
  assign tlp_pkind         = pkind_reg;
  assign tlp_dest          = dest_reg;
  assign tlp_peer_check    = peer_check_reg;
  assign tlp_peer_port     = peer_port_reg;
  assign tlp_np_desc       = np_desc_reg;
  assign tlp_np_kind       = np_kind_reg;
  assign tlp_cpl_expected  = cpl_expected_reg;
  assign tlp_cpl_store     = cpl_store_reg;
  assign tlp_intx_msg      = intx_msg_reg;
  assign tlp_intx          = intx_reg;
  assign tlp_msg_fatal     = msg_fatal_reg;
  assign tlp_msg_nonfatal  = msg_nonfatal_reg;
  assign tlp_ev_mask       = ev_mask_reg;
  assign tlp_addr          = addr_reg;
  assign tlp_len_field     = len_field_reg;
  assign tlp_fbe           = fbe_reg;
  assign tlp_lbe           = lbe_reg;
  assign tlp_rid           = rid_reg;
  assign tlp_tag           = tag_reg;
  assign tlp_tc            = tc_reg;
  assign tlp_ro            = ro_reg;
  assign tlp_ido           = ido_reg;
  assign tlp_ns            = ns_reg;
  assign tlp_ep            = ep_reg;
  assign tlp_status        = status_reg;
  assign tlp_bytecnt       = bytecnt_reg;
  assign tlp_lowaddr       = lowaddr_reg;
  assign tlp_has_data      = has_data_reg;

endmodule

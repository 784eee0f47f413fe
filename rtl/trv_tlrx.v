// ============================================================================
// trv_tlrx.v : inbound TLP parser, checker and router
// ============================================================================

`include "trv_defs.vh"

module trv_tlrx #(
    parameter NUM_PORTS = 4,
    parameter PORT_ID   = 0
) (
    input wire clk,
    input wire rst_n,

    // Receive stream
    input  wire                      s_rx_valid,
    output wire                      s_rx_ready,
    input  wire                      s_rx_sop,
    input  wire                      s_rx_eop,
    input  wire [   `TRV_DATA_W-1:0] s_rx_data,
    input  wire [`TRV_LAST_DW_W-1:0] s_rx_last_dw,

    // Configuration and state
    input  wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input  wire [           NUM_PORTS-1:0] port_running,
    input  wire                            discard,
    input  wire                            link_disable,
    input  wire                            commit_pending,
    output wire                            quiesce,

    // Descriptor to ordering
    output wire                  ibd_valid,
    input  wire                  ibd_ready,
    output wire [`TRV_IBD_W-1:0] ibd,

    // Posted buffer read, write engine
    input  wire                      pb_rd_en,
    input  wire [`TRV_PB_LINE_W-1:0] pb_rd_line,
    output wire [   `TRV_DATA_W-1:0] pb_rd_data,
    output wire [`TRV_PB_LINE_W-1:0] pb_rd_next,

    // Posted buffer read, peer copy
    input  wire                      pb_peer_rd_en,
    input  wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_line,
    output wire                      pb_peer_rd_grant,
    output wire [`TRV_PB_LINE_W-1:0] pb_peer_rd_next,

    // Disposal, write engine
    input wire                        dw_free_valid,
    input wire [  `TRV_PB_LINE_W-1:0] dw_free_head,
    input wire [  `TRV_PB_LINE_W-1:0] dw_free_tail,
    input wire [`TRV_PB_NLINES_W-1:0] dw_free_nlines,
    input wire [                 5:0] dw_free_pd,

    // Disposal, peer copy
    input wire                        pc_free_valid,
    input wire [  `TRV_PB_LINE_W-1:0] pc_free_head,
    input wire [  `TRV_PB_LINE_W-1:0] pc_free_tail,
    input wire [`TRV_PB_NLINES_W-1:0] pc_free_nlines,
    input wire [                 5:0] pc_free_pd,

    // Completion data to the completion pool
    output wire                                          cpl_wr_valid,
    output wire [                       `TRV_DATA_W-1:0] cpl_wr_data,
    output wire                                          cpl_end_valid,
    output wire                                          cpl_end_ok,
    output wire                                          cpl_arrive_valid,
    output wire [                        `TRV_IBD_W-1:0] cpl_arrive_desc,
    input  wire [               (1<<`TRV_TAG_IDX_W)-1:0] tag_pending,
    input  wire [(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Posted credits returned
    output wire [1:0] ret_ph,
    output wire [7:0] ret_pd,

    // Events and triggers
    output wire [`TRV_EV_W-1:0] ev,
    output wire [        127:0] ev_hdr,
    output wire [         15:0] ev_src_id,
    output wire                 trig_fatal,
    output wire                 trig_nonfatal,
    output wire                 trig_malformed,
    output wire                 idle
);


  localparam LINE_W = `TRV_PB_LINE_W;
  localparam NLINES_W = `TRV_PB_NLINES_W;
  localparam TAG_IDX_W = `TRV_TAG_IDX_W;
  localparam [LINE_W:0] LINE_RESERVE = 4;
  localparam [LINE_W:0] ALL_LINES = `TRV_PB_LINES;
  localparam [6:0] BEAT_MAX = 7'h7f;
  localparam [9:0] OWN_PD_MAX = 10'd128;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Receive stage
  reg                         in_tlp_reg;
  reg                         abort_pending_reg;
  reg                         tlp_discard_reg;
  wire                        drain;
  reg  [    `TRV_DATA_W-1:32] prev_beat_reg;
  wire                        accept;
  wire                        beat_load;
  wire                        sop_start;
  wire                        sop_blocked;
  wire                        s1_can_take;
  wire                        lines_ok;
  wire [            LINE_W:0] free_count;
  wire [          LINE_W-1:0] free_head;
  wire [                 3:0] rotate_sel;
  wire [  2*`TRV_DATA_W-33:0] window;
  wire [     `TRV_DATA_W-1:0] line_next;
  wire                        tail_inject;

  // TLP state, held from sop
  wire [               127:0] tlp_raw;
  wire [                 3:0] sop_pos_sel;
  wire                        tlp_is_posted;
  wire                        tlp_is_cpl;
  wire                        tlp_hdr_malformed;
  wire [                 6:0] tlp_exp_last_beat;
  wire [  `TRV_LAST_DW_W-1:0] tlp_exp_last_dw;
  wire [                 8:0] tlp_pd_credits;
  wire [                 3:0] tlp_pos_sel;
  wire                        tlp_lag;
  wire [`TRV_PB_NLINES_W-1:0] tlp_nlines;
  wire                        tlp_store;
  wire [                 2:0] tlp_pkind;
  wire [                 2:0] tlp_dest;
  wire                        tlp_peer_check;
  wire [                 1:0] tlp_peer_port;
  wire                        tlp_np_desc;
  wire [                 2:0] tlp_np_kind;
  wire                        tlp_cpl_expected;
  wire                        tlp_cpl_store;
  wire                        tlp_intx_msg;
  wire [                 2:0] tlp_intx;
  wire                        tlp_msg_fatal;
  wire                        tlp_msg_nonfatal;
  wire [       `TRV_EV_W-1:0] tlp_ev_mask;
  wire [                63:0] tlp_addr;
  wire [                 9:0] tlp_len_field;
  wire [                 3:0] tlp_fbe;
  wire [                 3:0] tlp_lbe;
  wire [                15:0] tlp_rid;
  wire [      `TRV_TAG_W-1:0] tlp_tag;
  wire [                 2:0] tlp_tc;
  wire                        tlp_ro;
  wire                        tlp_ido;
  wire                        tlp_ns;
  wire                        tlp_ep;
  wire [                 2:0] tlp_status;
  wire [                12:0] tlp_bytecnt;
  wire [                 6:0] tlp_lowaddr;
  wire                        tlp_has_data;

  // Line stage
  reg                         s1_valid_reg;
  reg                         s1_sop_reg;
  reg                         s1_eop_reg;
  reg                         s1_tail_reg;
  reg  [  `TRV_LAST_DW_W-1:0] s1_last_dw_reg;
  reg  [     `TRV_DATA_W-1:0] s1_line_reg;
  reg  [                 6:0] beat_count_reg;
  reg  [        NLINES_W-1:0] line_count_reg;
  reg  [          LINE_W-1:0] chain_head_reg;
  reg  [          LINE_W-1:0] chain_tail_reg;
  reg                         len_error_reg;
  wire [                 6:0] beat_index;
  wire [        NLINES_W-1:0] lines_before;
  wire [        NLINES_W-1:0] lines_after;
  wire                        store_kept;
  wire                        cpl_store_kept;
  wire                        payload_kept;
  wire                        emit;
  wire                        tail_needed;
  wire                        len_error_now;
  wire                        final_cand;
  wire                        s1_stall;
  wire                        s1_fire;
  wire                        final_fire;
  wire                        abort_fire;
  wire                        pb_write;
  wire                        cpl_block;
  wire                        out_busy;
  wire                        produce_desc;

  // Disposition
  wire                        tlp_malformed;
  wire                        peer_ok;
  wire [       NUM_PORTS-1:0] peer_select;
  wire                        desc_posted;
  wire                        desc_np;
  wire                        desc_cpl;
  wire                        desc_intx;
  wire                        cpl_tag_live;
  wire                        cpl_tag_now;
  reg                         cpl_live_reg;
  wire [       TAG_IDX_W-1:0] cpl_tag_index;
  wire [  `TRV_TAG_GEN_W-1:0] cpl_tag_generation;
  wire [        NLINES_W-1:0] chain_lines;
  wire [          LINE_W-1:0] chain_head;
  wire [          LINE_W-1:0] chain_tail;
  wire                        chain_drop;
  wire                        credit_drop;
  wire                        fail_end;
  reg  [       `TRV_EV_W-1:0] final_events;

  // Descriptor
  reg                         out_valid_reg;
  reg                         out_is_cpl_reg;
  reg  [      `TRV_IBD_W-1:0] out_ibd_reg;
  reg  [      `TRV_IBD_W-1:0] ibd_next;
  wire                        out_load;
  wire                        out_take;

  // Completion end
  reg                         fail_end_reg;
  wire                        abort_fail_end;

  // Own disposal and credits
  reg                         own_valid_reg;
  reg  [          LINE_W-1:0] own_head_reg;
  reg  [          LINE_W-1:0] own_tail_reg;
  reg  [        NLINES_W-1:0] own_nlines_reg;
  reg  [                 1:0] ret_ph_reg;
  reg  [                 7:0] ret_pd_reg;
  wire                        own_chain_now;
  wire                        own_credit_now;
  reg  [                 9:0] own_pd_pending_reg;
  wire [                 9:0] own_pd_total;
  wire [                 7:0] own_pd_sent;
  wire                        abort_chain;

  // Events
  reg  [       `TRV_EV_W-1:0] ev_reg;
  reg  [               127:0] ev_hdr_reg;
  reg  [                15:0] ev_src_id_reg;
  reg                         trig_fatal_reg;
  reg                         trig_nonfatal_reg;
  reg                         trig_malformed_reg;
  reg                         eop_first_reg;

  // ==========================================================================
  // Header decode, held from sop
  // ==========================================================================

  trv_tlrx_decode #(
      .NUM_PORTS(NUM_PORTS),
      .PORT_ID  (PORT_ID)
  ) u_decode (
      .clk              (clk),
      .sop_start        (sop_start),
      .hdr_raw          (s_rx_data[127:0]),
      .cfg_all          (cfg_all),
      .tag_pending      (tag_pending),
      .tag_gen          (tag_gen),
      .sop_pos_sel      (sop_pos_sel),
      .tlp_raw          (tlp_raw),
      .tlp_is_posted    (tlp_is_posted),
      .tlp_is_cpl       (tlp_is_cpl),
      .tlp_hdr_malformed(tlp_hdr_malformed),
      .tlp_exp_last_beat(tlp_exp_last_beat),
      .tlp_exp_last_dw  (tlp_exp_last_dw),
      .tlp_pd_credits   (tlp_pd_credits),
      .tlp_pos_sel      (tlp_pos_sel),
      .tlp_lag          (tlp_lag),
      .tlp_nlines       (tlp_nlines),
      .tlp_store        (tlp_store),
      .tlp_pkind        (tlp_pkind),
      .tlp_dest         (tlp_dest),
      .tlp_peer_check   (tlp_peer_check),
      .tlp_peer_port    (tlp_peer_port),
      .tlp_np_desc      (tlp_np_desc),
      .tlp_np_kind      (tlp_np_kind),
      .tlp_cpl_expected (tlp_cpl_expected),
      .tlp_cpl_store    (tlp_cpl_store),
      .tlp_intx_msg     (tlp_intx_msg),
      .tlp_intx         (tlp_intx),
      .tlp_msg_fatal    (tlp_msg_fatal),
      .tlp_msg_nonfatal (tlp_msg_nonfatal),
      .tlp_ev_mask      (tlp_ev_mask),
      .tlp_addr         (tlp_addr),
      .tlp_len_field    (tlp_len_field),
      .tlp_fbe          (tlp_fbe),
      .tlp_lbe          (tlp_lbe),
      .tlp_rid          (tlp_rid),
      .tlp_tag          (tlp_tag),
      .tlp_tc           (tlp_tc),
      .tlp_ro           (tlp_ro),
      .tlp_ido          (tlp_ido),
      .tlp_ns           (tlp_ns),
      .tlp_ep           (tlp_ep),
      .tlp_status       (tlp_status),
      .tlp_bytecnt      (tlp_bytecnt),
      .tlp_lowaddr      (tlp_lowaddr),
      .tlp_has_data     (tlp_has_data)
  );

  // ==========================================================================
  // Receive stage
  // ==========================================================================

  // A port that is not running drains its stream only while its link is
  // disabled. With the link enabled, its TLPs are parsed and dropped whole,
  // so that they return their credits.
  assign drain = discard && link_disable;

  // New TLPs wait while a commit is pending, so no sop decode shares a cycle
  // with the commit edge.
  assign sop_blocked = commit_pending && !in_tlp_reg;
  assign lines_ok = (free_count >= LINE_RESERVE);
  assign s_rx_ready = drain || (s1_can_take && lines_ok && !abort_pending_reg && !sop_blocked);
  assign accept = s_rx_valid && s_rx_ready;

  // A sop inside a TLP is taken as an ordinary beat, so the TLP fails its
  // length check. A beat outside any TLP is dropped.
  assign beat_load = accept && !drain && (in_tlp_reg || s_rx_sop);
  assign sop_start = beat_load && !in_tlp_reg;

  // Every decision that reads cfg_all is taken in the sop cycle and held by
  // the decoder, so a commit may land anywhere inside a TLP.
  assign quiesce = commit_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tlp_reg        <= 1'b0;
      abort_pending_reg <= 1'b0;
      tlp_discard_reg   <= 1'b0;
    end else begin
      if (drain) begin
        in_tlp_reg <= 1'b0;
      end else if (beat_load) begin
        in_tlp_reg <= !s_rx_eop;
      end
      if (sop_start) begin
        tlp_discard_reg <= discard;
      end
      if (drain && in_tlp_reg) begin
        abort_pending_reg <= 1'b1;
      end else if (abort_fire) begin
        abort_pending_reg <= 1'b0;
      end
    end
  end

  // Payload rotation to address lanes
  assign rotate_sel = sop_start ? sop_pos_sel : tlp_pos_sel;
  assign window     = {s_rx_data, prev_beat_reg[`TRV_DATA_W-1:32]};
  assign line_next  = window[rotate_sel*32+:`TRV_DATA_W];

  always @(posedge clk) begin
    if (beat_load) begin
      prev_beat_reg <= s_rx_data[`TRV_DATA_W-1:32];
    end
  end

  // ==========================================================================
  // Line stage
  // ==========================================================================

  assign beat_index = s1_sop_reg ? 7'd0 : beat_count_reg;
  assign lines_before = s1_sop_reg ? {NLINES_W{1'b0}} : line_count_reg;

  assign store_kept = tlp_store && !tlp_discard_reg;
  assign cpl_store_kept = tlp_cpl_store && !tlp_discard_reg;
  assign payload_kept = store_kept || cpl_store_kept;
  assign emit          = s1_valid_reg && payload_kept &&
                         (s1_sop_reg ? !tlp_lag : (lines_before < tlp_nlines));
  assign lines_after = lines_before + {{(NLINES_W - 1) {1'b0}}, emit};

  // The last line of the payload can lie past the eop beat. It is built from
  // the eop beat in the next cycle, so the receive stream stalls for one cycle.
  assign tail_needed = s1_eop_reg && payload_kept && (lines_after < tlp_nlines);
  assign tail_inject = s1_fire && tail_needed;

  assign len_error_now = (beat_index != tlp_exp_last_beat) || (s1_last_dw_reg != tlp_exp_last_dw);
  assign final_cand = s1_valid_reg && ((s1_eop_reg && !tail_needed) || s1_tail_reg);

  // A TLP ends only while the descriptor register can take a descriptor,
  // whether or not it makes one, which keeps the completion tag check off
  // s_rx_ready. Completion lines of a TLP never share a cycle with the end
  // of another.
  assign out_busy = out_valid_reg && !ibd_ready;
  assign cpl_block = (out_valid_reg && out_is_cpl_reg) || fail_end_reg;
  assign s1_stall = (final_cand && out_busy) || (emit && cpl_store_kept && cpl_block);
  assign s1_fire = s1_valid_reg && !s1_stall;
  assign final_fire = s1_fire && final_cand;
  assign abort_fire = abort_pending_reg && !s1_valid_reg;
  assign s1_can_take = !s1_valid_reg || (s1_fire && !tail_needed);

  assign pb_write = s1_fire && emit && store_kept;
  assign cpl_wr_valid = s1_fire && emit && cpl_store_kept;
  assign cpl_wr_data = s1_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (beat_load || tail_inject) begin
      s1_valid_reg <= 1'b1;
    end else if (s1_fire) begin
      s1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_load || tail_inject) begin
      s1_sop_reg     <= sop_start;
      s1_eop_reg     <= beat_load && s_rx_eop;
      s1_tail_reg    <= tail_inject;
      s1_last_dw_reg <= s_rx_last_dw;
      s1_line_reg    <= line_next;
    end
  end

  // Per-TLP counters and chain
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= 7'd0;
      line_count_reg <= {NLINES_W{1'b0}};
      len_error_reg  <= 1'b0;
    end else if (s1_fire) begin
      if (!s1_tail_reg) begin
        beat_count_reg <= (beat_index == BEAT_MAX) ? BEAT_MAX : beat_index + 7'd1;
      end
      line_count_reg <= lines_after;
      if (s1_eop_reg) begin
        len_error_reg <= len_error_now;
      end
    end
  end

  always @(posedge clk) begin
    if (pb_write && (lines_before == {NLINES_W{1'b0}})) begin
      chain_head_reg <= free_head;
    end
    if (pb_write) begin
      chain_tail_reg <= free_head;
    end
  end

  // ==========================================================================
  // TLP disposition at the final cycle
  // ==========================================================================

  assign tlp_malformed = tlp_hdr_malformed || (s1_tail_reg ? len_error_reg : len_error_now);
  assign peer_select = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << tlp_peer_port;
  assign peer_ok = !tlp_peer_check || |(port_running & peer_select);

  // The tag is checked again in the first cycle of the eop beat, because a
  // timeout or an earlier completion can end the tag after the sop. The
  // result is held, so a completion that waits for the descriptor register
  // keeps the outcome of its arrival.
  assign cpl_tag_index = tlp_tag[TAG_IDX_W-1:0];
  assign cpl_tag_generation = tag_gen[cpl_tag_index*`TRV_TAG_GEN_W+:`TRV_TAG_GEN_W];
  assign cpl_tag_now        = tlp_cpl_expected && tag_pending[cpl_tag_index] &&
                              (cpl_tag_generation == tlp_tag[`TRV_TAG_W-1:TAG_IDX_W]);
  assign cpl_tag_live = eop_first_reg ? cpl_tag_now : cpl_live_reg;

  always @(posedge clk) begin
    if (eop_first_reg) begin
      cpl_live_reg <= cpl_tag_now;
    end
  end

  // Arrival at the tag table
  assign cpl_arrive_valid = eop_first_reg && cpl_tag_now && !tlp_malformed && !tlp_discard_reg;
  assign cpl_arrive_desc = ibd_next;

  // A discarded TLP is dropped as a malformed one is, without its event. A
  // non-posted one keeps a drop descriptor for its credits.
  assign desc_posted = store_kept && !tlp_malformed && peer_ok;
  assign desc_np = tlp_np_desc;
  assign desc_cpl = cpl_tag_live && !tlp_malformed && !tlp_discard_reg;
  assign desc_intx = tlp_intx_msg && !tlp_malformed && !tlp_discard_reg;
  assign produce_desc = desc_posted || desc_np || desc_cpl || desc_intx;

  assign chain_lines = lines_after;
  assign chain_head = (lines_before == {NLINES_W{1'b0}}) ? free_head : chain_head_reg;
  assign chain_tail = pb_write ? free_head : chain_tail_reg;
  assign chain_drop = store_kept && !desc_posted && (chain_lines != {NLINES_W{1'b0}});
  assign credit_drop = tlp_is_posted && !desc_posted;
  assign fail_end = cpl_store_kept && !desc_cpl && (chain_lines != {NLINES_W{1'b0}});

  always @(*) begin
    if (tlp_discard_reg) begin
      final_events = {`TRV_EV_W{1'b0}};
    end else if (tlp_malformed) begin
      final_events                    = {`TRV_EV_W{1'b0}};
      final_events[`TRV_EV_MALFORMED] = 1'b1;
    end else begin
      final_events = tlp_ev_mask;
      final_events[`TRV_EV_P2P_DROP] = tlp_ev_mask[`TRV_EV_P2P_DROP] || !peer_ok;
      final_events[`TRV_EV_UNEXP_CPL] = tlp_ev_mask[`TRV_EV_UNEXP_CPL] ||
                                        (tlp_is_cpl && !cpl_tag_live);
    end
  end

  // ==========================================================================
  // Descriptor
  // ==========================================================================

  assign out_load  = final_fire && produce_desc;
  assign out_take  = out_valid_reg && ibd_ready;
  assign ibd_valid = out_valid_reg;
  assign ibd       = out_ibd_reg;

  // Payload bytes from the lower address, against the byte count, taken here
  // from the header flops so that the tag table of trv_obreq compares no
  // length in the cycle of the arrival
  wire [12:0] cpl_span;
  wire        cpl_final;

  assign cpl_span  = {(tlp_len_field == 10'd0), tlp_len_field, 2'b00} - {11'd0, tlp_lowaddr[1:0]};
  assign cpl_final = (tlp_bytecnt <= cpl_span);

  always @(*) begin
    ibd_next                = {`TRV_IBD_W{1'b0}};
    ibd_next[`TRV_IBD_LEN]  = tlp_len_field;
    ibd_next[`TRV_IBD_RID]  = tlp_rid;
    ibd_next[`TRV_IBD_TAG]  = tlp_tag;
    ibd_next[`TRV_IBD_TC]   = tlp_tc;
    ibd_next[`TRV_IBD_RO]   = tlp_ro;
    ibd_next[`TRV_IBD_IDO]  = tlp_ido;
    ibd_next[`TRV_IBD_NS]   = tlp_ns;
    ibd_next[`TRV_IBD_EP]   = tlp_ep;
    ibd_next[`TRV_IBD_DATA] = tlp_has_data;
    ibd_next[`TRV_IBD_PD]   = tlp_pd_credits[5:0];
    if (tlp_is_cpl) begin
      ibd_next[`TRV_IBD_CLASS]   = `TRV_CLASS_CPL;
      ibd_next[`TRV_IBD_STATUS]  = tlp_status;
      ibd_next[`TRV_IBD_BYTECNT] = tlp_bytecnt;
      ibd_next[`TRV_IBD_LOWADDR] = tlp_lowaddr;
      ibd_next[`TRV_IBD_FINAL]   = cpl_final;
    end else if (tlp_is_posted) begin
      ibd_next[`TRV_IBD_ADDR]  = tlp_addr;
      ibd_next[`TRV_IBD_FBE]   = tlp_fbe;
      ibd_next[`TRV_IBD_LBE]   = tlp_lbe;
      ibd_next[`TRV_IBD_CLASS] = `TRV_CLASS_P;
      ibd_next[`TRV_IBD_KIND]  = tlp_pkind;
      ibd_next[`TRV_IBD_INTX]  = tlp_intx_msg ? tlp_intx : 3'd0;
      if (store_kept) begin
        ibd_next[`TRV_IBD_DEST]   = tlp_dest;
        ibd_next[`TRV_IBD_HEAD]   = chain_head;
        ibd_next[`TRV_IBD_TAIL]   = chain_tail;
        ibd_next[`TRV_IBD_NLINES] = chain_lines;
      end else begin
        ibd_next[`TRV_IBD_ADDR] = 64'd0;
        ibd_next[`TRV_IBD_PD]   = 6'd0;
        ibd_next[`TRV_IBD_DATA] = 1'b0;
      end
    end else begin
      ibd_next[`TRV_IBD_ADDR]  = tlp_addr;
      ibd_next[`TRV_IBD_FBE]   = tlp_fbe;
      ibd_next[`TRV_IBD_LBE]   = tlp_lbe;
      ibd_next[`TRV_IBD_CLASS] = `TRV_CLASS_NP;
      ibd_next[`TRV_IBD_KIND]  = (tlp_malformed || tlp_discard_reg) ? `TRV_NK_DROP : tlp_np_kind;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= 1'b1;
    end else if (out_take) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_ibd_reg    <= ibd_next;
      out_is_cpl_reg <= tlp_is_cpl;
    end
  end

  // ==========================================================================
  // Completion end
  // ==========================================================================

  assign abort_fail_end = abort_fire && cpl_store_kept && (line_count_reg != {NLINES_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_end_reg <= 1'b0;
    end else begin
      fail_end_reg <= (final_fire && fail_end) || abort_fail_end;
    end
  end

  assign cpl_end_valid  = (out_take && out_is_cpl_reg) || fail_end_reg;
  assign cpl_end_ok     = !fail_end_reg;

  // ==========================================================================
  // Own disposal and credit return
  // ==========================================================================

  assign abort_chain    = abort_fire && store_kept && (line_count_reg != {NLINES_W{1'b0}});
  assign own_chain_now  = (final_fire && chain_drop) || abort_chain;
  assign own_credit_now = (final_fire && credit_drop) || (abort_fire && tlp_is_posted);

  // A dropped TLP can claim up to 256 data credits. At most 128 of them are
  // returned per cycle and the rest in the cycles after, which keeps the sum
  // of three disposals inside ret_pd.
  assign own_pd_total   = own_pd_pending_reg + (own_credit_now ? {1'b0, tlp_pd_credits} : 10'd0);
  assign own_pd_sent    = (own_pd_total > OWN_PD_MAX) ? OWN_PD_MAX[7:0] : own_pd_total[7:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      own_valid_reg      <= 1'b0;
      own_pd_pending_reg <= 10'd0;
      ret_ph_reg         <= 2'd0;
      ret_pd_reg         <= 8'd0;
    end else begin
      own_valid_reg <= own_chain_now;
      own_pd_pending_reg <= own_pd_total - {2'b00, own_pd_sent};
      ret_ph_reg <= {1'b0, dw_free_valid} + {1'b0, pc_free_valid} + {1'b0, own_credit_now};
      ret_pd_reg         <= (dw_free_valid ? {2'b00, dw_free_pd} : 8'd0) +
                            (pc_free_valid ? {2'b00, pc_free_pd} : 8'd0) + own_pd_sent;
    end
  end

  always @(posedge clk) begin
    if (own_chain_now) begin
      own_head_reg   <= abort_fire ? chain_head_reg : chain_head;
      own_tail_reg   <= abort_fire ? chain_tail_reg : chain_tail;
      own_nlines_reg <= abort_fire ? line_count_reg : chain_lines;
    end
  end

  assign ret_ph = ret_ph_reg;
  assign ret_pd = ret_pd_reg;

  // ==========================================================================
  // Posted buffer
  // ==========================================================================
  trv_tlrx_pbuf u_pbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (pb_write),
      .wr_data         (s1_line_reg),
      .free_head       (free_head),
      .free_count      (free_count),
      .dw_free_valid   (dw_free_valid),
      .dw_free_head    (dw_free_head),
      .dw_free_tail    (dw_free_tail),
      .dw_free_nlines  (dw_free_nlines),
      .pc_free_valid   (pc_free_valid),
      .pc_free_head    (pc_free_head),
      .pc_free_tail    (pc_free_tail),
      .pc_free_nlines  (pc_free_nlines),
      .own_free_valid  (own_valid_reg),
      .own_free_head   (own_head_reg),
      .own_free_tail   (own_tail_reg),
      .own_free_nlines (own_nlines_reg),
      .pb_rd_en        (pb_rd_en),
      .pb_rd_line      (pb_rd_line),
      .pb_rd_data      (pb_rd_data),
      .pb_rd_next      (pb_rd_next),
      .pb_peer_rd_en   (pb_peer_rd_en),
      .pb_peer_rd_line (pb_peer_rd_line),
      .pb_peer_rd_grant(pb_peer_rd_grant),
      .pb_peer_rd_next (pb_peer_rd_next)
  );

  // ==========================================================================
  // Events
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_reg             <= {`TRV_EV_W{1'b0}};
      trig_fatal_reg     <= 1'b0;
      trig_nonfatal_reg  <= 1'b0;
      trig_malformed_reg <= 1'b0;
      eop_first_reg      <= 1'b0;
    end else begin
      ev_reg             <= final_fire ? final_events : {`TRV_EV_W{1'b0}};
      // Triggers are taken from the eop beat's first cycle in the line stage,
      // not from final_fire, so that a tail line or a stall never delays them.
      eop_first_reg      <= beat_load && s_rx_eop;
      trig_fatal_reg     <= eop_first_reg && !tlp_discard_reg && !tlp_malformed && tlp_msg_fatal;
      trig_nonfatal_reg  <= eop_first_reg && !tlp_discard_reg && !tlp_malformed && tlp_msg_nonfatal;
      trig_malformed_reg <= eop_first_reg && !tlp_discard_reg && tlp_malformed;
    end
  end

  always @(posedge clk) begin
    if (final_fire) begin
      ev_hdr_reg    <= tlp_raw;
      ev_src_id_reg <= tlp_rid;
    end
  end

  assign ev = ev_reg;
  assign ev_hdr = ev_hdr_reg;
  assign ev_src_id = ev_src_id_reg;
  assign trig_fatal = trig_fatal_reg;
  assign trig_nonfatal = trig_nonfatal_reg;
  assign trig_malformed = trig_malformed_reg;

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign idle = (free_count == ALL_LINES) && !in_tlp_reg && !s1_valid_reg && !out_valid_reg &&
                !own_valid_reg && !fail_end_reg && !abort_pending_reg;

endmodule

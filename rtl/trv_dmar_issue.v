// ============================================================================
// trv_dmar_issue.v : read acceptance, reservations and AR issue
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_issue #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,

    // Non-posted issue
    input  wire [           NUM_PORTS-1:0] np_valid,
    output wire [           NUM_PORTS-1:0] np_ready,
    input  wire [NUM_PORTS*`TRV_IBD_W-1:0] np_desc,

    // Entries toward the completion formers, one per AR or per request
    // without data
    input  wire [NUM_PORTS*`TRV_CPL_ENTRY_W-1:0] ent_tail,
    input  wire [                 NUM_PORTS-1:0] ent_release,
    output wire [                 NUM_PORTS-1:0] ent_push,
    output wire [                           1:0] ent_kind,
    output wire                                  ent_master,
    output wire [            `TRV_AR_SLOT_W-1:0] ent_slot,
    output wire [                          10:0] ent_start,
    output wire [                          10:0] ent_chunk_end,
    output wire [                          10:0] ent_end,
    output wire                                  ent_first,
    output wire [                           1:0] ent_lead,
    output wire [                           1:0] ent_trail,
    output wire [                           1:0] ent_mps,
    output wire                                  ent_rcb,
    output wire [                          15:0] ent_rid,
    output wire [                `TRV_TAG_W-1:0] ent_tag,
    output wire [                           2:0] ent_tc,
    output wire [                           2:0] ent_attr,

    // Slot allocation and releases, per master (releases per master and bank)
    output wire [                 1:0] alloc_valid,
    output wire [       NUM_PORTS-1:0] alloc_port,
    output wire [`TRV_CPL_ENTRY_W-1:0] alloc_entry,
    input  wire [2*`TRV_AR_SLOT_W-1:0] alloc_slot,
    input  wire [     2*NUM_PORTS-1:0] arrive_line,
    input  wire [     4*NUM_PORTS-1:0] free_line,
    input  wire [     4*NUM_PORTS-1:0] free_slot,

    // AR channels
    output wire [                1:0] ar_valid,
    input  wire [                1:0] ar_ready,
    output wire [  2*`TRV_M_ID_W-1:0] ar_id,
    output wire [2*`TRV_M_ADDR_W-1:0] ar_addr,
    output wire [               15:0] ar_len,
    output wire [2*`TRV_M_USER_W-1:0] ar_user,

    // Completion stream of the port held by its link
    input wire [NUM_PORTS-1:0] backed_up,

    // Completion streams and run state, for the link rate
    input wire [NUM_PORTS-1:0] txc_valid,
    input wire [NUM_PORTS-1:0] txc_ready,
    input wire [NUM_PORTS-1:0] port_running,

    // Transmit ready of each port's link
    input wire [NUM_PORTS-1:0] link_ready,

    // Nothing of the port accepted and not yet released
    output wire [NUM_PORTS-1:0] idle
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam SLOT_W = `TRV_AR_SLOT_W;
  localparam ENTRY_W = `TRV_CPL_ENTRY_W;
  localparam PAGE_W = `TRV_M_ADDR_W - 12;
  localparam AR_W = SLOT_W + `TRV_M_ADDR_W + 8 + `TRV_M_USER_W;
  localparam PORT_SLOTS = `TRV_AR_PORT_SLOTS;
  localparam PORT_LINES = `TRV_ROB_PORT_LINES;
  localparam TOTAL_SLOTS = `TRV_AR_PORT_TOTAL;
  localparam TOTAL_LINES = `TRV_ROB_PORT_TOTAL;
  localparam SHARE_SLOT_W = $clog2(TOTAL_SLOTS + 1);
  localparam SHARE_LINE_W = $clog2(TOTAL_LINES + 1);
  localparam PARK_LIMIT = 128;
  localparam LINK_WINDOW = `TRV_LINK_WINDOW;
  localparam LINK_BEATS = `TRV_LINK_BEATS;
  localparam LINK_COUNT_W = $clog2(LINK_WINDOW + 1);
  localparam BEATS_W = `TRV_RD_BEATS_W;
  localparam BEATS_ALL = NUM_PORTS * BEATS_W;

  localparam KIND_MRD = 2'd0;
  localparam KIND_ZERO = 2'd1;
  localparam KIND_UR = 2'd2;

  // Accepted descriptor per port
  reg  [   NUM_PORTS-1:0] hold_valid_reg;
  reg  [   NUM_PORTS-1:0] hold_sized_reg;
  reg  [   NUM_PORTS-1:0] hold_ready_reg;
  reg  [             1:0] hold_kind_reg     [  0:NUM_PORTS-1];
  reg  [      PAGE_W-1:0] hold_page_reg     [  0:NUM_PORTS-1];
  reg  [             9:0] hold_start_reg    [  0:NUM_PORTS-1];
  reg  [            10:0] hold_end_reg      [  0:NUM_PORTS-1];
  reg  [            10:0] hold_chunk_end_reg[  0:NUM_PORTS-1];
  reg  [             1:0] hold_lead_reg     [  0:NUM_PORTS-1];
  reg  [             1:0] hold_trail_reg    [  0:NUM_PORTS-1];
  reg  [             1:0] hold_mps_reg      [  0:NUM_PORTS-1];
  reg                     hold_rcb_reg      [  0:NUM_PORTS-1];
  reg  [            15:0] hold_rid_reg      [  0:NUM_PORTS-1];
  reg  [             7:0] hold_tag_reg      [  0:NUM_PORTS-1];
  reg  [             2:0] hold_tc_reg       [  0:NUM_PORTS-1];
  reg  [             2:0] hold_attr_reg     [  0:NUM_PORTS-1];
  reg  [             3:0] hold_chunks_reg   [  0:NUM_PORTS-1];
  reg  [             6:0] hold_lines_reg    [  0:NUM_PORTS-1];
  reg  [            10:0] hold_cut_reg      [  0:NUM_PORTS-1];
  reg  [             7:0] hold_whole_reg    [  0:NUM_PORTS-1];
  reg  [             3:0] hold_head_reg     [  0:NUM_PORTS-1];
  reg  [            10:0] hold_rest_reg     [  0:NUM_PORTS-1];
  reg  [     BEATS_W-1:0] hold_beats_reg    [  0:NUM_PORTS-1];

  // Reservations
  reg  [             6:0] free_slots_reg    [            0:1];
  reg  [             9:0] free_lines_reg    [            0:1];
  reg  [SHARE_SLOT_W-1:0] port_slots_reg    [0:2*NUM_PORTS-1];
  reg  [SHARE_LINE_W-1:0] port_lines_reg    [0:2*NUM_PORTS-1];
  reg  [SHARE_SLOT_W-1:0] total_slots_reg   [  0:NUM_PORTS-1];
  reg  [SHARE_LINE_W-1:0] total_lines_reg   [  0:NUM_PORTS-1];
  reg  [       ENTRY_W:0] port_entries_reg  [  0:NUM_PORTS-1];
  reg  [             8:0] parked_reg        [  0:NUM_PORTS-1];
  wire [ 2*NUM_PORTS-1:0] slot_back;
  wire [ 2*NUM_PORTS-1:0] line_back;

  // Link rate
  reg  [LINK_COUNT_W-1:0] offered_reg       [  0:NUM_PORTS-1];
  reg  [LINK_COUNT_W-1:0] taken_reg         [  0:NUM_PORTS-1];
  reg  [   NUM_PORTS-1:0] link_slow_reg;

  // AR engine
  reg                     engine_valid_reg;
  reg  [   NUM_PORTS-1:0] engine_port_reg;
  reg  [             1:0] engine_kind_reg;
  reg                     engine_master_reg;
  reg  [      PAGE_W-1:0] engine_page_reg;
  reg  [            10:0] engine_cs_reg;
  reg  [            10:0] engine_ce_reg;
  reg  [            10:0] engine_end_reg;
  reg                     engine_first_reg;
  reg  [             1:0] engine_lead_reg;
  reg  [             1:0] engine_trail_reg;
  reg  [             1:0] engine_mps_reg;
  reg                     engine_rcb_reg;
  reg  [            15:0] engine_rid_reg;
  reg  [             7:0] engine_tag_reg;
  reg  [             2:0] engine_tc_reg;
  reg  [             2:0] engine_attr_reg;

  reg                     run_reg;
  reg  [   NUM_PORTS-1:0] eligible_reg;
  reg                     cooldown_reg;
  reg  [   NUM_PORTS-1:0] held_reg;

  wire [   NUM_PORTS-1:0] eligible;
  wire [   NUM_PORTS-1:0] eager;
  wire [   NUM_PORTS-1:0] candidate;
  wire [   NUM_PORTS-1:0] leader;
  wire [   NUM_PORTS-1:0] request;
  wire [   NUM_PORTS-1:0] grant;
  wire                    take;
  wire                    take_mrd;
  wire                    engine_mrd;
  wire                    engine_emit;
  wire                    engine_last;
  wire                    engine_free;
  wire [             1:0] ar_push;
  wire [             1:0] ar_push_ready;
  wire [             1:0] ar_out_valid;
  wire [             3:0] ar_count_unused;
  wire [        AR_W-1:0] ar_entry;
  wire [        AR_W-1:0] ar_out0;
  wire [        AR_W-1:0] ar_out1;
  wire [      SLOT_W-1:0] engine_slot;
  wire [            10:0] engine_next_ce;
  wire [             6:0] engine_cs_line;
  wire [             6:0] engine_last_line;
  wire [       ENTRY_W:0] take_entries;
  wire [SHARE_SLOT_W-1:0] take_slots;
  wire [SHARE_LINE_W-1:0] take_lines;

  // Link beats of each port's held read
  wire [   BEATS_ALL-1:0] beats;

  // Selected port
  reg  [             1:0] sel_kind;
  reg                     sel_master;
  reg  [      PAGE_W-1:0] sel_page;
  reg  [             9:0] sel_start;
  reg  [            10:0] sel_end;
  reg  [            10:0] sel_chunk_end;
  reg  [             1:0] sel_lead;
  reg  [             1:0] sel_trail;
  reg  [             1:0] sel_mps;
  reg                     sel_rcb;
  reg  [            15:0] sel_rid;
  reg  [             7:0] sel_tag;
  reg  [             2:0] sel_tc;
  reg  [             2:0] sel_attr;
  reg  [             3:0] sel_chunks;
  reg  [             6:0] sel_lines;

  // ==========================================================================
  // Address helpers
  // ==========================================================================
  // End of the chunk that starts at start_dw. A rest of up to 512 bytes is one
  // chunk, otherwise the chunk ends on the read completion boundary at or
  // below start + 512 bytes, which is always a completion boundary too.
  function [10:0] chunk_end;
    input [10:0] start_dw;
    input [10:0] end_dw;
    input rcb;
    begin
      if ((end_dw - start_dw) <= 11'd128) begin
        chunk_end = end_dw;
      end else begin
        chunk_end = (start_dw + 11'd128) & (rcb ? 11'h7e0 : 11'h7f0);
      end
    end
  endfunction

  function [1:0] lead_bytes;
    input [3:0] be;
    begin
      casez (be)
        4'b???1: lead_bytes = 2'd0;
        4'b??10: lead_bytes = 2'd1;
        4'b?100: lead_bytes = 2'd2;
        default: lead_bytes = 2'd3;
      endcase
    end
  endfunction

  function [1:0] trail_bytes;
    input [3:0] be;
    begin
      casez (be)
        4'b1???: trail_bytes = 2'd0;
        4'b01??: trail_bytes = 2'd1;
        4'b001?: trail_bytes = 2'd2;
        default: trail_bytes = 2'd3;
      endcase
    end
  endfunction

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // A port that is not running takes and drops its reads, which owe nothing
  assign np_ready = run_reg ? (~hold_valid_reg | ~port_running) : {NUM_PORTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_hold
      // Only the read fields of the descriptor and the payload settings of
      // the configuration bundle are used here.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TRV_IBD_W-1:0] desc;
      wire [`TRV_CFG_W-1:0] cfg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [          10:0] len_dw;
      wire [           3:0] fbe;
      wire [           3:0] lbe;
      wire [           2:0] mps;
      wire [           1:0] mps_code;
      wire [          10:0] first_limit;
      wire [          10:0] rest;
      wire [          10:0] cut;
      wire [          11:0] over;
      wire [           5:0] whole;
      wire [           6:0] tail;
      // Sums divided by a beat of 16 DWs, which drops their low bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire [           7:0] spare;
      wire [           7:0] tail_sum;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [           8:0] middle;
      wire [           3:0] last;
      wire                  master;
      wire [           3:0] entries;
      wire [SHARE_SLOT_W:0] master_slots;
      wire [SHARE_LINE_W:0] master_lines;
      wire [SHARE_SLOT_W:0] total_slots;
      wire [SHARE_LINE_W:0] total_lines;
      wire                  other;
      wire                  one_master;
      wire                  share_room;

      assign desc = np_desc[port*`TRV_IBD_W+:`TRV_IBD_W];
      assign cfg = cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W];
      assign len_dw = (desc[`TRV_IBD_LEN] == 10'd0) ? 11'd1024 : {1'b0, desc[`TRV_IBD_LEN]};
      assign fbe = desc[`TRV_IBD_FBE];
      assign lbe = desc[`TRV_IBD_LBE];
      assign mps = cfg[`TRV_CFG_MPS];
      assign mps_code = (mps > `TRV_MPS_512) ? 2'd2 : mps[1:0];

      // Stage one: descriptor fields
      always @(posedge clk) begin
        if (!rst_n || !port_running[port]) begin
          hold_valid_reg[port] <= 1'b0;
          hold_sized_reg[port] <= 1'b0;
          hold_ready_reg[port] <= 1'b0;
        end else begin
          if (np_valid[port] && np_ready[port]) begin
            hold_valid_reg[port] <= 1'b1;
          end else if (grant[port] && take) begin
            hold_valid_reg[port] <= 1'b0;
          end
          hold_sized_reg[port] <= hold_valid_reg[port] && !(grant[port] && take);
          hold_ready_reg[port] <= hold_sized_reg[port] && !(grant[port] && take);
        end
      end

      always @(posedge clk) begin
        if (np_valid[port] && np_ready[port]) begin
          if (desc[`TRV_IBD_KIND] == `TRV_NK_UR) begin
            hold_kind_reg[port] <= KIND_UR;
          end else if ((len_dw == 11'd1) && (fbe == 4'd0)) begin
            hold_kind_reg[port] <= KIND_ZERO;
          end else begin
            hold_kind_reg[port] <= KIND_MRD;
          end
          hold_page_reg[port]  <= desc[`TRV_M_ADDR_W-1:12];
          hold_start_reg[port] <= desc[11:2];
          hold_end_reg[port]   <= {1'b0, desc[11:2]} + len_dw;
          hold_lead_reg[port]  <= lead_bytes(fbe);
          hold_trail_reg[port] <= (len_dw == 11'd1) ? trail_bytes(fbe) : trail_bytes(lbe);
          hold_mps_reg[port]   <= mps_code;
          hold_rcb_reg[port]   <= cfg[`TRV_CFG_RCB];
          hold_rid_reg[port]   <= desc[`TRV_IBD_RID];
          hold_tag_reg[port]   <= desc[`TRV_IBD_TAG];
          hold_tc_reg[port]    <= desc[`TRV_IBD_TC];
          hold_attr_reg[port]  <= {desc[`TRV_IBD_IDO], desc[`TRV_IBD_RO], desc[`TRV_IBD_NS]};
          hold_cut_reg[port]   <= cut;
          hold_whole_reg[port] <= len_dw[7:0] + 8'd18;
        end
      end

      // First completion boundary after the start, and the link beats of a
      // read that fits one completion
      assign cut = ({1'b0, desc[11:2]} + (11'd32 << mps_code)) &
          (cfg[`TRV_CFG_RCB] ? 11'h7e0 : 11'h7f0);

      // Stage two: first chunk and line count
      assign first_limit = chunk_end(
          {1'b0, hold_start_reg[port]}, hold_end_reg[port], hold_rcb_reg[port]
      );

      always @(posedge clk) begin
        if (hold_valid_reg[port] && !hold_sized_reg[port]) begin
          hold_chunk_end_reg[port] <= first_limit;
          hold_lines_reg[port]     <= hold_end_reg[port][10:4] - {1'b0, hold_start_reg[port][9:4]} +
              ((hold_end_reg[port][3:0] != 4'd0) ? 7'd1 : 7'd0);
          hold_head_reg[port]      <= (over[11] || (over == 12'd0)) ? hold_whole_reg[port][7:4] :
              spare[7:4];
          hold_rest_reg[port] <= (over[11] || (over == 12'd0)) ? 11'd0 : over[10:0];
        end
      end

      // Link beats of the first completion, header included, and the rest
      assign over  = {1'b0, hold_end_reg[port]} - {1'b0, hold_cut_reg[port]};
      assign spare = hold_cut_reg[port][7:0] - hold_start_reg[port][7:0] + 8'd18;

      // Stage three: chunk count
      assign rest  = hold_end_reg[port] - hold_chunk_end_reg[port];

      always @(posedge clk) begin
        if (hold_sized_reg[port] && !hold_ready_reg[port]) begin
          hold_chunks_reg[port] <= 4'd1 + rest[10:7] + {3'b000, (rest[6:0] != 7'd0)};
          hold_beats_reg[port]  <= (hold_kind_reg[port] == KIND_MRD) ?
              ({6'd0, hold_head_reg[port]} + {1'b0, middle} + {6'd0, last}) : 10'd1;
        end
      end

      // Full completions of MPS after the first, then the last one
      assign whole = hold_rest_reg[port][10:5] >> hold_mps_reg[port];
      assign tail = (hold_mps_reg[port] == 2'd0) ? {2'b00, hold_rest_reg[port][4:0]} :
          (hold_mps_reg[port] == 2'd1) ? {1'b0, hold_rest_reg[port][5:0]} :
          hold_rest_reg[port][6:0];
      assign tail_sum = {1'b0, tail} + 8'd18;
      assign middle = (hold_mps_reg[port] == 2'd0) ? ({3'd0, whole} + {2'd0, whole, 1'b0}) :
          (hold_mps_reg[port] == 2'd1) ? ({3'd0, whole} + {1'b0, whole, 2'b00}) :
          ({3'd0, whole} + {whole, 3'b000});
      assign last = (tail == 7'd0) ? 4'd0 : tail_sum[7:4];

      assign beats[port*BEATS_W+:BEATS_W] = hold_beats_reg[port];

      // Room for the whole request on its master and in the port's entries
      assign master = hold_page_reg[port][0];
      assign entries = (hold_kind_reg[port] == KIND_MRD) ? hold_chunks_reg[port] : 4'd1;

      // Share of the masters after the read
      assign master_slots = {1'b0, port_slots_reg[port*2+master]} +
          {{(SHARE_SLOT_W - 3) {1'b0}}, hold_chunks_reg[port]};
      assign master_lines = {1'b0, port_lines_reg[port*2+master]} +
          {{(SHARE_LINE_W - 6) {1'b0}}, hold_lines_reg[port]};
      assign total_slots = {1'b0, total_slots_reg[port]} +
          {{(SHARE_SLOT_W - 3) {1'b0}}, hold_chunks_reg[port]};
      assign total_lines = {1'b0, total_lines_reg[port]} +
          {{(SHARE_LINE_W - 6) {1'b0}}, hold_lines_reg[port]};

      // Every port stays within its total of both masters and its share of
      // each. Only a port whose link keeps up and which holds nothing on the
      // other master may take its whole total on one master, so a slow or
      // stopped drive still leaves the other ports enough of every master.
      assign other = ~master;
      assign one_master = !link_slow_reg[port] &&
          (port_slots_reg[port*2+other] == {SHARE_SLOT_W{1'b0}});
      assign share_room = (total_slots <= TOTAL_SLOTS) && (total_lines <= TOTAL_LINES) &&
          (one_master || ((master_slots <= PORT_SLOTS) && (master_lines <= PORT_LINES)));

      // A port whose link holds its completions and whose data waits in the
      // buffer beyond the park limit issues no new read. A port that waits on
      // memory keeps issuing, because holding it would only open a gap in its
      // completions one memory latency later.
      assign eligible[port] = hold_ready_reg[port] && engine_free &&
          (({1'b0, port_entries_reg[port]} + {4'b0000, entries}) <= `TRV_CPL_ENTRIES) &&
          ((hold_kind_reg[port] != KIND_MRD) ||
           ((!backed_up[port] || (parked_reg[port] < PARK_LIMIT)) &&
            ({3'b000, hold_chunks_reg[port]} <= free_slots_reg[master]) &&
            ({3'b000, hold_lines_reg[port]} <= free_lines_reg[master]) && share_room));

      // Returns of each master to the port, one bank at most
      assign slot_back[port*2] = free_slot[port] || free_slot[NUM_PORTS+port];
      assign slot_back[port*2+1] = free_slot[2*NUM_PORTS+port] || free_slot[3*NUM_PORTS+port];
      assign line_back[port*2] = free_line[port] || free_line[NUM_PORTS+port];
      assign line_back[port*2+1] = free_line[2*NUM_PORTS+port] || free_line[3*NUM_PORTS+port];
    end
  endgenerate

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  // Eligibility is registered to keep the counter arithmetic off the grant
  // path. A take blocks the next cycle, whose eligibility is then stale.
  always @(posedge clk) begin
    if (!rst_n) begin
      eligible_reg <= {NUM_PORTS{1'b0}};
      cooldown_reg <= 1'b0;
    end else begin
      eligible_reg <= eligible;
      cooldown_reg <= take;
    end
  end

  // Ports whose link holds their completions already have data waiting, so
  // under contention the others go first. Within that group the ports with
  // the most link credit go first, round robin among equals.
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {NUM_PORTS{1'b0}};
    end else begin
      held_reg <= backed_up;
    end
  end

  assign eager = eligible_reg & ~held_reg;
  assign candidate = (eager != {NUM_PORTS{1'b0}}) ? eager : eligible_reg;

  trv_dmar_share #(
      .NUM_PORTS(NUM_PORTS)
  ) u_share (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_ready  (link_ready),
      .port_running(port_running),
      .take        (take),
      .grant       (grant),
      .beats       (beats),
      .candidate   (candidate),
      .leader      (leader)
  );

  // A port that stops running is taken no further read, though its
  // eligibility is a cycle old
  assign request = cooldown_reg ? {NUM_PORTS{1'b0}} : (leader & port_running);

  trv_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(take),
      .grant  (grant)
  );

  assign take = (request != {NUM_PORTS{1'b0}});

  integer pick;
  always @(*) begin
    sel_kind      = 2'd0;
    sel_master    = 1'b0;
    sel_page      = {PAGE_W{1'b0}};
    sel_start     = 10'd0;
    sel_end       = 11'd0;
    sel_chunk_end = 11'd0;
    sel_lead      = 2'd0;
    sel_trail     = 2'd0;
    sel_mps       = 2'd0;
    sel_rcb       = 1'b0;
    sel_rid       = 16'd0;
    sel_tag       = 8'd0;
    sel_tc        = 3'd0;
    sel_attr      = 3'd0;
    sel_chunks    = 4'd0;
    sel_lines     = 7'd0;
    for (pick = 0; pick < NUM_PORTS; pick = pick + 1) begin
      if (grant[pick]) begin
        sel_kind      = sel_kind | hold_kind_reg[pick];
        sel_master    = sel_master | hold_page_reg[pick][0];
        sel_page      = sel_page | hold_page_reg[pick];
        sel_start     = sel_start | hold_start_reg[pick];
        sel_end       = sel_end | hold_end_reg[pick];
        sel_chunk_end = sel_chunk_end | hold_chunk_end_reg[pick];
        sel_lead      = sel_lead | hold_lead_reg[pick];
        sel_trail     = sel_trail | hold_trail_reg[pick];
        sel_mps       = sel_mps | hold_mps_reg[pick];
        sel_rcb       = sel_rcb | hold_rcb_reg[pick];
        sel_rid       = sel_rid | hold_rid_reg[pick];
        sel_tag       = sel_tag | hold_tag_reg[pick];
        sel_tc        = sel_tc | hold_tc_reg[pick];
        sel_attr      = sel_attr | hold_attr_reg[pick];
        sel_chunks    = sel_chunks | hold_chunks_reg[pick];
        sel_lines     = sel_lines | hold_lines_reg[pick];
      end
    end
  end

  assign take_mrd = take && (sel_kind == KIND_MRD);
  assign take_entries = (sel_kind == KIND_MRD) ? {3'b000, sel_chunks} : 7'd1;
  assign take_slots = {{(SHARE_SLOT_W - 4) {1'b0}}, sel_chunks};
  assign take_lines = {{(SHARE_LINE_W - 7) {1'b0}}, sel_lines};

  // ==========================================================================
  // Reservations
  // ==========================================================================
  // Each master returns up to one line and one slot per bank in a cycle, and
  // at most one of each per port, because a port has one walker.
  integer m;
  integer p;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (m = 0; m < 2; m = m + 1) begin
        free_slots_reg[m] <= `TRV_AR_SLOTS;
        free_lines_reg[m] <= `TRV_ROB_LINES;
      end
      for (p = 0; p < 2 * NUM_PORTS; p = p + 1) begin
        port_slots_reg[p] <= {SHARE_SLOT_W{1'b0}};
        port_lines_reg[p] <= {SHARE_LINE_W{1'b0}};
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        total_slots_reg[p]  <= {SHARE_SLOT_W{1'b0}};
        total_lines_reg[p]  <= {SHARE_LINE_W{1'b0}};
        port_entries_reg[p] <= {(ENTRY_W + 1) {1'b0}};
        parked_reg[p]       <= 9'd0;
      end
    end else begin
      for (m = 0; m < 2; m = m + 1) begin
        free_slots_reg[m] <= free_slots_reg[m] -
            ((take_mrd && (sel_master == m[0])) ? {3'b000, sel_chunks} : 7'd0) +
            ((free_slot[(2*m)*NUM_PORTS+:NUM_PORTS] != {NUM_PORTS{1'b0}}) ? 7'd1 : 7'd0) +
            ((free_slot[(2*m+1)*NUM_PORTS+:NUM_PORTS] != {NUM_PORTS{1'b0}}) ? 7'd1 : 7'd0);
        free_lines_reg[m] <= free_lines_reg[m] -
            ((take_mrd && (sel_master == m[0])) ? {3'b000, sel_lines} : 10'd0) +
            ((free_line[(2*m)*NUM_PORTS+:NUM_PORTS] != {NUM_PORTS{1'b0}}) ? 10'd1 : 10'd0) +
            ((free_line[(2*m+1)*NUM_PORTS+:NUM_PORTS] != {NUM_PORTS{1'b0}}) ? 10'd1 : 10'd0);
      end
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        port_entries_reg[p] <= port_entries_reg[p] +
            ((take && grant[p]) ? take_entries : {(ENTRY_W + 1) {1'b0}}) -
            {{ENTRY_W{1'b0}}, ent_release[p]};
        parked_reg[p] <= parked_reg[p] + {8'd0, arrive_line[p]} +
            {8'd0, arrive_line[NUM_PORTS+p]} - {8'd0, free_line[p]} -
            {8'd0, free_line[NUM_PORTS+p]} - {8'd0, free_line[2*NUM_PORTS+p]} -
            {8'd0, free_line[3*NUM_PORTS+p]};
        total_slots_reg[p] <= total_slots_reg[p] +
            ((take_mrd && grant[p]) ? take_slots : {SHARE_SLOT_W{1'b0}}) -
            {{(SHARE_SLOT_W - 1) {1'b0}}, slot_back[p*2]} -
            {{(SHARE_SLOT_W - 1) {1'b0}}, slot_back[p*2+1]};
        total_lines_reg[p] <= total_lines_reg[p] +
            ((take_mrd && grant[p]) ? take_lines : {SHARE_LINE_W{1'b0}}) -
            {{(SHARE_LINE_W - 1) {1'b0}}, line_back[p*2]} -
            {{(SHARE_LINE_W - 1) {1'b0}}, line_back[p*2+1]};
        for (m = 0; m < 2; m = m + 1) begin
          port_slots_reg[p*2+m] <= port_slots_reg[p*2+m] +
              ((take_mrd && grant[p] && (sel_master == m[0])) ? take_slots :
               {SHARE_SLOT_W{1'b0}}) - {{(SHARE_SLOT_W - 1) {1'b0}}, slot_back[p*2+m]};
          port_lines_reg[p*2+m] <= port_lines_reg[p*2+m] +
              ((take_mrd && grant[p] && (sel_master == m[0])) ? take_lines :
               {SHARE_LINE_W{1'b0}}) - {{(SHARE_LINE_W - 1) {1'b0}}, line_back[p*2+m]};
        end
      end
    end
  end

  // ==========================================================================
  // Link rate
  // ==========================================================================
  // A port counts as slow from reset and while it is not running, because a
  // stopped drive looks like a fast one until its first completion. The
  // transmit queue takes up to 32 beats of a window at once into its staging,
  // so the threshold sits above a half-rate link plus that burst.
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_link
      wire                    window_end;
      wire [LINK_COUNT_W-1:0] taken_next;

      assign window_end = (offered_reg[port] == (LINK_WINDOW - 1));
      assign taken_next = taken_reg[port] + {{(LINK_COUNT_W - 1) {1'b0}}, txc_ready[port]};

      always @(posedge clk) begin
        if (!rst_n || !port_running[port]) begin
          offered_reg[port]   <= {LINK_COUNT_W{1'b0}};
          taken_reg[port]     <= {LINK_COUNT_W{1'b0}};
          link_slow_reg[port] <= 1'b1;
        end else if (txc_valid[port]) begin
          if (window_end) begin
            offered_reg[port]   <= {LINK_COUNT_W{1'b0}};
            taken_reg[port]     <= {LINK_COUNT_W{1'b0}};
            link_slow_reg[port] <= (taken_next < LINK_BEATS);
          end else begin
            offered_reg[port] <= offered_reg[port] + {{(LINK_COUNT_W - 1) {1'b0}}, 1'b1};
            taken_reg[port]   <= taken_next;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // AR engine
  // ==========================================================================
  // Every taken request passes the engine, which writes one entry per AR, or
  // one entry without an AR for a request answered without data. The entries
  // of a request are therefore adjacent in the port's ring.
  assign engine_mrd = (engine_kind_reg == KIND_MRD);
  assign engine_emit = engine_valid_reg && (!engine_mrd || ar_push_ready[engine_master_reg]);
  assign engine_last = !engine_mrd || (engine_ce_reg == engine_end_reg);
  assign engine_free = !engine_valid_reg || (engine_emit && engine_last);
  assign engine_slot = alloc_slot[engine_master_reg*SLOT_W+:SLOT_W];
  assign engine_next_ce = chunk_end(engine_ce_reg, engine_end_reg, engine_rcb_reg);
  assign engine_cs_line = engine_cs_reg[10:4];
  assign engine_last_line = engine_ce_reg[10:4] - ((engine_ce_reg[3:0] == 4'd0) ? 7'd1 : 7'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_valid_reg <= 1'b0;
    end else if (take) begin
      engine_valid_reg <= 1'b1;
    end else if (engine_emit && engine_last) begin
      engine_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      engine_port_reg   <= grant;
      engine_kind_reg   <= sel_kind;
      engine_master_reg <= sel_master;
      engine_page_reg   <= sel_page;
      engine_cs_reg     <= {1'b0, sel_start};
      engine_ce_reg     <= sel_chunk_end;
      engine_end_reg    <= sel_end;
      engine_first_reg  <= 1'b1;
      engine_lead_reg   <= sel_lead;
      engine_trail_reg  <= sel_trail;
      engine_mps_reg    <= sel_mps;
      engine_rcb_reg    <= sel_rcb;
      engine_rid_reg    <= sel_rid;
      engine_tag_reg    <= sel_tag;
      engine_tc_reg     <= sel_tc;
      engine_attr_reg   <= sel_attr;
    end else if (engine_emit) begin
      engine_cs_reg    <= engine_ce_reg;
      engine_ce_reg    <= engine_next_ce;
      engine_first_reg <= 1'b0;
    end
  end

  assign alloc_valid = (engine_emit && engine_mrd) ? {engine_master_reg, !engine_master_reg} :
      2'b00;
  assign alloc_port = engine_port_reg;
  assign ar_push = alloc_valid;
  assign ar_entry = {
    engine_slot,
    engine_page_reg,
    engine_cs_line[5:0],
    6'b000000,
    1'b0,
    engine_last_line - engine_cs_line,
    engine_rid_reg
  };

  // Entry of the engine's port
  reg [ENTRY_W-1:0] engine_tail;

  integer tail_port;
  always @(*) begin
    engine_tail = {ENTRY_W{1'b0}};
    for (tail_port = 0; tail_port < NUM_PORTS; tail_port = tail_port + 1) begin
      if (engine_port_reg[tail_port]) begin
        engine_tail = engine_tail | ent_tail[tail_port*ENTRY_W+:ENTRY_W];
      end
    end
  end

  assign alloc_entry   = engine_tail;
  assign ent_push      = engine_emit ? engine_port_reg : {NUM_PORTS{1'b0}};
  assign ent_kind      = engine_kind_reg;
  assign ent_master    = engine_master_reg;
  assign ent_slot      = engine_slot;
  assign ent_start     = engine_cs_reg;
  assign ent_chunk_end = engine_ce_reg;
  assign ent_end       = engine_end_reg;
  assign ent_first     = engine_first_reg;
  assign ent_lead      = engine_lead_reg;
  assign ent_trail     = engine_trail_reg;
  assign ent_mps       = engine_mps_reg;
  assign ent_rcb       = engine_rcb_reg;
  assign ent_rid       = engine_rid_reg;
  assign ent_tag       = engine_tag_reg;
  assign ent_tc        = engine_tc_reg;
  assign ent_attr      = engine_attr_reg;

  // ==========================================================================
  // AR queues
  // ==========================================================================
  trv_fifo #(
      .WIDTH  (AR_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_ar0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push[0]),
      .in_ready (ar_push_ready[0]),
      .in_data  (ar_entry),
      .out_valid(ar_out_valid[0]),
      .out_ready(ar_ready[0]),
      .out_data (ar_out0),
      .count    (ar_count_unused[1:0])
  );

  trv_fifo #(
      .WIDTH  (AR_W),
      .DEPTH  (2),
      .ADDR_W (1),
      .COUNT_W(2)
  ) u_ar1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push[1]),
      .in_ready (ar_push_ready[1]),
      .in_data  (ar_entry),
      .out_valid(ar_out_valid[1]),
      .out_ready(ar_ready[1]),
      .out_data (ar_out1),
      .count    (ar_count_unused[3:2])
  );

  assign ar_valid = ar_out_valid;

  assign {ar_id[0+:SLOT_W], ar_addr[0+:`TRV_M_ADDR_W], ar_len[0+:8], ar_user[0+:16]} = ar_out0;
  assign {ar_id[SLOT_W+:SLOT_W], ar_addr[`TRV_M_ADDR_W+:`TRV_M_ADDR_W], ar_len[8+:8],
          ar_user[16+:16]} = ar_out1;

  // ==========================================================================
  // Idle
  // ==========================================================================
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_idle
      assign idle[port] = !hold_valid_reg[port] &&
          !(engine_valid_reg && engine_port_reg[port]) &&
          (total_slots_reg[port] == {SHARE_SLOT_W{1'b0}}) &&
          (total_lines_reg[port] == {SHARE_LINE_W{1'b0}});
    end
  endgenerate

endmodule

// ============================================================================
// trv_dmar_chk.sv : bound assertions for the read engine
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_chk #(
    parameter NUM_PORTS = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [    NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input logic [               NUM_PORTS-1:0] np_valid,
    input logic [               NUM_PORTS-1:0] np_ready,
    input logic [    NUM_PORTS*`TRV_IBD_W-1:0] np_desc,
    input logic [               NUM_PORTS-1:0] txc_valid,
    input logic [               NUM_PORTS-1:0] txc_ready,
    input logic [               NUM_PORTS-1:0] txc_sop,
    input logic [               NUM_PORTS-1:0] txc_eop,
    input logic [   NUM_PORTS*`TRV_DATA_W-1:0] txc_data,
    input logic [NUM_PORTS*`TRV_LAST_DW_W-1:0] txc_last_dw,
    input logic [               NUM_PORTS-1:0] txc_ro,
    input logic [               NUM_PORTS-1:0] port_running,
    input logic [               NUM_PORTS-1:0] link_ready,
    input logic [               NUM_PORTS-1:0] idle,
    input logic [               NUM_PORTS-1:0] rresp_err,
    input logic [             `TRV_M_ID_W-1:0] m_axi0_arid,
    input logic [           `TRV_M_ADDR_W-1:0] m_axi0_araddr,
    input logic [                         7:0] m_axi0_arlen,
    input logic [                         2:0] m_axi0_arsize,
    input logic [                         1:0] m_axi0_arburst,
    input logic [                         3:0] m_axi0_arcache,
    input logic [                         2:0] m_axi0_arprot,
    input logic [           `TRV_M_USER_W-1:0] m_axi0_aruser,
    input logic                                m_axi0_arvalid,
    input logic                                m_axi0_arready,
    input logic [             `TRV_M_ID_W-1:0] m_axi0_rid,
    input logic [             `TRV_DATA_W-1:0] m_axi0_rdata,
    input logic [                         1:0] m_axi0_rresp,
    input logic                                m_axi0_rlast,
    input logic                                m_axi0_rvalid,
    input logic                                m_axi0_rready,
    input logic [             `TRV_M_ID_W-1:0] m_axi1_arid,
    input logic [           `TRV_M_ADDR_W-1:0] m_axi1_araddr,
    input logic [                         7:0] m_axi1_arlen,
    input logic [                         2:0] m_axi1_arsize,
    input logic [                         1:0] m_axi1_arburst,
    input logic [                         3:0] m_axi1_arcache,
    input logic [                         2:0] m_axi1_arprot,
    input logic [           `TRV_M_USER_W-1:0] m_axi1_aruser,
    input logic                                m_axi1_arvalid,
    input logic                                m_axi1_arready,
    input logic [             `TRV_M_ID_W-1:0] m_axi1_rid,
    input logic [             `TRV_DATA_W-1:0] m_axi1_rdata,
    input logic [                         1:0] m_axi1_rresp,
    input logic                                m_axi1_rlast,
    input logic                                m_axi1_rvalid,
    input logic                                m_axi1_rready
);

  // ==========================================================================
  // Master channels gathered by index
  // ==========================================================================
  localparam SLOTS = `TRV_AR_SLOTS;

  logic [1:0]                    ar_valid;
  logic [1:0]                    ar_ready;
  logic [1:0][  `TRV_M_ID_W-1:0] ar_id;
  logic [1:0][`TRV_M_ADDR_W-1:0] ar_addr;
  logic [1:0][              7:0] ar_len;
  logic [1:0][             99:0] ar_payload;
  logic [1:0]                    r_valid;
  logic [1:0]                    r_ready;
  logic [1:0]                    r_last;
  logic [1:0][  `TRV_M_ID_W-1:0] r_id;
  logic [1:0][            514:0] r_payload;

  assign ar_valid = {m_axi1_arvalid, m_axi0_arvalid};
  assign ar_ready = {m_axi1_arready, m_axi0_arready};
  assign ar_id[0] = m_axi0_arid;
  assign ar_id[1] = m_axi1_arid;
  assign ar_addr[0] = m_axi0_araddr;
  assign ar_addr[1] = m_axi1_araddr;
  assign ar_len[0] = m_axi0_arlen;
  assign ar_len[1] = m_axi1_arlen;
  assign ar_payload[0] = {
    m_axi0_araddr,
    m_axi0_arlen,
    m_axi0_aruser,
    m_axi0_arsize,
    m_axi0_arburst,
    m_axi0_arcache,
    m_axi0_arprot
  };
  assign ar_payload[1] = {
    m_axi1_araddr,
    m_axi1_arlen,
    m_axi1_aruser,
    m_axi1_arsize,
    m_axi1_arburst,
    m_axi1_arcache,
    m_axi1_arprot
  };
  assign r_valid = {m_axi1_rvalid, m_axi0_rvalid};
  assign r_ready = {m_axi1_rready, m_axi0_rready};
  assign r_last = {m_axi1_rlast, m_axi0_rlast};
  assign r_id[0] = m_axi0_rid;
  assign r_id[1] = m_axi1_rid;
  assign r_payload[0] = {m_axi0_rdata, m_axi0_rresp, m_axi0_rlast};
  assign r_payload[1] = {m_axi1_rdata, m_axi1_rresp, m_axi1_rlast};

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_ar_constants :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi0_arsize == 3'd6) && (m_axi1_arsize == 3'd6) &&
      (m_axi0_arburst == `TRV_AXI_BURST_INCR) && (m_axi1_arburst == `TRV_AXI_BURST_INCR) &&
      (m_axi0_arcache == 4'b0011) && (m_axi1_arcache == 4'b0011) &&
      (m_axi0_arprot == 3'd0) && (m_axi1_arprot == 3'd0));

  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |=> (txc_valid == '0) && (np_ready == '0) && (ar_valid == 2'b00) &&
                 (m_axi0_rready == 1'b0) && (m_axi1_rready == 1'b0));

  // ==========================================================================
  // Port streams
  // ==========================================================================
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      logic [`TRV_IBD_W-1:0] desc;
      logic [`TRV_IBD_W-1:0] desc_prev_reg;
      logic np_wait_reg;
      logic [`TRV_DATA_W+`TRV_LAST_DW_W+2:0] beat;
      logic [`TRV_DATA_W+`TRV_LAST_DW_W+2:0] beat_prev_reg;
      logic txc_wait_reg;
      logic in_tlp_reg;

      assign desc = np_desc[port*`TRV_IBD_W+:`TRV_IBD_W];
      assign beat = {
        txc_data[port*`TRV_DATA_W+:`TRV_DATA_W],
        txc_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W],
        txc_sop[port],
        txc_eop[port],
        txc_ro[port]
      };

      // Stalled transfers, one cycle back
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          np_wait_reg  <= 1'b0;
          txc_wait_reg <= 1'b0;
        end else begin
          np_wait_reg  <= np_valid[port] && !np_ready[port];
          txc_wait_reg <= txc_valid[port] && !txc_ready[port];
        end
        desc_prev_reg <= desc;
        beat_prev_reg <= beat;
      end

      // Descriptor handshake
      a_np_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          np_wait_reg |-> np_valid[port] && (desc == desc_prev_reg));

      // Completion handshake
      a_txc_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          txc_wait_reg |-> txc_valid[port] && (beat == beat_prev_reg));

      // Framing
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          in_tlp_reg <= 1'b0;
        end else if (txc_valid[port] && txc_ready[port]) begin
          in_tlp_reg <= !txc_eop[port];
        end
      end

      a_txc_sop_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          txc_valid[port] && !in_tlp_reg |-> txc_sop[port]);

      a_txc_no_sop_inside :
      assert property (@(posedge clk) disable iff (!rst_n)
          txc_valid[port] && in_tlp_reg |-> !txc_sop[port]);

      a_txc_full_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
          txc_valid[port] && !txc_eop[port] |->
          (txc_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W] == 4'd15));

      // A completion header is 3 DW, so an eop on the first beat ends at DW 2 or later
      a_txc_header_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
          txc_valid[port] && txc_sop[port] && txc_eop[port] |->
          (txc_last_dw[port*`TRV_LAST_DW_W+:`TRV_LAST_DW_W] >= 4'd2));

      a_txc_is_completion :
      assert property (@(posedge clk) disable iff (!rst_n)
          txc_valid[port] && txc_sop[port] |->
          (txc_data[port*`TRV_DATA_W+24+:5] == `TRV_TYPE_CPL));

      a_idle_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) idle[port] |-> !txc_valid[port]);

      // Link rate of the port, counted apart from the block
      int  link_offered;
      int  link_taken;
      bit  link_slow;
      bit  link_trace;

      initial link_trace = $test$plusargs("DMAR_STATS");

      always_ff @(posedge clk) begin
        if (!rst_n || !port_running[port]) begin
          link_offered <= 0;
          link_taken   <= 0;
          link_slow    <= 1'b1;
        end else if (txc_valid[port]) begin
          if (link_offered + 1 == `TRV_LINK_WINDOW) begin
            if (link_trace)
              $display("DMAR_LINK port %0d beats %0d of %0d", port,
                       link_taken + int'(txc_ready[port]), `TRV_LINK_WINDOW);
            link_slow    <= (link_taken + int'(txc_ready[port])) < `TRV_LINK_BEATS;
            link_offered <= 0;
            link_taken   <= 0;
          end else begin
            link_offered <= link_offered + 1;
            link_taken   <= link_taken + int'(txc_ready[port]);
          end
        end
      end

      a_link_slow :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.link_slow_reg[port] == link_slow);

      // Total of both masters held by the port
      a_port_slots :
      assert property (@(posedge clk) disable iff (!rst_n)
          (int'(u_issue.total_slots_reg[port]) ==
           int'(u_issue.port_slots_reg[port*2]) + int'(u_issue.port_slots_reg[port*2+1])) &&
          (int'(u_issue.total_slots_reg[port]) <= `TRV_AR_PORT_TOTAL));

      a_port_lines :
      assert property (@(posedge clk) disable iff (!rst_n)
          (int'(u_issue.total_lines_reg[port]) ==
           int'(u_issue.port_lines_reg[port*2]) + int'(u_issue.port_lines_reg[port*2+1])) &&
          (int'(u_issue.total_lines_reg[port]) <= `TRV_ROB_PORT_TOTAL));

      // A read beyond the share of a master is eligible only for a port whose
      // link keeps up and which holds nothing on the other master. The take
      // follows a cycle later, when the counts can only have fallen.
      int master_of;
      assign master_of = int'(u_issue.g_hold[port].master);

      a_master_share :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.eligible[port] && (u_issue.hold_kind_reg[port] == 2'd0) &&
          (link_slow || (u_issue.port_slots_reg[port*2+1-master_of] != '0)) |->
          (int'(u_issue.port_slots_reg[port*2+master_of]) +
           int'(u_issue.hold_chunks_reg[port]) <= `TRV_AR_PORT_SLOTS) &&
          (int'(u_issue.port_lines_reg[port*2+master_of]) +
           int'(u_issue.hold_lines_reg[port]) <= `TRV_ROB_PORT_LINES));

      a_take_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.take && u_issue.grant[port] |->
          u_issue.eligible_reg[port] && !u_issue.cooldown_reg);

      // Entry ring: reserved at take, written by the engine, released at the head
      logic [`TRV_CPL_ENTRY_W:0] ring_used;
      assign ring_used = g_cpl[port].u_cpl.tail_reg - g_cpl[port].u_cpl.head_reg;

      a_ring_reserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          (u_issue.port_entries_reg[port] >= ring_used) &&
          (u_issue.port_entries_reg[port] <= (`TRV_CPL_ENTRY_W + 1)'(`TRV_CPL_ENTRIES)));

      a_ring_push_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_cpl[port].u_cpl.ent_push |->
          !g_cpl[port].u_cpl.valid_reg[g_cpl[port].u_cpl.tail_index]);

      a_ring_done_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!g_cpl[port].u_cpl.done_valid[0] ||
           (g_cpl[port].u_cpl.valid_reg[g_cpl[port].u_cpl.done_entry[0+:`TRV_CPL_ENTRY_W]] &&
            !g_cpl[port].u_cpl.done_reg[g_cpl[port].u_cpl.done_entry[0+:`TRV_CPL_ENTRY_W]])) &&
          (!g_cpl[port].u_cpl.done_valid[1] ||
           (g_cpl[port].u_cpl.valid_reg[g_cpl[port].u_cpl.done_entry[`TRV_CPL_ENTRY_W+:`TRV_CPL_ENTRY_W]] &&
            !g_cpl[port].u_cpl.done_reg[g_cpl[port].u_cpl.done_entry[`TRV_CPL_ENTRY_W+:`TRV_CPL_ENTRY_W]])));

      // Data order: the entry taken was ready one cycle earlier, when the
      // pick was formed, and no ready entry was older
      logic [`TRV_CPL_ENTRIES-1:0] candidate_prev_reg;
      logic [`TRV_CPL_ENTRY_W-1:0] head_prev_reg;
      logic                        older_ready;
      logic                        taking;

      always_ff @(posedge clk) begin
        candidate_prev_reg <= g_cpl[port].u_cpl.candidate;
        head_prev_reg      <= g_cpl[port].u_cpl.head_index;
      end

      always_comb begin
        older_ready = 1'b0;
        for (int i = 0; i < `TRV_CPL_ENTRIES; i++) begin
          if (`TRV_CPL_ENTRY_W'(int'(head_prev_reg) + i) == g_cpl[port].u_cpl.pick) break;
          if (candidate_prev_reg[`TRV_CPL_ENTRY_W'(int'(head_prev_reg) + i)]) older_ready = 1'b1;
        end
      end

      assign taking = (g_cpl[port].u_cpl.state_reg == g_cpl[port].u_cpl.ST_IDLE) &&
          g_cpl[port].u_cpl.pick_valid;

      a_pick_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          taking |-> candidate_prev_reg[g_cpl[port].u_cpl.pick] &&
          g_cpl[port].u_cpl.ready[g_cpl[port].u_cpl.pick]);

      a_pick_oldest :
      assert property (@(posedge clk) disable iff (!rst_n) taking |-> !older_ready);

      // The later ARs of a request are planned in address order
      a_pick_follows :
      assert property (@(posedge clk) disable iff (!rst_n)
          taking && g_cpl[port].u_cpl.follow_reg[g_cpl[port].u_cpl.pick] &&
          (g_cpl[port].u_cpl.pick != g_cpl[port].u_cpl.head_index) |->
          !g_cpl[port].u_cpl.valid_reg[g_cpl[port].u_cpl.pick-1'b1]);

      // Queues of the completion former
      a_hdr_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_cpl[port].u_cpl.hdr_push |-> g_cpl[port].u_cpl.hdr_in_ready);

      a_hdr_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_cpl[port].u_cpl.u_fmt.hdr_pop |-> g_cpl[port].u_cpl.u_fmt.hdr_valid);

      a_run_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_cpl[port].u_cpl.run_push |-> g_cpl[port].u_cpl.run_in_ready);

      a_line_buffer_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_cpl[port].u_cpl.u_walk.line_count_reg <= 3'd4);

      a_line_pop_available :
      assert property (@(posedge clk) disable iff (!rst_n)
          {1'b0, g_cpl[port].u_cpl.u_walk.line_pop} <= g_cpl[port].u_cpl.u_walk.line_count_reg);

      a_line_claim_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_cpl[port].u_cpl.u_walk.claim_reg <= 3'd4);

      // One walker per port: one bank request and at most one grant and one
      // line return a cycle, each grant answering its own request
      a_walker_one_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0(g_cpl[port].u_cpl.rd_req));

      a_walker_one_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0(g_cpl[port].u_cpl.rd_grant) &&
          ((g_cpl[port].u_cpl.rd_grant & ~g_cpl[port].u_cpl.rd_req) == 4'd0));

      a_walker_one_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0(g_cpl[port].u_cpl.line_valid));

      // A line comes from the bank that was granted two cycles earlier
      a_walker_line_source :
      assert property (@(posedge clk) disable iff (!rst_n)
          (g_cpl[port].u_cpl.line_valid != 4'd0) |->
          (g_cpl[port].u_cpl.line_valid == (4'd1 << g_cpl[port].u_cpl.u_walk.source_b_reg)));
    end
  endgenerate

  // ==========================================================================
  // Master channels
  // ==========================================================================
  logic [1:0][SLOTS-1:0] slot_busy;

  assign slot_busy = {u_rob1.slot_busy_reg, u_rob0.slot_busy_reg};

  genvar master;
  generate
    for (master = 0; master < 2; master = master + 1) begin : g_master
      logic [SLOTS-1:0] open_reg;
      logic [9:0] lines_held;
      logic ar_wait_reg;
      logic r_wait_reg;
      logic [99:0] ar_prev_reg;
      logic [`TRV_M_ID_W-1:0] ar_id_prev_reg;
      logic [514:0] r_prev_reg;
      logic [`TRV_M_ID_W-1:0] r_id_prev_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ar_wait_reg <= 1'b0;
          r_wait_reg  <= 1'b0;
        end else begin
          ar_wait_reg <= ar_valid[master] && !ar_ready[master];
          r_wait_reg  <= r_valid[master] && !r_ready[master];
        end
        ar_prev_reg    <= ar_payload[master];
        ar_id_prev_reg <= ar_id[master];
        r_prev_reg     <= r_payload[master];
        r_id_prev_reg  <= r_id[master];
      end

      a_ar_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          ar_wait_reg |-> ar_valid[master] && (ar_payload[master] == ar_prev_reg) &&
          (ar_id[master] == ar_id_prev_reg));

      a_r_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          r_wait_reg |-> r_valid[master] && (r_payload[master] == r_prev_reg) &&
          (r_id[master] == r_id_prev_reg));

      // Burst shape
      a_ar_shape :
      assert property (@(posedge clk) disable iff (!rst_n)
          ar_valid[master] |-> (ar_addr[master][5:0] == 6'd0) && (ar_len[master] <= 8'd8));

      // The master follows address bit 12
      a_ar_master :
      assert property (@(posedge clk) disable iff (!rst_n)
          ar_valid[master] |-> (ar_addr[master][12] == master[0]));

      // Slots open from AR to the last R beat
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          open_reg <= '0;
        end else begin
          if (ar_valid[master] && ar_ready[master]) begin
            open_reg[ar_id[master]] <= 1'b1;
          end
          if (r_valid[master] && r_ready[master] && r_last[master]) begin
            open_reg[r_id[master]] <= 1'b0;
          end
        end
      end

      a_arid_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          ar_valid[master] && ar_ready[master] |-> !open_reg[ar_id[master]]);

      a_rid_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          r_valid[master] && r_ready[master] |-> open_reg[r_id[master]]);

      // Reservation bookkeeping
      always_comb begin
        lines_held = '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          lines_held = lines_held + 10'(u_issue.port_lines_reg[p*2+master]);
        end
      end

      a_lines_conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          (u_issue.free_lines_reg[master] + lines_held) == 10'(`TRV_ROB_LINES));

      a_slots_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.free_slots_reg[master] <= 7'(SLOTS));

      // Slots reserved by the ports are free in the pool count, and slots
      // allocated to ARs are among those reserved
      logic [6:0] slots_held;

      always_comb begin
        slots_held = '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          slots_held = slots_held + 7'(u_issue.port_slots_reg[p*2+master]);
        end
      end

      a_slots_conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          (u_issue.free_slots_reg[master] + slots_held) == 7'(SLOTS));

      a_slots_allocated :
      assert property (@(posedge clk) disable iff (!rst_n)
          7'($countones(slot_busy[master])) <= slots_held);

      a_lines_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.free_lines_reg[master] <= 10'(`TRV_ROB_LINES));

      a_ar_queue_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.ar_push[master] |-> u_issue.ar_push_ready[master]);
    end
  endgenerate

  // ==========================================================================
  // Reads of ports that stop, reservation returns
  // ==========================================================================
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_stop
      a_take_running :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.take && u_issue.grant[port] |-> port_running[port]);

      a_hold_dropped :
      assert property (@(posedge clk) disable iff (!rst_n)
          !port_running[port] |=> !u_issue.hold_valid_reg[port]);

      a_np_drop_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          !port_running[port] && u_issue.run_reg |-> np_ready[port]);

      // Every return of a slot or line meets a reservation of the port
      for (master = 0; master < 2; master = master + 1) begin : g_back
        int slots_open;
        int lines_open;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            slots_open <= 0;
            lines_open <= 0;
          end else begin
            slots_open <= slots_open +
                int'(u_issue.alloc_valid[master] && u_issue.alloc_port[port]) -
                int'(u_issue.slot_back[port*2+master]);
            lines_open <= lines_open +
                ((u_issue.take_mrd && u_issue.grant[port] && (u_issue.sel_master == master[0])) ?
                 int'(u_issue.sel_lines) : 0) - int'(u_issue.line_back[port*2+master]);
          end
        end

        a_slot_back_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            u_issue.slot_back[port*2+master] |-> (slots_open > 0));

        a_slots_within_reserve :
        assert property (@(posedge clk) disable iff (!rst_n)
            (slots_open >= 0) && (slots_open <= int'(u_issue.port_slots_reg[port*2+master])));

        a_line_back_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            u_issue.line_back[port*2+master] |-> (lines_open > 0));

        a_lines_match_reserve :
        assert property (@(posedge clk) disable iff (!rst_n)
            lines_open == int'(u_issue.port_lines_reg[port*2+master]));
      end

      a_idle_nothing_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          idle[port] |-> (u_issue.port_slots_reg[port*2] == '0) &&
          (u_issue.port_slots_reg[port*2+1] == '0) && !u_issue.hold_valid_reg[port]);
    end
  endgenerate

  // A taken read emits every AR of its split before the engine takes another
  a_engine_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_issue.engine_valid_reg && !(u_issue.engine_emit && u_issue.engine_last) |=>
      u_issue.engine_valid_reg && $stable(u_issue.engine_port_reg) &&
      $stable(u_issue.engine_end_reg));

  generate
    for (master = 0; master < 2; master = master + 1) begin : g_alloc
      a_alloc_free_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.alloc_valid[master] |->
          !slot_busy[master][u_issue.alloc_slot[master*`TRV_AR_SLOT_W+:`TRV_AR_SLOT_W]]);
    end
  endgenerate

  // ==========================================================================
  // Link credit
  // ==========================================================================
  // Link beats of the completions of a read, from the split rules
  function automatic int cpl_beats(int start_dw, int end_dw, int mps, int rcb);
    int cut;
    int beats;
    int mps_dw;
    int rcb_dw;
    mps_dw = 32 << mps;
    rcb_dw = rcb ? 32 : 16;
    beats  = 0;
    while (start_dw < end_dw) begin
      cut = ((start_dw + mps_dw) / rcb_dw) * rcb_dw;
      if (cut > end_dw) cut = end_dw;
      beats += (3 + cut - start_dw + 15) / 16;
      start_dw = cut;
    end
    return beats;
  endfunction

  localparam int CREDIT_MAX = `TRV_RD_CREDIT_MAX;
  localparam int CREDIT_MIN = `TRV_RD_CREDIT_MIN;

  int                   model_all[NUM_PORTS];
  logic [NUM_PORTS-1:0] clamped_all;
  logic                 level_seen_reg;

  // Served group: eligible ports not held by their link, or all eligible
  // ports when none is free, both one cycle old
  logic [NUM_PORTS-1:0] eligible_seen_reg;
  logic [NUM_PORTS-1:0] held_seen_reg;
  logic [NUM_PORTS-1:0] free_seen;
  logic [NUM_PORTS-1:0] group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_seen_reg <= '0;
      held_seen_reg     <= '0;
    end else begin
      eligible_seen_reg <= u_issue.eligible;
      held_seen_reg     <= u_issue.backed_up;
    end
  end

  assign free_seen = eligible_seen_reg & ~held_seen_reg;
  assign group = (free_seen != '0) ? free_seen : eligible_seen_reg;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_credit
      int credit;
      int expect_beats;
      int model;

      assign credit = int'(u_issue.u_share.credit_reg[port]);
      assign model_all[port] = model;
      assign expect_beats = (u_issue.hold_kind_reg[port] == 2'd0) ?
          cpl_beats(int'(u_issue.hold_start_reg[port]), int'(u_issue.hold_end_reg[port]),
                    int'(u_issue.hold_mps_reg[port]), int'(u_issue.hold_rcb_reg[port])) : 1;

      a_beats_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.hold_ready_reg[port] |-> int'(u_issue.hold_beats_reg[port]) == expect_beats);

      a_credit_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          (credit >= CREDIT_MIN) && (credit <= CREDIT_MAX));

      a_credit_stopped :
      assert property (@(posedge clk) disable iff (!rst_n)
          !port_running[port] |=> (u_issue.u_share.credit_reg[port] == '0));

      // Gains one a link beat slot, pays the link beats of each taken read,
      // and steps down with every port while all candidates are in credit
      int gained;
      logic slot_seen_reg;

      assign gained = model + int'(slot_seen_reg && (model < CREDIT_MAX)) -
          int'(level_seen_reg && (model > CREDIT_MIN));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          slot_seen_reg <= 1'b0;
        end else begin
          slot_seen_reg <= link_ready[port] && port_running[port];
        end
        if (!rst_n || !port_running[port]) begin
          model <= 0;
        end else if (u_issue.take && u_issue.grant[port]) begin
          model <= (gained - expect_beats < CREDIT_MIN) ? CREDIT_MIN : gained - expect_beats;
        end else begin
          model <= gained;
        end
      end

      a_credit_model :
      assert property (@(posedge clk) disable iff (!rst_n) credit == model);

      assign clamped_all[port] = u_issue.take && u_issue.grant[port] &&
          (gained - expect_beats < CREDIT_MIN);

      // A granted port has no candidate with more credit one cycle earlier
      a_grant_leads :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_issue.take && u_issue.grant[port] |->
          (u_issue.candidate[port] &&
           ((~u_issue.candidate | u_issue.u_share.ahead_reg[port*NUM_PORTS+:NUM_PORTS]) ==
            '1)));
    end
  endgenerate

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_seen_reg <= 1'b0;
    end else begin
      level_seen_reg <= (group != '0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (group[p] && (model_all[p] <= 0)) level_seen_reg <= 1'b0;
      end
    end
  end

  a_leader_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_issue.candidate != '0) |-> (u_issue.leader != '0) &&
      ((u_issue.leader & ~u_issue.candidate) == '0));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_issue.take |-> ($countones(u_issue.grant) == 1) &&
      ((u_issue.grant & ~u_issue.request) == '0));

  // ==========================================================================
  // Grant reference
  // ==========================================================================
  // Among the group, the ports with the most credit one cycle old are
  // masked with the present port_running, and the first of them after the
  // last winner is granted. No read is taken in the cycle after a take.
  int                   credit_seen_reg[NUM_PORTS];
  logic                 take_seen_reg;
  logic [NUM_PORTS-1:0] richest;
  logic [NUM_PORTS-1:0] expect_request;
  logic [NUM_PORTS-1:0] expect_grant;
  logic [NUM_PORTS-1:0] taken;
  int                   last_winner;
  int                   expect_winner;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) credit_seen_reg[p] <= model_all[p];
    if (!rst_n) begin
      take_seen_reg <= 1'b0;
      last_winner   <= NUM_PORTS - 1;
    end else begin
      take_seen_reg <= u_issue.take;
      if (expect_request != '0) last_winner <= expect_winner;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      richest[p] = group[p];
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (group[q] && (credit_seen_reg[q] > credit_seen_reg[p])) richest[p] = 1'b0;
      end
    end
    expect_request = take_seen_reg ? '0 : (richest & port_running);
    expect_winner  = last_winner;
    expect_grant   = '0;
    for (int step = NUM_PORTS; step >= 1; step--) begin
      if (expect_request[(last_winner+step)%NUM_PORTS])
        expect_winner = (last_winner + step) % NUM_PORTS;
    end
    if (expect_request != '0) expect_grant[expect_winner] = 1'b1;
  end

  assign taken = u_issue.take ? u_issue.grant : '0;

  a_take_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) u_issue.take |-> !take_seen_reg);

  a_grant_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) (taken & ~group) == '0);

  a_grant_most_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (taken & ~richest) == '0);

  a_grant_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) (expect_request != '0) |-> u_issue.take);

  a_grant_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) taken == expect_grant);

  // Corners reached, printed at the end with +DMAR_STATS
  longint corner_top        [NUM_PORTS];
  longint corner_bottom     [NUM_PORTS];
  longint corner_clamped    [NUM_PORTS];
  longint corner_tie_takes;
  longint corner_held_takes;
  longint corner_masked;
  int     corner_spread;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (corner_top[p]) begin
        corner_top[p]     <= 0;
        corner_bottom[p]  <= 0;
        corner_clamped[p] <= 0;
      end
      corner_tie_takes  <= 0;
      corner_held_takes <= 0;
      corner_masked     <= 0;
      corner_spread     <= 0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (model_all[p] == CREDIT_MAX) corner_top[p] <= corner_top[p] + 1;
        if (model_all[p] == CREDIT_MIN) corner_bottom[p] <= corner_bottom[p] + 1;
        if (clamped_all[p]) corner_clamped[p] <= corner_clamped[p] + 1;
      end
      if (u_issue.take && ($countones(expect_request) > 1))
        corner_tie_takes <= corner_tie_takes + 1;
      if (u_issue.take && ((u_issue.grant & held_seen_reg) != '0))
        corner_held_takes <= corner_held_takes + 1;
      if (!take_seen_reg && (richest != '0) && ((richest & port_running) == '0))
        corner_masked <= corner_masked + 1;
      if (u_issue.take) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int q = 0; q < NUM_PORTS; q++) begin
            if (group[p] && group[q] && (credit_seen_reg[p] - credit_seen_reg[q] > corner_spread))
              corner_spread <= credit_seen_reg[p] - credit_seen_reg[q];
          end
        end
      end
    end
  end

  final begin
    if ($test$plusargs("DMAR_STATS")) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        $display("DMAR_SHARE port %0d at_max %0d at_min %0d pay_clamped %0d", p, corner_top[p],
                 corner_bottom[p], corner_clamped[p]);
      end
      $display("DMAR_SHARE tie_takes %0d held_takes %0d leader_not_running %0d spread_max %0d",
               corner_tie_takes, corner_held_takes, corner_masked, corner_spread);
    end
  end

  // ==========================================================================
  // Reorder buffers
  // ==========================================================================
  // Banks gathered by index, master * 2 + bank
  localparam BANK_W = `TRV_ROB_BANK_LINE_W;

  logic [3:0]                         bank_wr;
  logic [3:0][           BANK_W-1:0] bank_wr_line;
  logic [3:0][         2*BANK_W-1:0] bank_wr_copy;
  logic [3:0]                         bank_avail;
  logic [3:0]                         bank_free;
  logic [3:0][           BANK_W-1:0] bank_free_line;
  logic [3:0][        NUM_PORTS-1:0] bank_req;
  logic [3:0][        NUM_PORTS-1:0] bank_grant;
  logic [3:0]                         bank_slot_free;
  logic [3:0][`TRV_AR_SLOT_W-1:0] bank_slot_index;
  logic [3:0][                  8:0] bank_listed;
  logic [3:0]                         bank_head_free;
  logic [1:0]                         beat_store;
  logic [1:0][                  3:0] beat_index;
  logic [1:0]                         alloc_valid;
  logic [1:0][`TRV_AR_SLOT_W-1:0] alloc_slot;

  assign bank_wr[0]         = u_rob0.g_bank[0].u_bank.wr_en;
  assign bank_wr_line[0]    = u_rob0.g_bank[0].u_bank.head_line;
  assign bank_wr_copy[0]    = u_rob0.g_bank[0].u_bank.head_copy;
  assign bank_avail[0]      = u_rob0.g_bank[0].u_bank.line_avail;
  assign bank_free[0]       = u_rob0.g_bank[0].u_bank.a_valid_reg;
  assign bank_free_line[0]  = u_rob0.g_bank[0].u_bank.table_line;
  assign bank_req[0]        = u_rob0.g_bank[0].u_bank.rd_req;
  assign bank_grant[0]      = u_rob0.g_bank[0].u_bank.rd_grant;
  assign bank_slot_free[0]  = u_rob0.g_bank[0].u_bank.free_slot_valid;
  assign bank_slot_index[0] = u_rob0.g_bank[0].u_bank.free_slot_index;
  assign bank_listed[0]     = 9'($countones(u_rob0.g_bank[0].u_bank.u_freelist.free_reg));
  assign bank_head_free[0]  = !u_rob0.g_bank[0].u_bank.line_avail ||
      u_rob0.g_bank[0].u_bank.u_freelist.free_reg[u_rob0.g_bank[0].u_bank.head_line];

  assign bank_wr[1]         = u_rob0.g_bank[1].u_bank.wr_en;
  assign bank_wr_line[1]    = u_rob0.g_bank[1].u_bank.head_line;
  assign bank_wr_copy[1]    = u_rob0.g_bank[1].u_bank.head_copy;
  assign bank_avail[1]      = u_rob0.g_bank[1].u_bank.line_avail;
  assign bank_free[1]       = u_rob0.g_bank[1].u_bank.a_valid_reg;
  assign bank_free_line[1]  = u_rob0.g_bank[1].u_bank.table_line;
  assign bank_req[1]        = u_rob0.g_bank[1].u_bank.rd_req;
  assign bank_grant[1]      = u_rob0.g_bank[1].u_bank.rd_grant;
  assign bank_slot_free[1]  = u_rob0.g_bank[1].u_bank.free_slot_valid;
  assign bank_slot_index[1] = u_rob0.g_bank[1].u_bank.free_slot_index;
  assign bank_listed[1]     = 9'($countones(u_rob0.g_bank[1].u_bank.u_freelist.free_reg));
  assign bank_head_free[1]  = !u_rob0.g_bank[1].u_bank.line_avail ||
      u_rob0.g_bank[1].u_bank.u_freelist.free_reg[u_rob0.g_bank[1].u_bank.head_line];

  assign bank_wr[2]         = u_rob1.g_bank[0].u_bank.wr_en;
  assign bank_wr_line[2]    = u_rob1.g_bank[0].u_bank.head_line;
  assign bank_wr_copy[2]    = u_rob1.g_bank[0].u_bank.head_copy;
  assign bank_avail[2]      = u_rob1.g_bank[0].u_bank.line_avail;
  assign bank_free[2]       = u_rob1.g_bank[0].u_bank.a_valid_reg;
  assign bank_free_line[2]  = u_rob1.g_bank[0].u_bank.table_line;
  assign bank_req[2]        = u_rob1.g_bank[0].u_bank.rd_req;
  assign bank_grant[2]      = u_rob1.g_bank[0].u_bank.rd_grant;
  assign bank_slot_free[2]  = u_rob1.g_bank[0].u_bank.free_slot_valid;
  assign bank_slot_index[2] = u_rob1.g_bank[0].u_bank.free_slot_index;
  assign bank_listed[2]     = 9'($countones(u_rob1.g_bank[0].u_bank.u_freelist.free_reg));
  assign bank_head_free[2]  = !u_rob1.g_bank[0].u_bank.line_avail ||
      u_rob1.g_bank[0].u_bank.u_freelist.free_reg[u_rob1.g_bank[0].u_bank.head_line];

  assign bank_wr[3]         = u_rob1.g_bank[1].u_bank.wr_en;
  assign bank_wr_line[3]    = u_rob1.g_bank[1].u_bank.head_line;
  assign bank_wr_copy[3]    = u_rob1.g_bank[1].u_bank.head_copy;
  assign bank_avail[3]      = u_rob1.g_bank[1].u_bank.line_avail;
  assign bank_free[3]       = u_rob1.g_bank[1].u_bank.a_valid_reg;
  assign bank_free_line[3]  = u_rob1.g_bank[1].u_bank.table_line;
  assign bank_req[3]        = u_rob1.g_bank[1].u_bank.rd_req;
  assign bank_grant[3]      = u_rob1.g_bank[1].u_bank.rd_grant;
  assign bank_slot_free[3]  = u_rob1.g_bank[1].u_bank.free_slot_valid;
  assign bank_slot_index[3] = u_rob1.g_bank[1].u_bank.free_slot_index;
  assign bank_listed[3]     = 9'($countones(u_rob1.g_bank[1].u_bank.u_freelist.free_reg));
  assign bank_head_free[3]  = !u_rob1.g_bank[1].u_bank.line_avail ||
      u_rob1.g_bank[1].u_bank.u_freelist.free_reg[u_rob1.g_bank[1].u_bank.head_line];

  assign beat_store  = {u_rob1.beat_store, u_rob0.beat_store};
  assign beat_index  = {u_rob1.beat_index, u_rob0.beat_index};
  assign alloc_valid = {u_rob1.alloc_valid, u_rob0.alloc_valid};
  assign alloc_slot  = {u_rob1.alloc_slot, u_rob0.alloc_slot};

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      // A bank read port serves at most one walker a cycle, one that asked
      a_bank_one_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0(bank_grant[bank]) && ((bank_grant[bank] & ~bank_req[bank]) == '0) &&
          ((bank_req[bank] == '0) || (bank_grant[bank] != '0)));

      a_bank_write_ready :
      assert property (@(posedge clk) disable iff (!rst_n) bank_wr[bank] |-> bank_avail[bank]);

      // Both address copies of the buffer rows follow the head line
      a_bank_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          (bank_wr_copy[bank][0+:BANK_W] == bank_wr_line[bank]) &&
          (bank_wr_copy[bank][BANK_W+:BANK_W] == bank_wr_line[bank]));

      // The head offered for the next beat is a free line
      a_bank_head_free :
      assert property (@(posedge clk) disable iff (!rst_n) bank_head_free[bank]);
    end
  endgenerate

  genvar rob;
  generate
    for (rob = 0; rob < 2; rob = rob + 1) begin : g_rob
      logic [1:0][`TRV_ROB_BANK_LINES-1:0] held_reg;
      logic [9:0] held_count;

      // Lines holding data, set when a beat is written and cleared when the
      // line returns to its bank's free list
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held_reg <= '0;
        end else begin
          for (int b = 0; b < 2; b++) begin
            if (bank_free[rob*2+b]) held_reg[b][bank_free_line[rob*2+b]] <= 1'b0;
            if (bank_wr[rob*2+b]) held_reg[b][bank_wr_line[rob*2+b]] <= 1'b1;
          end
        end
      end

      assign held_count = 10'($countones(held_reg));

      // No line is handed out twice or returned when it holds nothing
      a_line_not_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!bank_wr[rob*2] || !held_reg[0][bank_wr_line[rob*2]]) &&
          (!bank_wr[rob*2+1] || !held_reg[1][bank_wr_line[rob*2+1]]));

      a_line_free_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!bank_free[rob*2] || held_reg[0][bank_free_line[rob*2]]) &&
          (!bank_free[rob*2+1] || held_reg[1][bank_free_line[rob*2+1]]));

      // No line is lost: every line is either listed free or holds data, and
      // lines holding data are among those reserved at issue
      a_lines_accounted :
      assert property (@(posedge clk) disable iff (!rst_n)
          (10'(bank_listed[rob*2]) + 10'(bank_listed[rob*2+1]) + held_count) ==
          10'(`TRV_ROB_LINES));

      a_lines_reserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_count <= 10'(`TRV_ROB_LINES) - u_issue.free_lines_reg[rob]);

      a_one_bank_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(bank_wr[rob*2] && bank_wr[rob*2+1]) &&
          ((bank_wr[rob*2] || bank_wr[rob*2+1]) == beat_store[rob]));

      a_alloc_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          alloc_valid[rob] |-> !slot_busy[rob][alloc_slot[rob]]);

      // A slot is returned once, by one bank, and only while busy
      a_slot_free_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!bank_slot_free[rob*2] || slot_busy[rob][bank_slot_index[rob*2]]) &&
          (!bank_slot_free[rob*2+1] || slot_busy[rob][bank_slot_index[rob*2+1]]) &&
          !(bank_slot_free[rob*2] && bank_slot_free[rob*2+1] &&
            (bank_slot_index[rob*2] == bank_slot_index[rob*2+1])));

      a_beat_in_burst :
      assert property (@(posedge clk) disable iff (!rst_n)
          beat_store[rob] |-> (beat_index[rob] < 4'd9));
    end
  endgenerate

  // ==========================================================================
  // Read rate counters
  // ==========================================================================
  // Printed with +DMAR_STATS once a port has been idle for 100 cycles, so a
  // failing test still shows them. The counts cover the busy stretch of each
  // port, restarting after 1000 idle cycles.
  bit stats_on;
  initial stats_on = $test$plusargs("DMAR_STATS");

  genvar stat_port;
  generate
    for (stat_port = 0; stat_port < NUM_PORTS; stat_port = stat_port + 1) begin : g_stats
      longint busy;
      longint slots_sum;
      longint lines_sum;
      longint parked_sum;
      longint at_slot_cap;
      longint at_line_cap;
      longint at_park_cap;
      longint engine_wait;
      longint issue_wait;
      longint rob_wait;
      longint launch_wait;
      longint format_idle;
      longint format_line_wait;
      longint txc_stall;
      longint reordered;
      longint txc_beats;
      longint np_wait;
      longint pool_slot;
      longint pool_line;
      longint queue_full;
      int master;
      int chunks;
      int lines;
      int quiet;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          quiet <= 1000;
        end else if (idle[stat_port]) begin
          if (quiet < 1000) quiet <= quiet + 1;
        end else begin
          quiet <= 0;
        end
        if (!idle[stat_port] && quiet >= 1000) begin
          busy <= 0;
          slots_sum <= 0;
          lines_sum <= 0;
          parked_sum <= 0;
          at_slot_cap <= 0;
          at_line_cap <= 0;
          at_park_cap <= 0;
          engine_wait <= 0;
          issue_wait <= 0;
          rob_wait <= 0;
          launch_wait <= 0;
          format_idle <= 0;
          format_line_wait <= 0;
          txc_stall <= 0;
          reordered <= 0;
          txc_beats <= 0;
          np_wait <= 0;
          pool_slot <= 0;
          pool_line <= 0;
          queue_full <= 0;
        end else if (rst_n && stats_on && !idle[stat_port]) begin
          master = int'(u_issue.hold_page_reg[stat_port][0]);
          chunks = int'(u_issue.hold_chunks_reg[stat_port]);
          lines  = int'(u_issue.hold_lines_reg[stat_port]);
          busy <= busy + 1;
          slots_sum <= slots_sum + longint'(u_issue.port_slots_reg[stat_port*2]) +
              longint'(u_issue.port_slots_reg[stat_port*2+1]);
          lines_sum <= lines_sum + longint'(u_issue.port_lines_reg[stat_port*2]) +
              longint'(u_issue.port_lines_reg[stat_port*2+1]);
          parked_sum <= parked_sum + longint'(u_issue.parked_reg[stat_port]);
          if (u_issue.hold_ready_reg[stat_port]) begin
            if ((int'(u_issue.total_slots_reg[stat_port]) + chunks > `TRV_AR_PORT_TOTAL) ||
                (!u_issue.g_hold[stat_port].one_master &&
                 (int'(u_issue.port_slots_reg[stat_port*2+master]) + chunks > `TRV_AR_PORT_SLOTS)))
              at_slot_cap <= at_slot_cap + 1;
            if ((int'(u_issue.total_lines_reg[stat_port]) + lines > `TRV_ROB_PORT_TOTAL) ||
                (!u_issue.g_hold[stat_port].one_master &&
                 (int'(u_issue.port_lines_reg[stat_port*2+master]) + lines > `TRV_ROB_PORT_LINES)))
              at_line_cap <= at_line_cap + 1;
            if (u_issue.backed_up[stat_port] &&
                (u_issue.parked_reg[stat_port] >= 9'(u_issue.PARK_LIMIT)))
              at_park_cap <= at_park_cap + 1;
            if (!u_issue.engine_free) engine_wait <= engine_wait + 1;
            if (int'(u_issue.free_slots_reg[master]) < chunks) pool_slot <= pool_slot + 1;
            if (int'(u_issue.free_lines_reg[master]) < lines) pool_line <= pool_line + 1;
            if (int'(u_issue.port_entries_reg[stat_port]) + chunks > `TRV_CPL_ENTRIES)
              queue_full <= queue_full + 1;
          end
          if (u_issue.eligible_reg[stat_port] && !(u_issue.take && u_issue.grant[stat_port]))
            issue_wait <= issue_wait + 1;
          if ((g_cpl[stat_port].u_cpl.rd_req & ~g_cpl[stat_port].u_cpl.rd_grant) != 4'd0)
            rob_wait <= rob_wait + 1;
          if (g_cpl[stat_port].u_cpl.state_reg == g_cpl[stat_port].u_cpl.ST_LAUNCH && !g_cpl[stat_port].u_cpl.launch_data &&
              !g_cpl[stat_port].u_cpl.launch_error && !g_cpl[stat_port].u_cpl.launch_discard)
            launch_wait <= launch_wait + 1;
          if (!g_cpl[stat_port].u_cpl.u_fmt.hdr_valid) format_idle <= format_idle + 1;
          if (g_cpl[stat_port].u_cpl.u_fmt.hdr_valid && !g_cpl[stat_port].u_cpl.u_fmt.lines_ready)
            format_line_wait <= format_line_wait + 1;
          if (txc_valid[stat_port] && !txc_ready[stat_port]) txc_stall <= txc_stall + 1;
          if (g_port[stat_port].taking &&
              (g_cpl[stat_port].u_cpl.pick != g_cpl[stat_port].u_cpl.head_index))
            reordered <= reordered + 1;
          if (txc_valid[stat_port] && txc_ready[stat_port]) txc_beats <= txc_beats + 1;
          if (np_valid[stat_port] && !np_ready[stat_port]) np_wait <= np_wait + 1;
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n && stats_on && idle[stat_port] && (quiet == 100) && (busy > 0)) begin
          $display("DMAR_STATS port %0d busy %0d beats %0d slots %0.1f lines %0.1f parked %0.1f",
                   stat_port, busy, txc_beats, real'(slots_sum) / real'(busy),
                   real'(lines_sum) / real'(busy), real'(parked_sum) / real'(busy));
          $display(
              "DMAR_STATS port %0d cap_slot %0d cap_line %0d cap_park %0d pool_slot %0d pool_line %0d queue_full %0d engine %0d issue_wait %0d np_wait %0d",
              stat_port, at_slot_cap, at_line_cap, at_park_cap, pool_slot, pool_line, queue_full,
              engine_wait, issue_wait, np_wait);
          $display(
              "DMAR_STATS port %0d rob_wait %0d launch_wait %0d format_idle %0d format_line_wait %0d txc_stall %0d reordered %0d",
              stat_port, rob_wait, launch_wait, format_idle, format_line_wait, txc_stall, reordered);
        end
      end
    end
  endgenerate

  // Per master: R beats, slots and lines in use, cycles with no free slot,
  // restarting after 1000 cycles with every port idle
  int all_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_quiet <= 1000;
    end else if (idle == '1) begin
      if (all_quiet < 1000) all_quiet <= all_quiet + 1;
    end else begin
      all_quiet <= 0;
    end
  end

  genvar stat_master;
  generate
    for (stat_master = 0; stat_master < 2; stat_master = stat_master + 1) begin : g_master_stats
      longint cycles;
      longint r_beats;
      longint slots_sum;
      longint lines_sum;
      longint slots_empty;
      longint ar_cycle[SLOTS];
      bit first_seen[SLOTS];
      longint to_first_sum;
      longint to_last_sum;
      longint to_free_sum;
      longint freed;
      longint rob_reads;
      longint rob_crowded;
      logic free_valid;
      logic [`TRV_AR_SLOT_W-1:0] free_slot;
      logic [NUM_PORTS-1:0] rob_request;

      // Slot hold from AR to first R beat, last R beat and slot return
      // Slot returns are counted from bank 0, and from bank 1 when bank 0
      // returns none in the same cycle
      assign free_valid = bank_slot_free[stat_master*2] || bank_slot_free[stat_master*2+1];
      assign free_slot = bank_slot_free[stat_master*2] ? bank_slot_index[stat_master*2] :
          bank_slot_index[stat_master*2+1];
      assign rob_request = bank_req[stat_master*2] | bank_req[stat_master*2+1];

      always_ff @(posedge clk) begin
        if (ar_valid[stat_master] && ar_ready[stat_master]) begin
          ar_cycle[ar_id[stat_master][`TRV_AR_SLOT_W-1:0]]   <= cycles;
          first_seen[ar_id[stat_master][`TRV_AR_SLOT_W-1:0]] <= 1'b0;
        end
        if (r_valid[stat_master] && r_ready[stat_master]) begin
          if (!first_seen[r_id[stat_master][`TRV_AR_SLOT_W-1:0]]) begin
            first_seen[r_id[stat_master][`TRV_AR_SLOT_W-1:0]] <= 1'b1;
            to_first_sum <= to_first_sum + cycles - ar_cycle[r_id[stat_master][`TRV_AR_SLOT_W-1:0]];
          end
          if (r_last[stat_master]) begin
            to_last_sum <= to_last_sum + cycles - ar_cycle[r_id[stat_master][`TRV_AR_SLOT_W-1:0]];
          end
        end
        if ((idle != '1) && (all_quiet >= 1000)) begin
          to_first_sum <= 0;
          to_last_sum <= 0;
          to_free_sum <= 0;
          freed <= 0;
          rob_reads <= 0;
          rob_crowded <= 0;
        end else if (stats_on) begin
          if (free_valid) begin
            to_free_sum <= to_free_sum + cycles - ar_cycle[free_slot];
            freed <= freed + 1;
          end
          if (rob_request != '0) rob_reads <= rob_reads + 1;
          if ($countones(rob_request) >= 3) rob_crowded <= rob_crowded + 1;
        end
      end

      always_ff @(posedge clk) begin
        if ((idle != '1) && (all_quiet >= 1000)) begin
          cycles <= 0;
          r_beats <= 0;
          slots_sum <= 0;
          lines_sum <= 0;
          slots_empty <= 0;
        end else if (rst_n && stats_on && (idle != '1)) begin
          cycles <= cycles + 1;
          if (r_valid[stat_master] && r_ready[stat_master]) r_beats <= r_beats + 1;
          slots_sum <= slots_sum + longint'(SLOTS - int'(u_issue.free_slots_reg[stat_master]));
          lines_sum <= lines_sum +
              longint'(`TRV_ROB_LINES - int'(u_issue.free_lines_reg[stat_master]));
          if (u_issue.free_slots_reg[stat_master] == '0) slots_empty <= slots_empty + 1;
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n && stats_on && (idle == '1) && (all_quiet == 100) && (cycles > 0)) begin
          $display(
              "DMAR_STATS master %0d cycles %0d r_busy %0.1f slots %0.1f lines %0.1f no_slot %0d",
              stat_master, cycles, 100.0 * real'(r_beats) / real'(cycles),
              real'(slots_sum) / real'(cycles), real'(lines_sum) / real'(cycles), slots_empty);
          if (freed > 0)
            $display(
                "DMAR_STATS master %0d reads %0d ar_to_first %0.1f ar_to_last %0.1f ar_to_free %0.1f rob_reads %0d rob_crowded %0d",
                stat_master,
                freed,
                real'(to_first_sum) / real'(freed),
                real'(to_last_sum) / real'(freed),
                real'(to_free_sum) / real'(freed),
                rob_reads,
                rob_crowded
            );
        end
      end
    end
  endgenerate

endmodule

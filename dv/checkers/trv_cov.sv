// ============================================================================
// trv_cov.sv : test plan cover points of the block
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

// Hits are read from the coverage data file, never from get_coverage().
// Points inside units are reached by hierarchical name from trv_top.
/* verilator lint_off UNUSEDSIGNAL */
module trv_cov #(
    parameter NUM_PORTS = 4
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [     NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire [                NUM_PORTS-1:0] commit,
    input wire [                NUM_PORTS-1:0] port_running,
    input wire [NUM_PORTS*`TRV_CTN_STATE_W-1:0] ctn_state,
    input wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_cause,
    input wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_trig_seen,
    input wire [                NUM_PORTS-1:0] ctn_contain_event,
    input wire [                NUM_PORTS-1:0] txc_valid,
    input wire [                NUM_PORTS-1:0] txc_ready,
    input wire [                NUM_PORTS-1:0] txc_sop,
    input wire [              NUM_PORTS*3-1:0] tx_head_valid
);

  localparam TAGS = 1 << `TRV_TAG_IDX_W;

  // ==========================================================================
  // Block-wide points
  // ==========================================================================
  wire read_class_no_room;
  wire rob_both_banks;

  // A read that must park stays in the decoder because its class has no room
  assign read_class_no_room = u_obreq.u_rdissue.park_push && !u_obreq.u_rdissue.park_ready;

  // Both banks of one master hand a line to the walkers in the same cycle
  assign rob_both_banks = (&u_dmar.u_rob0.out_valid) || (&u_dmar.u_rob1.out_valid);

  c_read_class_no_room :
  cover property (@(posedge clk) rst_n && read_class_no_room);

  c_rob_both_banks :
  cover property (@(posedge clk) rst_n && rob_both_banks);

  // Read share of the masters
  wire [2*NUM_PORTS-1:0] share_above;
  wire [  NUM_PORTS-1:0] share_slow_full;

  genvar share_port;
  generate
    for (share_port = 0; share_port < NUM_PORTS; share_port = share_port + 1) begin : g_share
      assign share_above[share_port*2] =
          (u_dmar.u_issue.port_slots_reg[share_port*2] > `TRV_AR_PORT_SLOTS);
      assign share_above[share_port*2+1] =
          (u_dmar.u_issue.port_slots_reg[share_port*2+1] > `TRV_AR_PORT_SLOTS);
      assign share_slow_full[share_port] = u_dmar.u_issue.hold_ready_reg[share_port] &&
          u_dmar.u_issue.link_slow_reg[share_port] &&
          !u_dmar.u_issue.g_hold[share_port].share_room;
    end
  endgenerate

  c_share_above :
  cover property (@(posedge clk) rst_n && (share_above != '0));

  c_share_slow_full :
  cover property (@(posedge clk) rst_n && (share_slow_full != '0));

  // A write that has to wait finds no room in its wait class
  wire write_class_full;

  assign write_class_full = u_obreq.u_wr.idle && !u_obreq.u_wr.side_claim &&
      u_obreq.u_wr.cmd_valid &&
      ((u_obreq.u_wr.wait_mask & u_obreq.u_wr.class_room) == '0) &&
      (u_obreq.u_wr.park || (u_obreq.u_wr.defer && !u_obreq.u_wr.run_merge));

  c_write_class_full :
  cover property (@(posedge clk) rst_n && write_class_full);

  // ==========================================================================
  // Per-port points
  // ==========================================================================
  genvar port;
  genvar tag;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [       `TRV_CFG_W-1:0] cfg;
      wire [`TRV_CTN_STATE_W-1:0] state;
      wire [      `TRV_TRIG_W-1:0] cause;
      wire [      `TRV_TRIG_W-1:0] trig_seen;
      reg  [`TRV_CTN_STATE_W-1:0] state_seen_reg;
      wire [                2:0] mps;
      wire                       rcb;
      wire                       cpl_start;

      assign cfg       = cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W];
      assign state     = ctn_state[port*`TRV_CTN_STATE_W+:`TRV_CTN_STATE_W];
      assign cause     = ctn_cause[port*`TRV_TRIG_W+:`TRV_TRIG_W];
      assign trig_seen = ctn_trig_seen[port*`TRV_TRIG_W+:`TRV_TRIG_W];
      assign mps       = cfg[`TRV_CFG_MPS];
      assign rcb       = cfg[`TRV_CFG_RCB];
      assign cpl_start = txc_valid[port] && txc_ready[port] && txc_sop[port];

      // trig_seen is one cycle behind its trigger, so the state is too
      always @(posedge clk) begin
        state_seen_reg <= state;
      end

      // Trigger kind in each containment state
      covergroup cg_trigger @(posedge clk);
        cp_linkdown: coverpoint state_seen_reg iff (rst_n && trig_seen[`TRV_TRIG_LINKDOWN]) {
          bins contained = {`TRV_CTN_CONTAINED}; bins running = {`TRV_CTN_RUNNING};
          bins containing = {`TRV_CTN_CONTAINING};
        }
        cp_fatal: coverpoint state_seen_reg iff (rst_n && trig_seen[`TRV_TRIG_FATAL]) {
          bins contained = {`TRV_CTN_CONTAINED}; bins running = {`TRV_CTN_RUNNING};
          bins containing = {`TRV_CTN_CONTAINING};
        }
        cp_nonfatal: coverpoint state_seen_reg iff (rst_n && trig_seen[`TRV_TRIG_NONFATAL]) {
          bins contained = {`TRV_CTN_CONTAINED}; bins running = {`TRV_CTN_RUNNING};
          bins containing = {`TRV_CTN_CONTAINING};
        }
        cp_timeout: coverpoint state_seen_reg iff (rst_n && trig_seen[`TRV_TRIG_CTO]) {
          bins contained = {`TRV_CTN_CONTAINED}; bins running = {`TRV_CTN_RUNNING};
          bins containing = {`TRV_CTN_CONTAINING};
        }
        cp_malformed: coverpoint state_seen_reg iff (rst_n && trig_seen[`TRV_TRIG_MALFORMED]) {
          bins contained = {`TRV_CTN_CONTAINED}; bins running = {`TRV_CTN_RUNNING};
          bins containing = {`TRV_CTN_CONTAINING};
        }
        cp_txstall: coverpoint state_seen_reg iff (rst_n && trig_seen[`TRV_TRIG_TXSTALL]) {
          bins contained = {`TRV_CTN_CONTAINED}; bins running = {`TRV_CTN_RUNNING};
          bins containing = {`TRV_CTN_CONTAINING};
        }
      endgroup

      // Payload size and completion boundary of each completion sent
      covergroup cg_completion @(posedge clk);
        cp_mps: coverpoint mps iff (rst_n && cpl_start) {
          bins mps_128 = {3'd0}; bins mps_256 = {3'd1}; bins mps_512 = {3'd2};
        }
        cp_rcb: coverpoint rcb iff (rst_n && cpl_start) {bins rcb_64 = {1'b0}; bins rcb_128 = {1'b1};}
        x_mps_rcb: cross cp_mps, cp_rcb;
      endgroup

      cg_trigger    trigger_cover = new();
      cg_completion completion_cover = new();

      // ----------------------------------------------------------------------
      // Tag table
      // ----------------------------------------------------------------------
      wire [TAGS-1:0] tag_open;
      wire [TAGS-1:0] tag_partial;
      wire            answer_error;
      wire            answer_ones;
      wire            timeout_meets_completion;
      wire            poison_among_several;

      for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag
        assign tag_open[tag] = u_obreq.g_port[port].u_tags.alloc_reg[tag] &&
            !u_obreq.g_port[port].u_tags.answered_reg[tag];
        assign tag_partial[tag] = tag_open[tag] &&
            ((u_obreq.g_port[port].u_tags.queued_reg[tag] != 4'd0) ||
             (u_obreq.g_port[port].u_tags.nlines_reg[tag] != 7'd0));
      end

      // Read answers with an error, configuration reads left out
      assign answer_error = u_obreq.g_port[port].u_tags.rq_valid &&
          u_obreq.g_port[port].u_tags.rq_pop &&
          !u_obreq.g_port[port].u_tags.config_reg[u_obreq.g_port[port].u_tags.rq_index] &&
          ((u_obreq.g_port[port].u_tags.rq_resp == `TRV_AXI_RESP_SLVERR) ||
           u_obreq.g_port[port].u_tags.rq_ones);
      assign answer_ones = u_obreq.g_port[port].u_tags.rq_ones;

      assign timeout_meets_completion = u_obreq.g_port[port].u_tags.expired_found_reg &&
          u_obreq.g_port[port].u_tags.expired_still &&
          !u_obreq.g_port[port].u_tags.flush &&
          u_obreq.g_port[port].u_tags.arrive_valid &&
          (u_obreq.g_port[port].u_tags.arrive_index == u_obreq.g_port[port].u_tags.expired_index);

      assign poison_among_several = u_obreq.g_port[port].u_tags.rel_fire &&
          u_obreq.g_port[port].u_tags.rel_live &&
          u_obreq.g_port[port].u_tags.rel_desc[`TRV_IBD_EP] &&
          (!u_obreq.g_port[port].u_tags.rel_last ||
           (u_obreq.g_port[port].u_tags.nlines_reg[u_obreq.g_port[port].u_tags.rel_index] != 7'd0));

      covergroup cg_error_mode @(posedge clk);
        cp_answer: coverpoint answer_ones iff (rst_n && answer_error) {
          bins slverr = {1'b0}; bins all_ones = {1'b1};
        }
      endgroup

      cg_error_mode error_mode_cover = new();

      c_every_tag_outstanding :
      cover property (@(posedge clk) rst_n && (&tag_open));

      c_linkdown_split_read :
      cover property (@(posedge clk) rst_n && ctn_contain_event[port] &&
                      cause[`TRV_TRIG_LINKDOWN] && (|tag_partial));

      c_timeout_meets_completion :
      cover property (@(posedge clk) rst_n && timeout_meets_completion);

      c_poison_among_several :
      cover property (@(posedge clk) rst_n && poison_among_several);

      // ----------------------------------------------------------------------
      // Ordering and commit
      // ----------------------------------------------------------------------
      wire zero_length_flush;

      assign zero_length_flush = u_ord.g_port[port].u_rx.enq && u_ord.g_port[port].u_rx.in_np &&
          (u_ord.g_port[port].u_rx.ibd[`TRV_IBD_KIND] == `TRV_NK_MRD) &&
          (u_ord.g_port[port].u_rx.ibd[`TRV_IBD_LEN] == 10'd1) &&
          (u_ord.g_port[port].u_rx.ibd[`TRV_IBD_FBE] == 4'd0) &&
          !u_ord.g_port[port].u_rx.enq_release_now;

      c_zero_length_flush :
      cover property (@(posedge clk) rst_n && zero_length_flush);

      c_epoch_ring_full :
      cover property (@(posedge clk) rst_n && u_ord.g_port[port].u_rx.u_epoch.full);

      c_commit_old_window :
      cover property (@(posedge clk) rst_n && commit[port] && port_running[port] &&
                      (|tx_head_valid[port*3+:3]));
    end
  endgenerate

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// ============================================================================
// trv_ctn_chk.sv : containment state machine assertions
// ============================================================================

`include "trv_defs.vh"

// The checker takes every port of its unit through .*, so some go unused.
/* verilator lint_off UNUSEDSIGNAL */
module trv_ctn_chk (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          link_up,
    input wire                          link_enable,
    input wire                          commit,
    input wire [`TRV_TRIG_LINKDOWN-1:0] trig_en,
    input wire                          trig_fatal,
    input wire                          trig_nonfatal,
    input wire                          trig_cto,
    input wire                          trig_malformed,
    input wire                          trig_txstall,
    input wire                          owed_idle,
    input wire [  `TRV_CTN_STATE_W-1:0] state,
    input wire                          running,
    input wire                          tx_stop,
    input wire                          rx_discard,
    input wire                          flush,
    input wire                          link_disable,
    input wire [       `TRV_TRIG_W-1:0] trig_seen,
    input wire [       `TRV_TRIG_W-1:0] cause,
    input wire                          contain_event
);

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Triggers that come from a flop and stop the port before its state changes
  localparam [`TRV_TRIG_LINKDOWN-1:0] FAST_TRIGGERS = 5'b11011;

  wire [`TRV_TRIG_LINKDOWN-1:0] trig_inputs;
  wire                          is_contained;
  wire                          is_running;
  wire                          is_containing;
  wire                          fast_trigger;

  assign trig_inputs   = {trig_txstall, trig_malformed, trig_cto, trig_nonfatal, trig_fatal};
  assign fast_trigger  = |(trig_inputs & trig_en & FAST_TRIGGERS);
  assign is_contained  = (state == `TRV_CTN_CONTAINED);
  assign is_running    = (state == `TRV_CTN_RUNNING);
  assign is_containing = (state == `TRV_CTN_CONTAINING);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> is_contained && link_disable && tx_stop && !running
                   && !flush && !contain_event && cause == 0);

  // ==========================================================================
  // Encoding and output consistency
  // ==========================================================================
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) is_contained || is_running || is_containing);

  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) running == is_running);

  a_tx_stop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_stop == (!is_running || fast_trigger));

  a_tx_stop_before_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   is_running && fast_trigger |-> tx_stop ##1 is_containing);

  a_rx_discard :
  assert property (@(posedge clk) disable iff (!rst_n) rx_discard == !is_running);

  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush == is_containing);

  a_link_disable_containing :
  assert property (@(posedge clk) disable iff (!rst_n) is_containing |-> link_disable);

  // A TLP cut when the receive stream stops belongs to a link going down
  a_discard_starts_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && rx_discard && !$past(
      rx_discard
  ) |-> link_disable);

  a_link_disable_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !link_enable |=> link_disable);

  a_cause_while_containing :
  assert property (@(posedge clk) disable iff (!rst_n) is_containing |-> cause != 0);

  // ==========================================================================
  // Transitions
  // ==========================================================================
  a_trigger_stops_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   is_running && ((|(trig_inputs & trig_en)) || !link_up)
                   |=> is_containing && tx_stop && contain_event);

  a_disabled_trigger_no_stop :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && is_running && !(|(trig_inputs & trig_en)) && !($past(
      link_up
  ) && !link_up) |-> !tx_stop ##1 is_running);

  a_contain_event_entry :
  assert property (@(posedge clk) disable iff (!rst_n) contain_event |-> is_containing && $past(
      is_running
  ));

  a_release_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n) is_contained ##1 is_running |-> $past(
      commit && link_up
  ));

  a_commit_releases :
  assert property (@(posedge clk) disable iff (!rst_n)
                   is_contained && commit && link_up |=> is_running && cause == 0);

  a_drain_needs_idle :
  assert property (@(posedge clk) disable iff (!rst_n) is_containing ##1 is_contained |-> $past(
      owed_idle
  ) && $past(
      is_containing, 2
  ));

  // CONTAINED only once link_up has been low for a cycle (Interface
  // Specification, section 11)
  a_contained_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) is_containing ##1 is_contained |-> !$past(
      link_up, 2
  ));

  a_no_skip_running :
  assert property (@(posedge clk) disable iff (!rst_n) is_contained |=> !is_containing);

  a_no_skip_contained :
  assert property (@(posedge clk) disable iff (!rst_n) is_running |=> !is_contained);

  a_cause_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !(is_running && $past(
      is_contained
  )) && !contain_event |-> $stable(
      cause
  ));

  // ==========================================================================
  // Trigger report
  // ==========================================================================
  a_trig_seen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> trig_seen[`TRV_TRIG_LINKDOWN-1:0] == $past(
      trig_inputs
  ));

  a_trig_seen_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && trig_seen[`TRV_TRIG_LINKDOWN] |-> !$past(
      link_up
  ) && $past(
      link_up, 2
  ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

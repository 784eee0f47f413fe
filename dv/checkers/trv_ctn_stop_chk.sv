// ============================================================================
// trv_ctn_stop_chk.sv : containment stop timing at the pins
// ============================================================================

`include "trv_defs.vh"

// The checker takes every port of its unit through .*, so some go unused.
/* verilator lint_off UNUSEDSIGNAL */
module trv_ctn_stop_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                 NUM_PORTS-1:0] s_rx_valid,
    input wire [                 NUM_PORTS-1:0] s_rx_ready,
    input wire [                 NUM_PORTS-1:0] s_rx_eop,
    input wire [                 NUM_PORTS-1:0] m_tx_valid,
    input wire [                 NUM_PORTS-1:0] m_tx_ready,
    input wire [                 NUM_PORTS-1:0] m_tx_eop,
    input wire [                 NUM_PORTS-1:0] m_tx_nullify,
    input wire [                 NUM_PORTS-1:0] link_up,
    input wire [      NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire [NUM_PORTS*`TRV_CTN_STATE_W-1:0] ctn_state,
    input wire [                 NUM_PORTS-1:0] trig_fatal,
    input wire [                 NUM_PORTS-1:0] trig_nonfatal,
    input wire [                 NUM_PORTS-1:0] trig_malformed,
    input wire [                 NUM_PORTS-1:0] trig_cto,
    input wire [                 NUM_PORTS-1:0] trig_txstall,
    input wire [                 NUM_PORTS-1:0] rx_discard
);

  // ==========================================================================
  // Cycle budget
  // ==========================================================================
  // verilog_format: off
  localparam [2:0] TX_LAST_BEAT = 3'd3;  // last cycle a live beat may be taken
  localparam [2:0] RX_DISCARD   = 3'd3;  // first cycle receive beats are dropped

  // Trigger latency from cycle 0 at the pins to the trv_ctn input
  localparam [2:0] LAG_RX       = 3'd2;
  localparam [2:0] LAG_STALL    = 3'd1;
  localparam [2:0] LAG_CTO      = 3'd1;
  localparam [2:0] LAG_NOW      = 3'd0;
  // verilog_format: on

  reg [NUM_PORTS-1:0] link_up_q;
  reg [NUM_PORTS-1:0] rx_eop_q1;
  reg [NUM_PORTS-1:0] rx_eop_q2;

  always @(posedge clk) begin
    link_up_q <= link_up;
    rx_eop_q1 <= s_rx_valid & s_rx_ready & s_rx_eop;
    rx_eop_q2 <= rx_eop_q1;
  end

  // ==========================================================================
  // Per port
  // ==========================================================================
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [        `TRV_CFG_W-1:0] port_cfg;
      wire [`TRV_TRIG_LINKDOWN-1:0] trig_en;
      wire                          running;
      wire                          from_rx;
      wire                          from_stall;
      wire                          from_cto;
      wire                          from_now;
      wire                          cause;
      reg  [                   2:0] lag;
      reg  [                   2:0] age_reg;
      reg                           tracking_reg;
      reg                           cause_reg;
      wire                          tx_armed;
      wire                          rx_armed;

      assign port_cfg = cfg_all[port*`TRV_CFG_W+:`TRV_CFG_W];
      assign trig_en = port_cfg[`TRV_CFG_TRIG_EN];
      assign running = (ctn_state[port*`TRV_CTN_STATE_W+:`TRV_CTN_STATE_W] == `TRV_CTN_RUNNING);

      // Enabled triggers reaching a running port, by their lag
      assign from_rx = running && ((trig_fatal[port] && trig_en[`TRV_TRIG_FATAL])
          || (trig_nonfatal[port] && trig_en[`TRV_TRIG_NONFATAL])
          || (trig_malformed[port] && trig_en[`TRV_TRIG_MALFORMED]));
      assign from_stall = running && trig_txstall[port] && trig_en[`TRV_TRIG_TXSTALL];
      assign from_cto = running && trig_cto[port] && trig_en[`TRV_TRIG_CTO];
      assign from_now = running && link_up_q[port] && !link_up[port];
      assign cause = from_rx || from_stall || from_cto || from_now;

      // The earliest cycle 0 wins when causes meet
      always @(*) begin
        if (from_rx) begin
          lag = LAG_RX;
        end else if (from_stall) begin
          lag = LAG_STALL;
        end else if (from_cto) begin
          lag = LAG_CTO;
        end else begin
          lag = LAG_NOW;
        end
      end

      // Cycles since cycle 0, held until the port runs again
      always @(posedge clk) begin
        if (!rst_n) begin
          tracking_reg <= 1'b0;
          age_reg      <= 3'd0;
        end else if (cause) begin
          tracking_reg <= 1'b1;
          age_reg      <= lag + 3'd1;
        end else if (tracking_reg && running) begin
          tracking_reg <= 1'b0;
        end else if (tracking_reg && (age_reg != 3'd7)) begin
          age_reg <= age_reg + 3'd1;
        end
      end

      // Register the trigger here and check it with |->. Verilator 5.052
      // keeps one history flop for a |=> whose antecedent is declared in a
      // generate block, which checked every port against port 0's trigger.
      always @(posedge clk) begin
        if (!rst_n) begin
          cause_reg <= 1'b0;
        end else begin
          cause_reg <= cause;
        end
      end

      assign tx_armed = tracking_reg && !running && (age_reg > TX_LAST_BEAT);
      assign rx_armed = tracking_reg && !running && (age_reg >= RX_DISCARD);

      // ======================================================================
      // Assertions
      // ======================================================================
      // Receive triggers leave trv_tlrx exactly two cycles after their eop beat
      a_rx_trigger_lag :
      assert property (@(posedge clk) disable iff (!rst_n)
                       trig_fatal[port] || trig_nonfatal[port] || trig_malformed[port]
                       |-> rx_eop_q2[port]);

      a_stop_follows_trigger :
      assert property (@(posedge clk) disable iff (!rst_n) cause_reg |-> !running);

      a_tx_quiet_after_cycle_3 :
      assert property (@(posedge clk) disable iff (!rst_n)
                       tx_armed && m_tx_valid[port] && m_tx_ready[port]
                       |-> m_tx_nullify[port] && m_tx_eop[port]);

      a_rx_discard_from_cycle_3 :
      assert property (@(posedge clk) disable iff (!rst_n) rx_armed |-> rx_discard[port]);
    end
  endgenerate

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// ============================================================================
// trv_ctn.v : per-port containment state machine
// ============================================================================

`include "trv_defs.vh"

module trv_ctn (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          link_up,
    input wire                          link_enable,
    input wire                          commit,
    input wire [`TRV_TRIG_LINKDOWN-1:0] trig_en,

    // Triggers
    input wire trig_fatal,
    input wire trig_nonfatal,
    input wire trig_cto,
    input wire trig_malformed,
    input wire trig_txstall,

    // Everything owed is answered and the buffers are empty
    input wire owed_idle,

    // Control
    output wire [`TRV_CTN_STATE_W-1:0] state,
    output wire                        running,
    output wire                        tx_stop,
    output wire                        rx_discard,
    output wire                        flush,
    output wire                        link_disable,

    // Log
    output wire [`TRV_TRIG_W-1:0] trig_seen,
    output wire [`TRV_TRIG_W-1:0] cause,
    output wire                   contain_event
);

  // ==========================================================================
  // Fast triggers
  // ==========================================================================
  localparam [`TRV_TRIG_W-1:0] FAST_TRIGGERS = (1 << `TRV_TRIG_FATAL) | (1 << `TRV_TRIG_NONFATAL)
      | (1 << `TRV_TRIG_MALFORMED) | (1 << `TRV_TRIG_TXSTALL);

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg  [`TRV_CTN_STATE_W-1:0] state_reg;
  reg  [`TRV_CTN_STATE_W-1:0] state_next;
  reg                         link_up_reg;
  reg                         settled_reg;
  reg                         running_reg;
  reg                         tx_stop_reg;
  reg                         rx_discard_reg;
  reg                         flush_reg;
  reg                         link_disable_reg;
  reg  [     `TRV_TRIG_W-1:0] trig_seen_reg;
  reg  [     `TRV_TRIG_W-1:0] cause_reg;
  reg  [     `TRV_TRIG_W-1:0] cause_next;
  reg                         contain_event_reg;

  // ==========================================================================
  // Triggers
  // ==========================================================================
  wire                        link_down_edge;
  wire [     `TRV_TRIG_W-1:0] trig_raw;
  wire [     `TRV_TRIG_W-1:0] trig_enabled;
  wire                        stop_now;

  assign link_down_edge                = link_up_reg && !link_up;

  assign trig_raw[`TRV_TRIG_FATAL]     = trig_fatal;
  assign trig_raw[`TRV_TRIG_NONFATAL]  = trig_nonfatal;
  assign trig_raw[`TRV_TRIG_CTO]       = trig_cto;
  assign trig_raw[`TRV_TRIG_MALFORMED] = trig_malformed;
  assign trig_raw[`TRV_TRIG_TXSTALL]   = trig_txstall;
  assign trig_raw[`TRV_TRIG_LINKDOWN]  = link_down_edge;

  // Surprise link-down has no enable bit
  assign trig_enabled                  = trig_raw & {1'b1, trig_en};

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @(*) begin
    state_next = state_reg;
    cause_next = cause_reg;

    case (state_reg)
      `TRV_CTN_RUNNING: begin
        if (|trig_enabled) begin
          state_next = `TRV_CTN_CONTAINING;
          cause_next = trig_enabled;
        end
      end

      // The link must be down before CONTAINED, so that an enable set
      // again at once finds it down and brings it up with fresh credits
      `TRV_CTN_CONTAINING: begin
        if (settled_reg && owed_idle && !link_up_reg) begin
          state_next = `TRV_CTN_CONTAINED;
        end
      end

      default: begin
        if (commit && link_up) begin
          state_next = `TRV_CTN_RUNNING;
          cause_next = {`TRV_TRIG_W{1'b0}};
        end
      end
    endcase
  end

  // ==========================================================================
  // State and outputs
  // ==========================================================================
  // settled_reg masks owed_idle in the first CONTAINING cycle, because the
  // units have not yet seen flush and their idle may still be stale.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= `TRV_CTN_CONTAINED;
      link_up_reg       <= 1'b0;
      settled_reg       <= 1'b0;
      running_reg       <= 1'b0;
      tx_stop_reg       <= 1'b1;
      rx_discard_reg    <= 1'b1;
      flush_reg         <= 1'b0;
      link_disable_reg  <= 1'b1;
      trig_seen_reg     <= {`TRV_TRIG_W{1'b0}};
      cause_reg         <= {`TRV_TRIG_W{1'b0}};
      contain_event_reg <= 1'b0;
    end else begin
      state_reg         <= state_next;
      link_up_reg       <= link_up;
      settled_reg       <= (state_reg == `TRV_CTN_CONTAINING);
      running_reg       <= (state_next == `TRV_CTN_RUNNING);
      tx_stop_reg       <= (state_next != `TRV_CTN_RUNNING);
      rx_discard_reg    <= (state_next != `TRV_CTN_RUNNING);
      flush_reg         <= (state_next == `TRV_CTN_CONTAINING);
      link_disable_reg  <= !link_enable || (state_next == `TRV_CTN_CONTAINING);
      trig_seen_reg     <= trig_raw;
      cause_reg         <= cause_next;
      contain_event_reg <= (state_reg == `TRV_CTN_RUNNING) && (state_next == `TRV_CTN_CONTAINING);
    end
  end

  // Triggers that leave a flop stop the port in their own cycle, ahead of
  // the state register. The completion timer and link_up take the registered
  // path, which keeps the tag search and an input pin off the transmit path.
  assign stop_now      = (state_reg == `TRV_CTN_RUNNING) && (|(trig_enabled & FAST_TRIGGERS));

  assign state         = state_reg;
  assign running       = running_reg;
  assign tx_stop       = tx_stop_reg || stop_now;
  assign rx_discard    = rx_discard_reg;
  assign flush         = flush_reg;
  assign trig_seen     = trig_seen_reg;
  assign cause         = cause_reg;
  assign contain_event = contain_event_reg;
  assign link_disable  = link_disable_reg;

endmodule

// ============================================================================
// trv_ctn.v : per-port containment state machine
// ============================================================================

`include "trv_defs.vh"

module trv_ctn (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        link_up,
    input  wire                        link_enable,
    input  wire                        commit,
    input  wire [`TRV_TRIG_LINKDOWN-1:0] trig_en,

    // Triggers
    input  wire                        trig_fatal,
    input  wire                        trig_nonfatal,
    input  wire                        trig_cto,
    input  wire                        trig_malformed,
    input  wire                        trig_txstall,

    // Everything owed is answered and the buffers are empty
    input  wire                        owed_idle,

    // Control
    output wire [`TRV_CTN_STATE_W-1:0] state,
    output wire                        running,
    output wire                        tx_stop,
    output wire                        rx_discard,
    output wire                        flush,
    output wire                        link_disable,

    // Log
    output wire [      `TRV_TRIG_W-1:0] trig_seen,
    output wire [      `TRV_TRIG_W-1:0] cause,
    output wire                        contain_event
);

endmodule

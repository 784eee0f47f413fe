// ============================================================================
// trv_fc.v : per-port receive and transmit flow control credits
// ============================================================================

`include "trv_defs.vh"

module trv_fc (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      link_up,

    // Receive credit return to the link controller
    output wire [ `TRV_FC_HDR_W-1:0] rxfc_ph_inc,
    output wire [`TRV_FC_DATA_W-1:0] rxfc_pd_inc,
    output wire [ `TRV_FC_HDR_W-1:0] rxfc_nph_inc,
    output wire [`TRV_FC_DATA_W-1:0] rxfc_npd_inc,

    // Credits freed inside the block
    input  wire [               1:0] ret_ph,
    input  wire [               7:0] ret_pd,
    input  wire                      ret_nph,
    input  wire [               5:0] ret_npd,

    // Link partner limits
    input  wire [ `TRV_FC_HDR_W-1:0] txfc_ph_limit,
    input  wire [`TRV_FC_DATA_W-1:0] txfc_pd_limit,
    input  wire [ `TRV_FC_HDR_W-1:0] txfc_nph_limit,
    input  wire [`TRV_FC_DATA_W-1:0] txfc_npd_limit,
    input  wire [ `TRV_FC_HDR_W-1:0] txfc_cplh_limit,
    input  wire [`TRV_FC_DATA_W-1:0] txfc_cpld_limit,
    input  wire [               5:0] txfc_inf,

    // Transmit gate
    input  wire [               2:0] tx_head_valid,
    input  wire [               5:0] tx_need_pd,
    input  wire [               5:0] tx_need_npd,
    input  wire [               5:0] tx_need_cpld,
    output wire                      tx_ok_p,
    output wire                      tx_ok_np,
    output wire                      tx_ok_cpl,
    input  wire                      tx_consume_valid,
    input  wire [               1:0] tx_consume_class,
    input  wire [               5:0] tx_consume_data,

    // Transmit stall
    input  wire [              31:0] stall_timeout,
    output wire                      trig_txstall
);

endmodule

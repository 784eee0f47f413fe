// ============================================================================
// trv_regs.v : APB4 register block and root port headers
// ============================================================================

`include "trv_defs.vh"

module trv_regs #(
    parameter NUM_PORTS = 4
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // APB4 slave
    input  wire                                s_apb_psel,
    input  wire                                s_apb_penable,
    input  wire                                s_apb_pwrite,
    input  wire [         `TRV_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [         `TRV_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                         3:0] s_apb_pstrb,
    input  wire [                         2:0] s_apb_pprot,
    output wire                                s_apb_pready,
    output wire [         `TRV_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                s_apb_pslverr,

    // Root port headers through ECAM bus 0
    input  wire                                cfg_req_valid,
    output wire                                cfg_req_ready,
    input  wire                                cfg_req_write,
    input  wire [                         1:0] cfg_req_dev,
    input  wire [                         9:0] cfg_req_reg,
    input  wire [                         3:0] cfg_req_be,
    input  wire [                        31:0] cfg_req_data,
    output wire                                cfg_rsp_valid,
    output wire [                        31:0] cfg_rsp_data,

    // Active configuration and commit
    output wire [    NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    output wire [                        19:0] ecam_base,
    output wire                                commit_pending,
    input  wire [               NUM_PORTS-1:0] quiesce_rx,
    input  wire                                quiesce_ob,
    output wire [               NUM_PORTS-1:0] commit,
    output wire [               NUM_PORTS-1:0] link_enable,

    // Port state
    input  wire [               NUM_PORTS-1:0] link_up,
    input  wire [NUM_PORTS*`TRV_CTN_STATE_W-1:0] ctn_state,
    input  wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_cause,
    input  wire [     NUM_PORTS*`TRV_TRIG_W-1:0] ctn_trig_seen,
    input  wire [               NUM_PORTS-1:0] ctn_contain_event,

    // Events
    input  wire [       NUM_PORTS*`TRV_EV_W-1:0] rx_ev,
    input  wire [             NUM_PORTS*128-1:0] rx_ev_hdr,
    input  wire [              NUM_PORTS*16-1:0] rx_ev_src_id,
    input  wire [               NUM_PORTS-1:0] bresp_err,
    input  wire [               NUM_PORTS-1:0] rresp_err,
    input  wire [               NUM_PORTS-1:0] cpl_timeout,
    input  wire [               NUM_PORTS-1:0] cpl_err,

    // INTx
    input  wire [               NUM_PORTS-1:0] intx_valid,
    input  wire [             NUM_PORTS*3-1:0] intx,

    // Interrupts
    output wire [               NUM_PORTS-1:0] irq_err,
    output wire [             NUM_PORTS*4-1:0] irq_intx
);

endmodule

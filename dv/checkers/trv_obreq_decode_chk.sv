// ============================================================================
// trv_obreq_decode_chk.sv : ECAM bus claim by the lowest port
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_decode_chk #(
    parameter NUM_PORTS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [NUM_PORTS*`TRV_CFG_W-1:0] cfg_all,
    input wire                            s1_valid_reg,
    input wire                            ecam_hit,
    input wire                            illegal,
    input wire [                     7:0] s1_len_reg,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       `TRV_S_ADDR_W-1:0] s1_addr_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `TRV_OB_KIND_W-1:0] kind,
    input wire [                     1:0] target
);

  localparam PORT_W = (NUM_PORTS > 2) ? 2 : 1;

  default clocking cb @(posedge clk);
  endclocking

  // Bus claims under the active set, which holds while a request is decoded
  logic [          7:0] bus;
  logic [          4:0] device;
  logic [NUM_PORTS-1:0] claim;
  logic [NUM_PORTS-1:0] secondary;
  logic [NUM_PORTS-1:0] range_above;
  logic [NUM_PORTS-1:0] below_target;
  logic                 lowest_secondary;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [`TRV_CFG_W-1:0] one;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [           7:0] sec;
    logic [           7:0] sub;
    bus              = s1_addr_reg[27:20];
    device           = s1_addr_reg[19:15];
    lowest_secondary = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      one = cfg_all[p*`TRV_CFG_W+:`TRV_CFG_W];
      sec = one[`TRV_CFG_SEC_BUS];
      sub = one[`TRV_CFG_SUB_BUS];
      secondary[p] = (bus == sec);
      range_above[p] = (bus > sec) && (bus <= sub);
      claim[p] = secondary[p] || range_above[p];
      below_target[p] = (p < int'(target));
      if (claim[p]) lowest_secondary = secondary[p];
    end
  end

  wire ecam_config;
  wire cfg_kind;

  assign ecam_config = s1_valid_reg && ecam_hit && !illegal && (s1_len_reg == 8'd0) &&
                       (bus != 8'd0);
  assign cfg_kind = (kind == `TRV_OB_KIND_CFG0) || (kind == `TRV_OB_KIND_CFG1);

  // Configuration requests
  a_cfg_lowest_port :
  assert property (disable iff (!rst_n)
                   s1_valid_reg && cfg_kind |-> claim[target[PORT_W-1:0]] && ((claim & below_target) == '0));

  a_cfg0_secondary :
  assert property (disable iff (!rst_n)
                   s1_valid_reg && (kind == `TRV_OB_KIND_CFG0) |->
                   secondary[target[PORT_W-1:0]] && (device == 5'd0));

  a_cfg1_above_secondary :
  assert property (disable iff (!rst_n)
                   s1_valid_reg && (kind == `TRV_OB_KIND_CFG1) |-> range_above[target[PORT_W-1:0]]);

  // Local answers to claimed buses
  a_claimed_ones :
  assert property (disable iff (!rst_n)
                   ecam_config && (claim != '0) && !cfg_kind |->
                   (kind == `TRV_OB_KIND_ONES) && lowest_secondary && (device != 5'd0));

endmodule

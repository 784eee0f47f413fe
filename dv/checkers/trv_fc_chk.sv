// ============================================================================
// trv_fc_chk.sv : bound assertions for trv_fc
// ============================================================================

`include "trv_defs.vh"

// The checker takes every port of the unit through the bind, and some are
// not checked.
/* verilator lint_off UNUSEDSIGNAL */
module trv_fc_chk (
    input wire clk,
    input wire rst_n,
    input wire link_up,

    // Receive credit return to the link controller
    input wire [ `TRV_FC_HDR_W-1:0] rxfc_ph_inc,
    input wire [`TRV_FC_DATA_W-1:0] rxfc_pd_inc,
    input wire [ `TRV_FC_HDR_W-1:0] rxfc_nph_inc,
    input wire [`TRV_FC_DATA_W-1:0] rxfc_npd_inc,

    // Credits freed inside the block
    input wire [1:0] ret_ph,
    input wire [7:0] ret_pd,
    input wire       ret_nph,
    input wire [5:0] ret_npd,

    // Link partner limits
    input wire [ `TRV_FC_HDR_W-1:0] txfc_ph_limit,
    input wire [`TRV_FC_DATA_W-1:0] txfc_pd_limit,
    input wire [ `TRV_FC_HDR_W-1:0] txfc_nph_limit,
    input wire [`TRV_FC_DATA_W-1:0] txfc_npd_limit,
    input wire [ `TRV_FC_HDR_W-1:0] txfc_cplh_limit,
    input wire [`TRV_FC_DATA_W-1:0] txfc_cpld_limit,
    input wire [               5:0] txfc_inf,

    // Transmit gate
    input wire [2:0] tx_head_valid,
    input wire [5:0] tx_need_pd,
    input wire [5:0] tx_need_npd,
    input wire [5:0] tx_need_cpld,
    input wire       tx_ok_p,
    input wire       tx_ok_np,
    input wire       tx_ok_cpl,
    input wire       tx_consume_valid,
    input wire [1:0] tx_consume_class,
    input wire [5:0] tx_consume_data,

    // Transmit stall
    input wire        m_tx_valid,
    input wire        m_tx_ready,
    input wire [31:0] stall_timeout,
    input wire        trig_txstall
);

  // ==========================================================================
  // Reference state
  // ==========================================================================
  reg link_up_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_up_reg <= 1'b0;
    end else begin
      link_up_reg <= link_up;
    end
  end

  // ==========================================================================
  // Reset and link down
  // ==========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> (rxfc_ph_inc == '0) && (rxfc_pd_inc == '0) &&
                   (rxfc_nph_inc == '0) && (rxfc_npd_inc == '0) && !trig_txstall);

  a_link_down_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !link_up |-> (rxfc_ph_inc == '0) && (rxfc_pd_inc == '0) &&
                   (rxfc_nph_inc == '0) && (rxfc_npd_inc == '0));

  a_link_down_no_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !link_up |-> !tx_ok_p && !tx_ok_np && !tx_ok_cpl);

  // ==========================================================================
  // Receive credits
  // ==========================================================================
  a_advertise :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_up && !link_up_reg |=>
                   !link_up || (rxfc_ph_inc == `TRV_ADV_PH + `TRV_FC_HDR_W'($past(
      ret_ph
  ))) && (rxfc_pd_inc == `TRV_ADV_PD + `TRV_FC_DATA_W'($past(
      ret_pd
  ))) && (rxfc_nph_inc == `TRV_ADV_NPH + `TRV_FC_HDR_W'($past(
      ret_nph
  ))) && (rxfc_npd_inc == `TRV_ADV_NPD + `TRV_FC_DATA_W'($past(
      ret_npd
  ))));

  a_return :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_up && link_up_reg |=>
                   !link_up || (rxfc_ph_inc == `TRV_FC_HDR_W'($past(
      ret_ph
  ))) && (rxfc_pd_inc == `TRV_FC_DATA_W'($past(
      ret_pd
  ))) && (rxfc_nph_inc == `TRV_FC_HDR_W'($past(
      ret_nph
  ))) && (rxfc_npd_inc == `TRV_FC_DATA_W'($past(
      ret_npd
  ))));

  // ==========================================================================
  // Transmit credits
  // ==========================================================================
  // Consumed counts kept here from tx_consume, and the credit rule of the
  // Torrevieja-RC Interface Specification, section 4.2, under the limits of
  // the same cycle
  logic [ `TRV_FC_HDR_W-1:0] ref_hdr_used   [3];
  logic [`TRV_FC_DATA_W-1:0] ref_data_used  [3];
  logic [ `TRV_FC_HDR_W-1:0] ref_hdr_limit  [3];
  logic [`TRV_FC_DATA_W-1:0] ref_data_limit [3];
  logic [               5:0] ref_need       [3];
  logic [               2:0] ref_ok;
  logic [               2:0] gate_ok;
  logic [               1:0] consumed_class;
  logic                      limits_held;

  assign ref_hdr_limit  = '{txfc_ph_limit, txfc_nph_limit, txfc_cplh_limit};
  assign ref_data_limit = '{txfc_pd_limit, txfc_npd_limit, txfc_cpld_limit};
  assign ref_need       = '{tx_need_pd, tx_need_npd, tx_need_cpld};
  assign gate_ok        = {tx_ok_cpl, tx_ok_np, tx_ok_p};
  assign consumed_class = tx_consume_class;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      logic [ `TRV_FC_HDR_W-1:0] hdr_gap;
      logic [`TRV_FC_DATA_W-1:0] data_gap;
      hdr_gap = ref_hdr_limit[c] - ref_hdr_used[c] - 1'b1;
      data_gap = ref_data_limit[c] - ref_data_used[c] - `TRV_FC_DATA_W'(ref_need[c]);
      ref_ok[c] = link_up && (txfc_inf[2*c] || (hdr_gap <= (1 << (`TRV_FC_HDR_W - 1)))) &&
          (txfc_inf[2*c+1] || (data_gap <= (1 << (`TRV_FC_DATA_W - 1))));
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      if (!rst_n || !link_up) begin
        ref_hdr_used[c]  <= '0;
        ref_data_used[c] <= '0;
      end else if (tx_consume_valid && (tx_consume_class == 2'(c))) begin
        ref_hdr_used[c]  <= ref_hdr_used[c] + 1'b1;
        ref_data_used[c] <= ref_data_used[c] + `TRV_FC_DATA_W'(tx_consume_data);
      end
    end
  end

  // Limits and infinite flags unchanged since the last cycle
  logic [`TRV_FC_HDR_W*3+`TRV_FC_DATA_W*3+5:0] limits_reg;
  wire  [`TRV_FC_HDR_W*3+`TRV_FC_DATA_W*3+5:0] limits_now;

  assign limits_now = {
    txfc_ph_limit,
    txfc_nph_limit,
    txfc_cplh_limit,
    txfc_pd_limit,
    txfc_npd_limit,
    txfc_cpld_limit,
    txfc_inf
  };

  always_ff @(posedge clk) begin
    limits_reg <= limits_now;
  end

  assign limits_held = (limits_now == limits_reg);

  a_consume_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_consume_valid && (tx_consume_class != 2'd3) |-> ref_ok[consumed_class]);

  // With steady limits the registered room gives the same answer as the rule
  a_gate_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_up && link_up_reg && limits_held |-> (gate_ok == ref_ok));

  a_consume_p_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_consume_valid && (tx_consume_class == `TRV_CLASS_P) |-> tx_ok_p);

  a_consume_np_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_consume_valid && (tx_consume_class == `TRV_CLASS_NP) |-> tx_ok_np);

  a_consume_cpl_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_consume_valid && (tx_consume_class == `TRV_CLASS_CPL) |-> tx_ok_cpl);

  a_consume_class :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_consume_valid |-> (tx_consume_class != 2'd3));

  a_stall_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) trig_txstall |-> $past(|tx_head_valid));

  a_stall_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) (stall_timeout == 32'd0) |=> !trig_txstall);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

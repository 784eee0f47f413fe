// ============================================================================
// trv_fc.v : per-port receive and transmit flow control credits
// ============================================================================

`include "trv_defs.vh"

module trv_fc (
    input wire clk,
    input wire rst_n,
    input wire link_up,

    // Receive credit return to the link controller
    output wire [ `TRV_FC_HDR_W-1:0] rxfc_ph_inc,
    output wire [`TRV_FC_DATA_W-1:0] rxfc_pd_inc,
    output wire [ `TRV_FC_HDR_W-1:0] rxfc_nph_inc,
    output wire [`TRV_FC_DATA_W-1:0] rxfc_npd_inc,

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
    input  wire [2:0] tx_head_valid,
    input  wire [5:0] tx_need_pd,
    input  wire [5:0] tx_need_npd,
    input  wire [5:0] tx_need_cpld,
    output wire       tx_ok_p,
    output wire       tx_ok_np,
    output wire       tx_ok_cpl,
    input  wire       tx_consume_valid,
    input  wire [1:0] tx_consume_class,
    input  wire [5:0] tx_consume_data,

    // Transmit stall
    input  wire        m_tx_valid,
    input  wire        m_tx_ready,
    input  wire [31:0] stall_timeout,
    output wire        trig_txstall
);


  localparam HDR_W = `TRV_FC_HDR_W;
  localparam DATA_W = `TRV_FC_DATA_W;
  localparam CLASSES = 3;
  localparam [HDR_W-1:0] HDR_HALF = 1 << (HDR_W - 1);
  localparam [DATA_W-1:0] DATA_HALF = 1 << (DATA_W - 1);
  localparam [31:0] WAIT_MAX = 32'hffff_ffff;

  // ==========================================================================
  // Receive credit return
  // ==========================================================================
  reg               link_up_reg;
  reg  [ HDR_W-1:0] ph_inc_reg;
  reg  [DATA_W-1:0] pd_inc_reg;
  reg  [ HDR_W-1:0] nph_inc_reg;
  reg  [DATA_W-1:0] npd_inc_reg;
  wire              advertise;
  wire [ HDR_W-1:0] ph_return;
  wire [DATA_W-1:0] pd_return;
  wire [ HDR_W-1:0] nph_return;
  wire [DATA_W-1:0] npd_return;

  assign advertise  = link_up && !link_up_reg;
  assign ph_return  = {{(HDR_W - 2) {1'b0}}, ret_ph};
  assign pd_return  = {{(DATA_W - 8) {1'b0}}, ret_pd};
  assign nph_return = {{(HDR_W - 1) {1'b0}}, ret_nph};
  assign npd_return = {{(DATA_W - 6) {1'b0}}, ret_npd};

  always @(posedge clk) begin
    if (!rst_n) begin
      link_up_reg <= 1'b0;
      ph_inc_reg  <= {HDR_W{1'b0}};
      pd_inc_reg  <= {DATA_W{1'b0}};
      nph_inc_reg <= {HDR_W{1'b0}};
      npd_inc_reg <= {DATA_W{1'b0}};
    end else begin
      link_up_reg <= link_up;
      if (!link_up) begin
        ph_inc_reg  <= {HDR_W{1'b0}};
        pd_inc_reg  <= {DATA_W{1'b0}};
        nph_inc_reg <= {HDR_W{1'b0}};
        npd_inc_reg <= {DATA_W{1'b0}};
      end else begin
        ph_inc_reg  <= ph_return + (advertise ? `TRV_ADV_PH : {HDR_W{1'b0}});
        pd_inc_reg  <= pd_return + (advertise ? `TRV_ADV_PD : {DATA_W{1'b0}});
        nph_inc_reg <= nph_return + (advertise ? `TRV_ADV_NPH : {HDR_W{1'b0}});
        npd_inc_reg <= npd_return + (advertise ? `TRV_ADV_NPD : {DATA_W{1'b0}});
      end
    end
  end

  assign rxfc_ph_inc  = ph_inc_reg;
  assign rxfc_pd_inc  = pd_inc_reg;
  assign rxfc_nph_inc = nph_inc_reg;
  assign rxfc_npd_inc = npd_inc_reg;

  // ==========================================================================
  // Transmit credit check
  // ==========================================================================
  wire [  HDR_W-1:0] hdr_limit [0:CLASSES-1];
  wire [ DATA_W-1:0] data_limit[0:CLASSES-1];
  wire [        5:0] data_need [0:CLASSES-1];
  wire [CLASSES-1:0] class_ok;

  assign hdr_limit[`TRV_CLASS_P]    = txfc_ph_limit;
  assign hdr_limit[`TRV_CLASS_NP]   = txfc_nph_limit;
  assign hdr_limit[`TRV_CLASS_CPL]  = txfc_cplh_limit;
  assign data_limit[`TRV_CLASS_P]   = txfc_pd_limit;
  assign data_limit[`TRV_CLASS_NP]  = txfc_npd_limit;
  assign data_limit[`TRV_CLASS_CPL] = txfc_cpld_limit;
  assign data_need[`TRV_CLASS_P]    = tx_need_pd;
  assign data_need[`TRV_CLASS_NP]   = tx_need_npd;
  assign data_need[`TRV_CLASS_CPL]  = tx_need_cpld;

  // The room left under each limit is registered from the next consumed
  // count, so only the head's own need is subtracted in the cycle it is
  // checked. A raised limit takes effect one cycle later, which only delays
  // a start. A limit that falls, or a class that stops being infinite, holds
  // the class for one cycle, because the registered room would then exceed
  // the room under the present limit. The first link-up cycle is held too.
  //
  // txfc_inf holds {CPLD, CPLH, NPD, NPH, PD, PH}, header flag in the even bit
  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      reg  [ HDR_W-1:0] hdr_used_reg;
      reg  [DATA_W-1:0] data_used_reg;
      reg               hdr_ok_reg;
      reg  [DATA_W-1:0] data_room_reg;
      reg  [ HDR_W-1:0] hdr_limit_reg;
      reg  [DATA_W-1:0] data_limit_reg;
      reg               hdr_inf_reg;
      reg               data_inf_reg;
      wire              consume;
      wire [ HDR_W-1:0] hdr_used_next;
      wire [DATA_W-1:0] data_used_next;
      wire [ HDR_W-1:0] hdr_gap_next;
      wire [DATA_W-1:0] data_gap;
      wire [ HDR_W-1:0] hdr_rise;
      wire [DATA_W-1:0] data_rise;
      wire              hdr_fell;
      wire              data_fell;
      wire              hdr_ok;
      wire              data_ok;

      assign consume = tx_consume_valid && (tx_consume_class == c);
      assign hdr_used_next = consume ? hdr_used_reg + {{(HDR_W - 1) {1'b0}}, 1'b1} : hdr_used_reg;
      assign data_used_next = consume ? data_used_reg + {{(DATA_W - 6) {1'b0}}, tx_consume_data} :
                              data_used_reg;

      always @(posedge clk) begin
        if (!rst_n || !link_up) begin
          hdr_used_reg  <= {HDR_W{1'b0}};
          data_used_reg <= {DATA_W{1'b0}};
        end else begin
          hdr_used_reg  <= hdr_used_next;
          data_used_reg <= data_used_next;
        end
      end

      // Room after the next consumed count
      assign hdr_gap_next = hdr_limit[c] - hdr_used_next - {{(HDR_W - 1) {1'b0}}, 1'b1};

      always @(posedge clk) begin
        if (!rst_n || !link_up) begin
          hdr_ok_reg     <= 1'b0;
          data_room_reg  <= {DATA_W{1'b0}};
          hdr_limit_reg  <= {HDR_W{1'b0}};
          data_limit_reg <= {DATA_W{1'b0}};
          hdr_inf_reg    <= 1'b0;
          data_inf_reg   <= 1'b0;
        end else begin
          hdr_ok_reg     <= (hdr_gap_next <= HDR_HALF);
          data_room_reg  <= data_limit[c] - data_used_next;
          hdr_limit_reg  <= hdr_limit[c];
          data_limit_reg <= data_limit[c];
          hdr_inf_reg    <= txfc_inf[2*c];
          data_inf_reg   <= txfc_inf[2*c+1];
        end
      end

      // Limit moved back since the room was registered
      assign hdr_rise = hdr_limit[c] - hdr_limit_reg;
      assign data_rise = data_limit[c] - data_limit_reg;
      assign hdr_fell = hdr_inf_reg || (hdr_rise > HDR_HALF);
      assign data_fell = data_inf_reg || (data_rise > DATA_HALF);

      assign data_gap = data_room_reg - {{(DATA_W - 6) {1'b0}}, data_need[c]};
      assign hdr_ok = txfc_inf[2*c] || (hdr_ok_reg && !hdr_fell);
      assign data_ok = txfc_inf[2*c+1] || ((data_gap <= DATA_HALF) && !data_fell);
      assign class_ok[c] = link_up && link_up_reg && hdr_ok && data_ok;
    end
  endgenerate

  assign tx_ok_p   = class_ok[`TRV_CLASS_P];
  assign tx_ok_np  = class_ok[`TRV_CLASS_NP];
  assign tx_ok_cpl = class_ok[`TRV_CLASS_CPL];

  // ==========================================================================
  // Transmit stall
  // ==========================================================================
  reg                stall_reg;
  wire               ready_held;
  wire [CLASSES-1:0] waiting;
  wire [CLASSES-1:0] expired;

  // A head waits for credits, or for the link controller to take the beats
  // ahead of it
  assign ready_held = m_tx_valid && !m_tx_ready;

  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_stall
      reg [31:0] wait_reg;
      reg        fired_reg;

      assign waiting[c] = link_up && tx_head_valid[c] && (!class_ok[c] || ready_held);
      assign expired[c] = waiting[c] && !fired_reg && (stall_timeout != 32'd0) &&
                          (wait_reg >= stall_timeout);

      always @(posedge clk) begin
        if (!rst_n || !waiting[c]) begin
          wait_reg  <= 32'd0;
          fired_reg <= 1'b0;
        end else begin
          if (wait_reg != WAIT_MAX) begin
            wait_reg <= wait_reg + 32'd1;
          end
          if (expired[c]) begin
            fired_reg <= 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= |expired;
    end
  end

  assign trig_txstall = stall_reg;

endmodule

// ============================================================================
// trv_dmaw_chk.sv : bound assertions for the posted write engine
// ============================================================================

`include "trv_defs.vh"

// Every port of the unit is bound, including data that no property reads
// verilator lint_off UNUSEDSIGNAL
module trv_dmaw_chk #(
    parameter NUM_PORTS   = 4,
    parameter OUTSTANDING = `TRV_WR_OUTSTANDING
) (
    input  logic                                   clk,
    input  logic                                   rst_n,

    // Posted issue, master 0
    input  logic [                 NUM_PORTS-1:0]  wr0_valid,
    input  logic [                 NUM_PORTS-1:0]  wr0_ready,
    input  logic [      NUM_PORTS*`TRV_IBD_W-1:0]  wr0_desc,

    // Posted issue, master 1
    input  logic [                 NUM_PORTS-1:0]  wr1_valid,
    input  logic [                 NUM_PORTS-1:0]  wr1_ready,
    input  logic [      NUM_PORTS*`TRV_IBD_W-1:0]  wr1_desc,

    // Posted buffer reads
    input  logic [                 NUM_PORTS-1:0]  pb_rd_en,
    input  logic [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pb_rd_line,
    input  logic [     NUM_PORTS*`TRV_DATA_W-1:0]  pb_rd_data,
    input  logic [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pb_rd_next,

    // Disposal
    input  logic [                 NUM_PORTS-1:0]  dw_free_valid,
    input  logic [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   dw_free_head,
    input  logic [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   dw_free_tail,
    input  logic [NUM_PORTS*`TRV_PB_NLINES_W-1:0]  dw_free_nlines,
    input  logic [               NUM_PORTS*6-1:0]  dw_free_pd,

    // Write completions
    input  logic                                   wc0_valid,
    input  logic [                           1:0]  wc0_port,
    input  logic [              `TRV_EPOCH_W-1:0]  wc0_epoch,
    input  logic [             `TRV_STREAM_W-1:0]  wc0_stream,
    input  logic                                   wc1_valid,
    input  logic [                           1:0]  wc1_port,
    input  logic [              `TRV_EPOCH_W-1:0]  wc1_epoch,
    input  logic [             `TRV_STREAM_W-1:0]  wc1_stream,
    input  logic [                 NUM_PORTS-1:0]  bresp_err,

    // Master 0 write channels
    input  logic [               `TRV_M_ID_W-1:0]  m_axi0_awid,
    input  logic [             `TRV_M_ADDR_W-1:0]  m_axi0_awaddr,
    input  logic [                           7:0]  m_axi0_awlen,
    input  logic [                           2:0]  m_axi0_awsize,
    input  logic [                           1:0]  m_axi0_awburst,
    input  logic [                           3:0]  m_axi0_awcache,
    input  logic [                           2:0]  m_axi0_awprot,
    input  logic [             `TRV_M_USER_W-1:0]  m_axi0_awuser,
    input  logic                                   m_axi0_awvalid,
    input  logic                                   m_axi0_awready,
    input  logic [               `TRV_DATA_W-1:0]  m_axi0_wdata,
    input  logic [               `TRV_STRB_W-1:0]  m_axi0_wstrb,
    input  logic                                   m_axi0_wlast,
    input  logic                                   m_axi0_wvalid,
    input  logic                                   m_axi0_wready,
    input  logic [               `TRV_M_ID_W-1:0]  m_axi0_bid,
    input  logic [                           1:0]  m_axi0_bresp,
    input  logic                                   m_axi0_bvalid,
    input  logic                                   m_axi0_bready,

    // Master 1 write channels
    input  logic [               `TRV_M_ID_W-1:0]  m_axi1_awid,
    input  logic [             `TRV_M_ADDR_W-1:0]  m_axi1_awaddr,
    input  logic [                           7:0]  m_axi1_awlen,
    input  logic [                           2:0]  m_axi1_awsize,
    input  logic [                           1:0]  m_axi1_awburst,
    input  logic [                           3:0]  m_axi1_awcache,
    input  logic [                           2:0]  m_axi1_awprot,
    input  logic [             `TRV_M_USER_W-1:0]  m_axi1_awuser,
    input  logic                                   m_axi1_awvalid,
    input  logic                                   m_axi1_awready,
    input  logic [               `TRV_DATA_W-1:0]  m_axi1_wdata,
    input  logic [               `TRV_STRB_W-1:0]  m_axi1_wstrb,
    input  logic                                   m_axi1_wlast,
    input  logic                                   m_axi1_wvalid,
    input  logic                                   m_axi1_wready,
    input  logic [               `TRV_M_ID_W-1:0]  m_axi1_bid,
    input  logic [                           1:0]  m_axi1_bresp,
    input  logic                                   m_axi1_bvalid,
    input  logic                                   m_axi1_bready);
// verilator lint_on UNUSEDSIGNAL

  localparam LINE_W = `TRV_PB_LINE_W;
  localparam NLINES_W = `TRV_PB_NLINES_W;
  localparam COUNT_W = $clog2(OUTSTANDING + 1);
  localparam LEN_SLOTS = 8;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=>
      (pb_rd_en == '0) && (dw_free_valid == '0) && !wc0_valid && !wc1_valid &&
      (bresp_err == '0) && !m_axi0_awvalid && !m_axi0_wvalid && !m_axi1_awvalid && !m_axi1_wvalid);

  genvar m;
  genvar p;

  generate
    for (m = 0; m < 2; m = m + 1) begin : g_master
      // ----------------------------------------------------------------------
      // Master view
      // ----------------------------------------------------------------------
      logic [           NUM_PORTS-1:0] wr_valid;
      logic [           NUM_PORTS-1:0] wr_ready;
      logic [NUM_PORTS*`TRV_IBD_W-1:0] wr_desc;
      logic                            aw_valid;
      logic                            aw_ready;
      logic [       `TRV_M_ID_W-1:0]   aw_id;
      logic [     `TRV_M_ADDR_W-1:0]   aw_addr;
      logic [                   7:0]   aw_len;
      logic [                   2:0]   aw_size;
      logic [                   1:0]   aw_burst;
      logic [                   3:0]   aw_cache;
      logic [                   2:0]   aw_prot;
      logic [     `TRV_M_USER_W-1:0]   aw_user;
      logic                            w_valid;
      logic                            w_ready;
      logic                            w_last;
      logic [       `TRV_DATA_W-1:0]   w_data;
      logic [       `TRV_STRB_W-1:0]   w_strb;
      logic                            b_valid;
      logic                            b_ready;
      logic [       `TRV_M_ID_W-1:0]   b_id;
      logic [                   1:0]   b_resp;
      logic                            wc_valid;
      logic [                   1:0]   wc_port;

      assign wr_valid = (m == 0) ? wr0_valid : wr1_valid;
      assign wr_ready = (m == 0) ? wr0_ready : wr1_ready;
      assign wr_desc  = (m == 0) ? wr0_desc : wr1_desc;
      assign aw_valid = (m == 0) ? m_axi0_awvalid : m_axi1_awvalid;
      assign aw_ready = (m == 0) ? m_axi0_awready : m_axi1_awready;
      assign aw_id    = (m == 0) ? m_axi0_awid : m_axi1_awid;
      assign aw_addr  = (m == 0) ? m_axi0_awaddr : m_axi1_awaddr;
      assign aw_len   = (m == 0) ? m_axi0_awlen : m_axi1_awlen;
      assign aw_size  = (m == 0) ? m_axi0_awsize : m_axi1_awsize;
      assign aw_burst = (m == 0) ? m_axi0_awburst : m_axi1_awburst;
      assign aw_cache = (m == 0) ? m_axi0_awcache : m_axi1_awcache;
      assign aw_prot  = (m == 0) ? m_axi0_awprot : m_axi1_awprot;
      assign aw_user  = (m == 0) ? m_axi0_awuser : m_axi1_awuser;
      assign w_valid  = (m == 0) ? m_axi0_wvalid : m_axi1_wvalid;
      assign w_ready  = (m == 0) ? m_axi0_wready : m_axi1_wready;
      assign w_last   = (m == 0) ? m_axi0_wlast : m_axi1_wlast;
      assign w_data   = (m == 0) ? m_axi0_wdata : m_axi1_wdata;
      assign w_strb   = (m == 0) ? m_axi0_wstrb : m_axi1_wstrb;
      assign b_valid  = (m == 0) ? m_axi0_bvalid : m_axi1_bvalid;
      assign b_ready  = (m == 0) ? m_axi0_bready : m_axi1_bready;
      assign b_id     = (m == 0) ? m_axi0_bid : m_axi1_bid;
      assign b_resp   = (m == 0) ? m_axi0_bresp : m_axi1_bresp;
      assign wc_valid = (m == 0) ? wc0_valid : wc1_valid;
      assign wc_port  = (m == 0) ? wc0_port : wc1_port;

      // ----------------------------------------------------------------------
      // Handshakes
      // ----------------------------------------------------------------------
      for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_issue
        logic [`TRV_IBD_W-1:0] desc;

        assign desc = wr_desc[p*`TRV_IBD_W+:`TRV_IBD_W];

        logic                  stall_reg;
        logic [`TRV_IBD_W-1:0] desc_reg;

        always_ff @(posedge clk) begin
          stall_reg <= rst_n && wr_valid[p] && !wr_ready[p];
          desc_reg  <= desc;
        end

        a_issue_hold :
        assert property (@(posedge clk) disable iff (!rst_n)
            stall_reg |-> wr_valid[p] && (desc == desc_reg));

        a_issue_lines :
        assert property (@(posedge clk) disable iff (!rst_n)
            wr_valid[p] |->
            (desc[`TRV_IBD_NLINES] != '0) && (desc[`TRV_IBD_NLINES] <= 4'd9));
      end

      // Previous-cycle copies stand in for $stable and $past, which Verilator
      // evaluates wrongly inside generate loops.
      logic                                aw_stall_reg;
      logic                                w_stall_reg;
      logic                                b_stall_reg;
      logic [`TRV_M_ID_W+`TRV_M_ADDR_W+8+3+2+4+3+`TRV_M_USER_W-1:0] aw_payload;
      logic [`TRV_M_ID_W+`TRV_M_ADDR_W+8+3+2+4+3+`TRV_M_USER_W-1:0] aw_payload_reg;
      logic [          `TRV_DATA_W+`TRV_STRB_W:0] w_payload;
      logic [          `TRV_DATA_W+`TRV_STRB_W:0] w_payload_reg;
      logic [              `TRV_M_ID_W+1:0] b_payload;
      logic [              `TRV_M_ID_W+1:0] b_payload_reg;

      assign aw_payload = {aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_cache, aw_prot, aw_user};
      assign w_payload  = {w_last, w_strb, w_data};
      assign b_payload  = {b_id, b_resp};

      always_ff @(posedge clk) begin
        aw_stall_reg   <= rst_n && aw_valid && !aw_ready;
        w_stall_reg    <= rst_n && w_valid && !w_ready;
        b_stall_reg    <= rst_n && b_valid && !b_ready;
        aw_payload_reg <= aw_payload;
        w_payload_reg  <= w_payload;
        b_payload_reg  <= b_payload;
      end

      a_aw_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          aw_stall_reg |-> aw_valid && (aw_payload == aw_payload_reg));

      a_w_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          w_stall_reg |-> w_valid && (w_payload == w_payload_reg));

      a_b_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          b_stall_reg |-> b_valid && (b_payload == b_payload_reg));

      a_b_ready :
      assert property (@(posedge clk) b_ready);

      // ----------------------------------------------------------------------
      // AW attributes
      // ----------------------------------------------------------------------
      a_aw_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          aw_valid |->
          (aw_size == 3'd6) && (aw_burst == `TRV_AXI_BURST_INCR) &&
          (aw_cache == 4'b0011) && (aw_prot == 3'b000) && (aw_addr[5:0] == 6'd0) &&
          (aw_id < NUM_PORTS) && (aw_len <= 8'd8));

      // ----------------------------------------------------------------------
      // Writes outstanding per AWID
      // ----------------------------------------------------------------------
      logic [COUNT_W-1:0] total_reg;
      logic [COUNT_W-1:0] per_id_reg [NUM_PORTS];
      logic               aw_fire;
      logic               b_fire;
      logic               b_known;

      assign aw_fire = aw_valid && aw_ready;
      assign b_fire  = b_valid && b_ready;
      always_comb begin
        b_known = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if ((b_id == `TRV_M_ID_W'(i)) && (per_id_reg[i] != '0)) b_known = 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          total_reg <= '0;
          for (int i = 0; i < NUM_PORTS; i++) per_id_reg[i] <= '0;
        end else begin
          total_reg <= total_reg + COUNT_W'(aw_fire) - COUNT_W'(b_fire && b_known);
          for (int i = 0; i < NUM_PORTS; i++) begin
            per_id_reg[i] <= per_id_reg[i] + COUNT_W'(aw_fire && (aw_id == `TRV_M_ID_W'(i))) -
                COUNT_W'(b_fire && b_known && (b_id == `TRV_M_ID_W'(i)));
          end
        end
      end

      a_outstanding_limit :
      assert property (@(posedge clk) disable iff (!rst_n) total_reg <= OUTSTANDING);

      a_outstanding_stop :
      assert property (@(posedge clk) disable iff (!rst_n)
          (total_reg == OUTSTANDING) |-> !aw_valid);

      // A B response must match an outstanding write (no pop of an empty FIFO)
      a_b_expected :
      assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_known);

      logic       b_hit_reg;
      logic [1:0] b_port_reg;

      always_ff @(posedge clk) begin
        b_hit_reg  <= rst_n && b_fire && b_known;
        b_port_reg <= b_id[1:0];
      end

      a_wc_follows_b :
      assert property (@(posedge clk) disable iff (!rst_n)
          b_hit_reg |-> wc_valid && (wc_port == b_port_reg));

      a_wc_only_after_b :
      assert property (@(posedge clk) disable iff (!rst_n) wc_valid |-> b_hit_reg);

      // ----------------------------------------------------------------------
      // W beats against AWLEN
      // ----------------------------------------------------------------------
      // W may run ahead of AW, so the length is checked only once known
      logic [7:0] len_slot_reg [LEN_SLOTS];
      logic [2:0] aw_count_reg;
      logic [2:0] w_count_reg;
      logic [3:0] aw_ahead_reg;
      logic [7:0] beat_reg;
      logic       w_fire;
      logic       len_known;

      assign w_fire    = w_valid && w_ready;
      assign len_known = (aw_ahead_reg != 4'd0) && !aw_ahead_reg[3];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          aw_count_reg <= '0;
          w_count_reg  <= '0;
          aw_ahead_reg <= '0;
          beat_reg     <= '0;
        end else begin
          if (aw_fire) begin
            len_slot_reg[aw_count_reg] <= aw_len;
            aw_count_reg <= aw_count_reg + 3'd1;
          end
          if (w_fire && w_last) begin
            w_count_reg <= w_count_reg + 3'd1;
          end
          aw_ahead_reg <= aw_ahead_reg + 4'(aw_fire) - 4'(w_fire && w_last);
          if (w_fire) begin
            beat_reg <= w_last ? 8'd0 : beat_reg + 8'd1;
          end
        end
      end

      a_wlast_at_len :
      assert property (@(posedge clk) disable iff (!rst_n)
          w_fire && len_known |-> (w_last == (beat_reg == len_slot_reg[w_count_reg])));

      // The length slots cover AW running at most seven bursts ahead
      a_w_ahead_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          ($signed(aw_ahead_reg) >= -4'sd3) && ($signed(aw_ahead_reg) <= 4'sd7));
    end

    // ------------------------------------------------------------------------
    // Buffer reads and disposal
    // ------------------------------------------------------------------------
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      localparam [`TRV_M_ID_W-1:0] PORT_ID = p;

      logic [NLINES_W:0] reads_reg;
      logic              berr_reg;

      always_ff @(posedge clk) begin
        berr_reg <= rst_n &&
            ((m_axi0_bvalid && (m_axi0_bid == PORT_ID) && (m_axi0_bresp != `TRV_AXI_RESP_OKAY)) ||
             (m_axi1_bvalid && (m_axi1_bid == PORT_ID) && (m_axi1_bresp != `TRV_AXI_RESP_OKAY)));
      end

      // Reads of one port between two disposals belong to one burst, so a
      // burst interleaved with another master would show a count mismatch.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          reads_reg <= '0;
        end else if (dw_free_valid[p]) begin
          reads_reg <= '0;
        end else if (pb_rd_en[p]) begin
          reads_reg <= reads_reg + 1'b1;
        end
      end

      a_free_at_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          dw_free_valid[p] |->
          pb_rd_en[p] &&
          (pb_rd_line[p*LINE_W+:LINE_W] == dw_free_tail[p*LINE_W+:LINE_W]));

      a_free_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          dw_free_valid[p] |->
          ((reads_reg + 1'b1) == {1'b0, dw_free_nlines[p*NLINES_W+:NLINES_W]}));

      a_burst_length :
      assert property (@(posedge clk) disable iff (!rst_n) reads_reg < 5'd9);

      a_bresp_err_cause :
      assert property (@(posedge clk) disable iff (!rst_n) bresp_err[p] |-> berr_reg);
    end
  endgenerate

endmodule

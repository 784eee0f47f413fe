// ============================================================================
// trv_obreq_bresp.v : s_axi B channel from ports and local answers
// ============================================================================

`include "trv_defs.vh"

module trv_obreq_bresp #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] flush,

    // Write answers at the head of each port
    input  wire [            NUM_PORTS-1:0] bq_valid,
    input  wire [NUM_PORTS*`TRV_S_ID_W-1:0] bq_id,
    input  wire [          NUM_PORTS*2-1:0] bq_resp,
    output reg  [            NUM_PORTS-1:0] bq_pop,

    // Local answers
    input  wire                   local_valid,
    input  wire [`TRV_S_ID_W-1:0] local_id,
    input  wire [            1:0] local_resp,
    output reg                    local_pop,

    // Posted write answers and held runs
    input  wire                   posted_valid,
    input  wire [`TRV_S_ID_W-1:0] posted_id,
    output reg                    posted_pop,
    input  wire                   run_valid,
    input  wire [`TRV_S_ID_W-1:0] run_id,
    output reg                    run_pop,

    // The beat on B counts in the order check (runs do not)
    output wire                   b_counted,

    // s_axi B
    output wire [`TRV_S_ID_W-1:0] s_axi_bid,
    output wire [            1:0] s_axi_bresp,
    output wire                   s_axi_bvalid,
    input  wire                   s_axi_bready
);

  localparam SOURCES = NUM_PORTS + 3;
  localparam LOCAL = NUM_PORTS;
  localparam POSTED = NUM_PORTS + 1;
  localparam RUN = NUM_PORTS + 2;

  reg                       out_valid_reg;
  reg                       out_counted_reg;
  reg     [`TRV_S_ID_W-1:0] out_id_reg;
  reg     [            1:0] out_resp_reg;
  wire                      load;

  // ==========================================================================
  // Source selection
  // ==========================================================================
  reg     [    SOURCES-1:0] ready_sources;
  reg     [    SOURCES-1:0] flush_sources;
  wire    [    SOURCES-1:0] request;
  wire    [    SOURCES-1:0] grant;
  reg     [            2:0] grant_index;
  integer                   source;

  always @* begin
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      ready_sources[source] = bq_valid[source];
      flush_sources[source] = bq_valid[source] && flush[source];
    end
    ready_sources[LOCAL]  = local_valid;
    ready_sources[POSTED] = posted_valid;
    ready_sources[RUN]    = run_valid;
    flush_sources[LOCAL]  = 1'b0;
    flush_sources[POSTED] = 1'b0;
    flush_sources[RUN]    = 1'b0;
  end

  // Flush answers go first
  assign request = (flush_sources != {SOURCES{1'b0}}) ? flush_sources : ready_sources;
  assign load    = (!out_valid_reg || s_axi_bready) && (request != {SOURCES{1'b0}});

  trv_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(load),
      .grant  (grant)
  );

  always @* begin
    grant_index = 3'd0;
    bq_pop      = {NUM_PORTS{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (grant[source]) begin
        grant_index = source[2:0];
      end
    end
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      bq_pop[source] = load && grant[source];
    end
    local_pop  = load && grant[LOCAL];
    posted_pop = load && grant[POSTED];
    run_pop    = load && grant[RUN];
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= 1'b1;
    end else if (s_axi_bready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_counted_reg <= (grant_index != RUN[2:0]);
      if (grant_index == LOCAL[2:0]) begin
        out_id_reg   <= local_id;
        out_resp_reg <= local_resp;
      end else if (grant_index == POSTED[2:0]) begin
        out_id_reg   <= posted_id;
        out_resp_reg <= `TRV_AXI_RESP_OKAY;
      end else if (grant_index == RUN[2:0]) begin
        out_id_reg   <= run_id;
        out_resp_reg <= `TRV_AXI_RESP_OKAY;
      end else begin
        out_id_reg   <= bq_id[grant_index*`TRV_S_ID_W+:`TRV_S_ID_W];
        out_resp_reg <= bq_resp[grant_index*2+:2];
      end
    end
  end

  assign b_counted    = out_counted_reg;
  assign s_axi_bid    = out_id_reg;
  assign s_axi_bresp  = out_resp_reg;
  assign s_axi_bvalid = out_valid_reg;

endmodule

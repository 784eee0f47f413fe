// ============================================================================
// trv_obreq_rresp.v : s_axi R channel from tags and local answers
// ============================================================================

`include "trv_defs.vh"
`include "trv_obreq_defs.vh"

module trv_obreq_rresp #(
    parameter NUM_PORTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] flush,

    // Answered tags at the head of each port
    input  wire [               NUM_PORTS-1:0] rq_valid,
    input  wire [   NUM_PORTS*`TRV_S_ID_W-1:0] rq_id,
    input  wire [             NUM_PORTS*2-1:0] rq_resp,
    input  wire [NUM_PORTS*`TRV_OB_MODE_W-1:0] rq_mode,
    input  wire [               NUM_PORTS-1:0] rq_ones,
    input  wire [NUM_PORTS*`TRV_CP_LINE_W-1:0] rq_head,
    input  wire [NUM_PORTS*`TRV_CP_LINE_W-1:0] rq_tail,
    input  wire [             NUM_PORTS*7-1:0] rq_nlines,
    input  wire [             NUM_PORTS*7-1:0] rq_nbeats,
    input  wire [             NUM_PORTS*3-1:0] rq_size,
    input  wire [             NUM_PORTS*6-1:0] rq_offset,
    output reg  [               NUM_PORTS-1:0] rq_pop,

    // Read answers queued behind the heads
    input wire [             NUM_PORTS-1:0] rq_next_valid,
    input wire [NUM_PORTS*`TRV_OB_RQ_W-1:0] rq_next,

    // Local answers
    input  wire                   local_valid,
    input  wire [`TRV_S_ID_W-1:0] local_id,
    input  wire [            1:0] local_resp,
    input  wire [           31:0] local_fill,
    input  wire [            8:0] local_nbeats,
    output reg                    local_pop,

    // Completion pools
    output reg  [               NUM_PORTS-1:0] pool_rd_en,
    output wire [          `TRV_CP_LINE_W-1:0] pool_rd_line,
    input  wire [   NUM_PORTS*`TRV_DATA_W-1:0] pool_rd_data,
    input  wire [NUM_PORTS*`TRV_CP_LINE_W-1:0] pool_next,
    output reg  [               NUM_PORTS-1:0] done_free_valid,
    output wire [          `TRV_CP_LINE_W-1:0] done_free_head,
    output wire [          `TRV_CP_LINE_W-1:0] done_free_tail,
    output wire [                         6:0] done_free_nlines,

    // s_axi R
    output wire [`TRV_S_ID_W-1:0] s_axi_rid,
    output wire [`TRV_DATA_W-1:0] s_axi_rdata,
    output wire [            1:0] s_axi_rresp,
    output wire                   s_axi_rlast,
    output wire                   s_axi_rvalid,
    input  wire                   s_axi_rready
);

  localparam SOURCES = NUM_PORTS + 1;
  localparam LOCAL = NUM_PORTS;
  localparam LINE_W = `TRV_CP_LINE_W;

  // ==========================================================================
  // Answer being sent
  // ==========================================================================
  reg                       current_valid_reg;
  reg  [               2:0] current_source_reg;
  reg  [   `TRV_S_ID_W-1:0] current_id_reg;
  reg  [               1:0] current_resp_reg;
  reg  [`TRV_OB_MODE_W-1:0] current_mode_reg;
  reg  [              31:0] current_fill_reg;
  reg  [               8:0] current_beats_reg;
  reg  [        LINE_W-1:0] current_line_reg;
  reg  [        LINE_W-1:0] current_head_reg;
  reg  [        LINE_W-1:0] current_tail_reg;
  reg  [               6:0] current_nlines_reg;
  reg  [               2:0] current_size_reg;
  reg  [               5:0] current_offset_reg;
  reg                       current_flush_reg;

  // Answer set aside for flush answers
  reg                       paused_valid_reg;
  reg  [               2:0] paused_source_reg;
  reg  [   `TRV_S_ID_W-1:0] paused_id_reg;
  reg  [               1:0] paused_resp_reg;
  reg  [`TRV_OB_MODE_W-1:0] paused_mode_reg;
  reg  [              31:0] paused_fill_reg;
  reg  [               8:0] paused_beats_reg;
  reg  [        LINE_W-1:0] paused_line_reg;
  reg  [        LINE_W-1:0] paused_head_reg;
  reg  [        LINE_W-1:0] paused_tail_reg;
  reg  [               6:0] paused_nlines_reg;
  reg  [               2:0] paused_size_reg;
  reg  [               5:0] paused_offset_reg;

  // Beat at the pool output
  reg                       read_valid_reg;
  reg  [   `TRV_S_ID_W-1:0] read_id_reg;
  reg  [               1:0] read_resp_reg;
  reg                       read_last_reg;
  reg  [`TRV_OB_MODE_W-1:0] read_mode_reg;
  reg  [               1:0] read_port_reg;
  reg  [              31:0] read_fill_reg;

  // Output queue, head on the pins
  reg                       out_valid_reg;
  reg  [   `TRV_S_ID_W-1:0] out_id_reg;
  reg  [               1:0] out_resp_reg;
  reg                       out_last_reg;
  reg  [   `TRV_DATA_W-1:0] out_data_reg;
  reg                       skid_valid_reg;
  reg  [   `TRV_S_ID_W-1:0] skid_id_reg;
  reg  [               1:0] skid_resp_reg;
  reg                       skid_last_reg;
  reg  [   `TRV_DATA_W-1:0] skid_data_reg;

  wire [               1:0] held_beats;
  wire                      issue;
  wire                      finishing;
  wire                      load;
  wire                      preempt;
  wire                      resume;
  wire                      take;
  wire                      advance;

  // Room for a beat is counted from flops, never from RREADY, so that no
  // output of the unit depends on an input. A beat that finds the output
  // queue full waits at the pool output, which holds its data until the
  // next read of the port.
  assign held_beats = {1'b0, read_valid_reg} + {1'b0, out_valid_reg} + {1'b0, skid_valid_reg};
  assign issue      = current_valid_reg && (held_beats != 2'd3);
  assign finishing  = issue && (current_beats_reg == 9'd1);
  assign take       = out_valid_reg && s_axi_rready;
  assign advance    = read_valid_reg && (!skid_valid_reg || take);

  // ==========================================================================
  // Source selection
  // ==========================================================================
  reg     [  SOURCES-1:0] ready_sources;
  reg     [  SOURCES-1:0] flush_sources;
  reg     [NUM_PORTS-1:0] port_current;
  reg     [NUM_PORTS-1:0] port_offer;
  wire    [  SOURCES-1:0] request;
  wire    [  SOURCES-1:0] grant;
  reg     [          2:0] grant_index;
  integer                 source;

  // The answer being sent is still at the head of its queue. Its port offers
  // the read queued behind it instead, only in the cycle that ends the answer,
  // so that rq_pop stays a decision from flops.
  always @* begin
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      port_current[source] = current_valid_reg && (current_source_reg == source[2:0]);
      port_offer[source] = port_current[source] ? (finishing && rq_next_valid[source]) :
          rq_valid[source];
      ready_sources[source] = port_offer[source];
      flush_sources[source] = port_offer[source] && flush[source];
    end
    ready_sources[LOCAL] = local_valid && !(current_valid_reg && (current_source_reg == LOCAL[2:0]));
    flush_sources[LOCAL] = 1'b0;

    // The paused answer is still at the head of its queue, and only flush
    // answers start while it waits
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (paused_valid_reg && (paused_source_reg == source[2:0])) begin
        ready_sources[source] = 1'b0;
        flush_sources[source] = 1'b0;
      end
      if (paused_valid_reg) begin
        ready_sources[source] = 1'b0;
      end
    end
  end

  // Flush answers go first. An answer of another source is paused for them
  // after its next beat, and its ID cannot be theirs because an ID owes
  // responses to one source at a time until its last R beat is taken. The
  // pause is decided from flush_any rather than the grant, to keep it off
  // the arbiter path.
  wire flush_any;

  assign flush_any = (flush_sources != {SOURCES{1'b0}});
  assign request = flush_any ? flush_sources : ready_sources;
  assign preempt   = flush_any && current_valid_reg && !finishing && !current_flush_reg &&
      !paused_valid_reg;
  assign load = ((!current_valid_reg || finishing) && (request != {SOURCES{1'b0}})) || preempt;
  assign resume = paused_valid_reg && (!current_valid_reg || finishing) && !flush_any;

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
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (grant[source]) begin
        grant_index = source[2:0];
      end
    end
  end

  // Answer offered by each port, picked by flops ahead of the grant
  reg [NUM_PORTS*`TRV_OB_RQ_W-1:0] port_answer;
  reg [          `TRV_OB_RQ_W-1:0] head_answer;
  reg [          `TRV_OB_RQ_W-1:0] granted_answer;

  always @* begin
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      head_answer[`TRV_OB_RQ_ID]     = rq_id[source*`TRV_S_ID_W+:`TRV_S_ID_W];
      head_answer[`TRV_OB_RQ_RESP]   = rq_resp[source*2+:2];
      head_answer[`TRV_OB_RQ_MODE]   = rq_mode[source*`TRV_OB_MODE_W+:`TRV_OB_MODE_W];
      head_answer[`TRV_OB_RQ_ONES]   = rq_ones[source];
      head_answer[`TRV_OB_RQ_HEAD]   = rq_head[source*LINE_W+:LINE_W];
      head_answer[`TRV_OB_RQ_TAIL]   = rq_tail[source*LINE_W+:LINE_W];
      head_answer[`TRV_OB_RQ_NLINES] = rq_nlines[source*7+:7];
      head_answer[`TRV_OB_RQ_NBEATS] = rq_nbeats[source*7+:7];
      head_answer[`TRV_OB_RQ_SIZE]   = rq_size[source*3+:3];
      head_answer[`TRV_OB_RQ_OFFSET] = rq_offset[source*6+:6];
      port_answer[source*`TRV_OB_RQ_W+:`TRV_OB_RQ_W] = port_current[source] ?
          rq_next[source*`TRV_OB_RQ_W+:`TRV_OB_RQ_W] : head_answer;
    end
    granted_answer = port_answer[grant_index*`TRV_OB_RQ_W+:`TRV_OB_RQ_W];
  end

  // Narrow beats stay on one line until the address leaves the 64-byte block
  wire [6:0] size_bytes;
  wire [6:0] aligned_offset;
  wire [6:0] next_offset;

  assign size_bytes     = 7'd1 << current_size_reg;
  assign aligned_offset = {1'b0, current_offset_reg} & ~(size_bytes - 7'd1);
  assign next_offset    = aligned_offset + size_bytes;

  // State of the answer after this cycle's beat
  wire [       8:0] beats_after;
  wire [       5:0] offset_after;
  wire [LINE_W-1:0] line_after;

  assign beats_after = issue ? current_beats_reg - 9'd1 : current_beats_reg;
  assign offset_after = issue ? next_offset[5:0] : current_offset_reg;
  assign line_after   = (issue && next_offset[6]) ? pool_next[current_source_reg*LINE_W+:LINE_W] :
      current_line_reg;

  // ==========================================================================
  // Load the granted answer
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      current_valid_reg <= 1'b0;
    end else if (load || resume) begin
      current_valid_reg <= 1'b1;
    end else if (finishing) begin
      current_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      current_flush_reg <= 1'b0;
      paused_valid_reg  <= 1'b0;
    end else begin
      if (load || resume) begin
        current_flush_reg <= load && flush_any;
      end
      if (preempt) begin
        paused_valid_reg <= 1'b1;
      end else if (resume) begin
        paused_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      current_source_reg <= grant_index;
      if (grant_index == LOCAL[2:0]) begin
        current_id_reg     <= local_id;
        current_resp_reg   <= local_resp;
        current_mode_reg   <= `TRV_OB_MODE_FILL;
        current_fill_reg   <= local_fill;
        current_beats_reg  <= local_nbeats;
        current_nlines_reg <= 7'd0;
        current_size_reg   <= 3'd6;
        current_offset_reg <= 6'd0;
      end else begin
        current_id_reg     <= granted_answer[`TRV_OB_RQ_ID];
        current_resp_reg   <= granted_answer[`TRV_OB_RQ_RESP];
        current_mode_reg   <= granted_answer[`TRV_OB_RQ_MODE];
        current_fill_reg   <= granted_answer[`TRV_OB_RQ_ONES] ? 32'hffff_ffff : 32'h0000_0000;
        current_beats_reg  <= {2'b00, granted_answer[`TRV_OB_RQ_NBEATS]};
        current_line_reg   <= granted_answer[`TRV_OB_RQ_HEAD];
        current_head_reg   <= granted_answer[`TRV_OB_RQ_HEAD];
        current_tail_reg   <= granted_answer[`TRV_OB_RQ_TAIL];
        current_nlines_reg <= granted_answer[`TRV_OB_RQ_NLINES];
        current_size_reg   <= granted_answer[`TRV_OB_RQ_SIZE];
        current_offset_reg <= granted_answer[`TRV_OB_RQ_OFFSET];
      end
    end else if (resume) begin
      current_source_reg <= paused_source_reg;
      current_id_reg     <= paused_id_reg;
      current_resp_reg   <= paused_resp_reg;
      current_mode_reg   <= paused_mode_reg;
      current_fill_reg   <= paused_fill_reg;
      current_beats_reg  <= paused_beats_reg;
      current_line_reg   <= paused_line_reg;
      current_head_reg   <= paused_head_reg;
      current_tail_reg   <= paused_tail_reg;
      current_nlines_reg <= paused_nlines_reg;
      current_size_reg   <= paused_size_reg;
      current_offset_reg <= paused_offset_reg;
    end else if (issue) begin
      current_beats_reg  <= current_beats_reg - 9'd1;
      current_offset_reg <= next_offset[5:0];
      if (next_offset[6]) begin
        current_line_reg <= pool_next[current_source_reg*LINE_W+:LINE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (preempt) begin
      paused_source_reg <= current_source_reg;
      paused_id_reg     <= current_id_reg;
      paused_resp_reg   <= current_resp_reg;
      paused_mode_reg   <= current_mode_reg;
      paused_fill_reg   <= current_fill_reg;
      paused_beats_reg  <= beats_after;
      paused_line_reg   <= line_after;
      paused_head_reg   <= current_head_reg;
      paused_tail_reg   <= current_tail_reg;
      paused_nlines_reg <= current_nlines_reg;
      paused_size_reg   <= current_size_reg;
      paused_offset_reg <= offset_after;
    end
  end

  // ==========================================================================
  // Pool reads and release of the answered entry
  // ==========================================================================
  wire use_pool;

  assign use_pool         = (current_mode_reg != `TRV_OB_MODE_FILL);
  assign pool_rd_line     = current_line_reg;
  assign done_free_head   = current_head_reg;
  assign done_free_tail   = current_tail_reg;
  assign done_free_nlines = current_nlines_reg;

  always @* begin
    pool_rd_en      = {NUM_PORTS{1'b0}};
    rq_pop          = {NUM_PORTS{1'b0}};
    done_free_valid = {NUM_PORTS{1'b0}};
    local_pop       = finishing && (current_source_reg == LOCAL[2:0]);
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      if (current_source_reg == source[2:0]) begin
        pool_rd_en[source]      = issue && use_pool;
        rq_pop[source]          = finishing;
        done_free_valid[source] = finishing && (current_nlines_reg != 7'd0);
      end
    end
  end

  // ==========================================================================
  // Beat at the pool output
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else if (issue) begin
      read_valid_reg <= 1'b1;
    end else if (advance) begin
      read_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_id_reg   <= current_id_reg;
      read_resp_reg <= current_resp_reg;
      read_last_reg <= (current_beats_reg == 9'd1);
      read_mode_reg <= current_mode_reg;
      read_port_reg <= current_source_reg[1:0];
      read_fill_reg <= current_fill_reg;
    end
  end

  wire [`TRV_DATA_W-1:0] line_data;
  wire [`TRV_DATA_W-1:0] read_data;

  assign line_data = pool_rd_data[read_port_reg*`TRV_DATA_W+:`TRV_DATA_W];
  assign read_data = (read_mode_reg == `TRV_OB_MODE_POOL) ? line_data :
      (read_mode_reg == `TRV_OB_MODE_POOL_DW0) ? {`TRV_DW_PER_BEAT{line_data[31:0]}} :
      {`TRV_DW_PER_BEAT{read_fill_reg}};

  // ==========================================================================
  // Output queue
  // ==========================================================================
  wire out_from_skid;
  wire out_from_read;
  wire skid_from_read;

  assign out_from_skid  = take && skid_valid_reg;
  assign out_from_read  = advance && (!out_valid_reg || (take && !skid_valid_reg));
  assign skid_from_read = advance && out_valid_reg && (skid_valid_reg || !take);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      out_valid_reg  <= out_from_skid || out_from_read || (out_valid_reg && !take);
      skid_valid_reg <= skid_from_read || (skid_valid_reg && !take);
    end
  end

  always @(posedge clk) begin
    if (out_from_skid) begin
      out_id_reg   <= skid_id_reg;
      out_resp_reg <= skid_resp_reg;
      out_last_reg <= skid_last_reg;
      out_data_reg <= skid_data_reg;
    end else if (out_from_read) begin
      out_id_reg   <= read_id_reg;
      out_resp_reg <= read_resp_reg;
      out_last_reg <= read_last_reg;
      out_data_reg <= read_data;
    end
  end

  always @(posedge clk) begin
    if (skid_from_read) begin
      skid_id_reg   <= read_id_reg;
      skid_resp_reg <= read_resp_reg;
      skid_last_reg <= read_last_reg;
      skid_data_reg <= read_data;
    end
  end

  assign s_axi_rid    = out_id_reg;
  assign s_axi_rdata  = out_data_reg;
  assign s_axi_rresp  = out_resp_reg;
  assign s_axi_rlast  = out_last_reg;
  assign s_axi_rvalid = out_valid_reg;

endmodule

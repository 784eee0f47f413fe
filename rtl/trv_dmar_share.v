// ============================================================================
// trv_dmar_share.v : link credit per port for read issue
// ============================================================================

`include "trv_defs.vh"

module trv_dmar_share #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // Link beat slots
    input wire [NUM_PORTS-1:0] link_ready,
    input wire [NUM_PORTS-1:0] port_running,

    // Taken read and the link beats of its completions
    input wire                                 take,
    input wire [                NUM_PORTS-1:0] grant,
    input wire [NUM_PORTS*`TRV_RD_BEATS_W-1:0] beats,

    // Ports that may be granted, and those of them with the most credit
    input  wire [NUM_PORTS-1:0] candidate,
    output wire [NUM_PORTS-1:0] leader
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  localparam CREDIT_W = `TRV_RD_CREDIT_W;
  localparam BEATS_W = `TRV_RD_BEATS_W;
  localparam signed [CREDIT_W-1:0] CREDIT_MAX = `TRV_RD_CREDIT_MAX;
  localparam signed [CREDIT_W-1:0] CREDIT_MIN = `TRV_RD_CREDIT_MIN;

  reg        [          NUM_PORTS-1:0] slot_reg;
  reg signed [           CREDIT_W-1:0] credit_reg[0:NUM_PORTS-1];
  reg        [NUM_PORTS*NUM_PORTS-1:0] ahead_reg;
  reg                                  level_reg;
  wire       [          NUM_PORTS-1:0] positive;

  // ==========================================================================
  // Credit
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg <= {NUM_PORTS{1'b0}};
    end else begin
      slot_reg <= link_ready & port_running;
    end
  end

  // Every credit drops by one while all ports that may be granted are in
  // credit. Only the differences between the credits order the ports, and
  // without this common step every credit of a mix that the R channels
  // cannot carry would sit at the upper limit, where the ports tie.
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= 1'b0;
    end else begin
      level_reg <= (candidate != {NUM_PORTS{1'b0}}) && ((candidate & ~positive) == {NUM_PORTS{1'b0}});
    end
  end

  genvar port;
  genvar other;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_credit
      wire                       up;
      wire                       down;
      wire signed [CREDIT_W-1:0] gained;
      wire signed [CREDIT_W-1:0] paid;

      assign positive[port] = (credit_reg[port] > $signed({CREDIT_W{1'b0}}));
      assign up = slot_reg[port] && (credit_reg[port] < CREDIT_MAX);
      assign down = level_reg && (credit_reg[port] > CREDIT_MIN);
      assign gained = (up && !down) ? credit_reg[port] + {{(CREDIT_W - 1) {1'b0}}, 1'b1} :
          (down && !up) ? credit_reg[port] - {{(CREDIT_W - 1) {1'b0}}, 1'b1} : credit_reg[port];
      assign paid = gained - $signed({{(CREDIT_W - BEATS_W) {1'b0}}, beats[port*BEATS_W+:BEATS_W]});

      // The pay and the plain gain are both formed ahead of the grant, which
      // only selects between them
      always @(posedge clk) begin
        if (!rst_n || !port_running[port]) begin
          credit_reg[port] <= {CREDIT_W{1'b0}};
        end else if (take && grant[port]) begin
          credit_reg[port] <= (paid < CREDIT_MIN) ? CREDIT_MIN : paid;
        end else begin
          credit_reg[port] <= gained;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Ranking
  // ==========================================================================
  // Pairwise order of the credits, one cycle old. The cycle after a take is
  // never granted, so the next grant already sees the pay of the last one.
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_rank
      for (other = 0; other < NUM_PORTS; other = other + 1) begin : g_other
        always @(posedge clk) begin
          if (!rst_n) begin
            ahead_reg[port*NUM_PORTS+other] <= 1'b1;
          end else begin
            ahead_reg[port*NUM_PORTS+other] <= (credit_reg[port] >= credit_reg[other]);
          end
        end
      end

      assign leader[port] = candidate[port] &&
          ((~candidate | ahead_reg[port*NUM_PORTS+:NUM_PORTS]) == {NUM_PORTS{1'b1}});
    end
  endgenerate

endmodule

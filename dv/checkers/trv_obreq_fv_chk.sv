// ============================================================================
// trv_obreq_fv_chk.sv : tag answers exactly once, simulation twin
// ============================================================================

`include "trv_defs.vh"

// The shadow below is updated in place inside one clocked process
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module trv_obreq_fv_chk (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [(1<<`TRV_TAG_IDX_W)-1:0] alloc_reg,
    input wire [(1<<`TRV_TAG_IDX_W)-1:0] answered_reg,
    input wire [(1<<`TRV_TAG_IDX_W)-1:0] arrived_reg,
    input wire                           alloc_fire,
    input wire [    `TRV_TAG_IDX_W-1:0] free_index,

    input wire                      arrive_valid,
    input wire [`TRV_TAG_IDX_W-1:0] arrive_index,
    input wire                      rel_fire,
    input wire [`TRV_TAG_IDX_W-1:0] rel_index,

    input wire                      rq_pop,
    input wire [`TRV_TAG_IDX_W-1:0] rq_index,
    input wire                      alloc_write,
    input wire                      cfg_queued,

    input wire                      bq_pop,
    input wire                      bq_config,
    input wire [`TRV_TAG_IDX_W-1:0] bq_index,

    input wire                      retire_found,
    input wire [`TRV_TAG_IDX_W-1:0] retire_index,
    input wire                      timeout_fire,
    input wire [`TRV_TAG_IDX_W-1:0] expired_index
);

  localparam int TAGS = 1 << `TRV_TAG_IDX_W;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Shadow per tag index
  // ==========================================================================
  // Answers delivered since allocation, and completions arrived and not yet
  // released
  int unsigned answers[TAGS];
  int unsigned pending[TAGS];
  bit          rq_first;
  bit          bq_first;
  bit          retire_clean;
  bit [TAGS-1:0] due;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        answers[t] = 0;
        pending[t] = 0;
      end
    end else begin
      if (arrive_valid) pending[arrive_index] = pending[arrive_index] + 1;
      if (rel_fire && pending[rel_index] != 0) pending[rel_index] = pending[rel_index] - 1;
      if (rq_pop) answers[rq_index] = answers[rq_index] + 1;
      if (bq_pop && bq_config) answers[bq_index] = answers[bq_index] + 1;
      if (alloc_fire) answers[free_index] = 0;
    end
  end

  always_comb begin
    rq_first     = (answers[rq_index] == 0);
    bq_first     = (answers[bq_index] == 0);
    retire_clean = (answers[retire_index] == 1) && (pending[retire_index] == 0);
    for (int t = 0; t < TAGS; t++) due[t] = (pending[t] != 0);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Answered once, freed once answered and nothing more is due
  a_read_answer_once :
  assert property (disable iff (!rst_n) rq_pop |-> rq_first);
  a_config_answer_once :
  assert property (disable iff (!rst_n) (bq_pop && bq_config) |-> bq_first);
  a_retire_clean :
  assert property (disable iff (!rst_n) retire_found |-> retire_clean);

  // A configuration write answer waits for its CfgWr, and so for its W beat
  logic [TAGS-1:0] w_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_due <= '0;
    end else begin
      if (cfg_queued) w_due <= '0;
      if (alloc_fire && alloc_write) w_due[free_index] <= 1'b1;
    end
  end

  a_config_answer_after_w :
  assert property (disable iff (!rst_n) bq_pop |-> !w_due[bq_index]);

  // Its timer starts when the CfgWr is queued, so it never times out before
  a_config_timer_at_queue :
  assert property (disable iff (!rst_n) timeout_fire |-> !w_due[expired_index]);

  // State and causes one cycle back
  logic [TAGS-1:0] open_prev;
  logic [TAGS-1:0] answered_prev;
  logic [TAGS-1:0] alloc_prev;
  logic [TAGS-1:0] cause_prev;
  logic            flush_prev;
  logic [TAGS-1:0] cause;

  always @(posedge clk) begin
    open_prev     <= alloc_reg & ~answered_reg;
    answered_prev <= answered_reg;
    alloc_prev    <= alloc_reg;
    cause_prev    <= cause;
    flush_prev    <= flush;
  end

  // The flush answers every open tag at once
  a_flush_answers :
  assert property (disable iff (!rst_n) flush_prev |-> ((open_prev & ~answered_reg) == '0));

  // The answer comes from a release, a timeout or the flush
  genvar tag;
  generate
    for (tag = 0; tag < TAGS; tag++) begin : g_tag
      assign cause[tag] = flush || (timeout_fire && (expired_index == tag)) || (rel_fire && (rel_index == tag));

      a_answer_cause :
      assert property (disable iff (!rst_n)
                       (answered_reg[tag] && !answered_prev[tag] && alloc_prev[tag]) |-> cause_prev[tag]);

      // The completion that ended the tag is still due while it is unanswered
      a_ended_due :
      assert property (disable iff (!rst_n)
                       (alloc_reg[tag] && arrived_reg[tag] && !answered_reg[tag]) |-> due[tag]);
    end
  endgenerate

endmodule

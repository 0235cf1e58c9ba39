// =============================================================================
// prt_target_order.sv : target processing order by priority
// =============================================================================

module prt_target_order
  import prt_pkg::*;
#(
    parameter int BEAT_INDEX_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_load_bank,
    input logic                    i_beat_valid,
    input logic [BEAT_INDEX_W-1:0] i_beat_index,
    input logic [             7:0] i_beat_priority,
    input logic [             6:0] i_targets,

    input  logic i_start,
    output logic o_busy,
    output logic o_done,

    input  logic                      i_order_rd_bank,
    input  logic [TARGET_INDEX_W-1:0] i_order_rd_index,
    output logic [TARGET_INDEX_W-1:0] o_order_rd_target
);

  localparam int PRIORITY_W = 8;
  localparam int GROUPS = 8;
  localparam int GROUP_SIZE = MAX_TARGETS / GROUPS;
  localparam int PARTIAL_W = $clog2(GROUP_SIZE + 1);
  localparam int RANK_W = TARGET_INDEX_W + 1;
  localparam int PIPE_STAGES = 5;

  typedef logic [TARGET_INDEX_W-1:0] index_t;

  // ===========================================================================
  // Priority capture
  // ===========================================================================

  logic [ MAX_TARGETS-1:0][PRIORITY_W-1:0] priority_r;
  logic [TARGET_INDEX_W:0]                 target_offset;
  logic                                    target_beat;

  assign target_offset = (TARGET_INDEX_W + 1)'(i_beat_index - BEAT_INDEX_W'(DESC_TARGET_BASE));
  assign target_beat = i_beat_valid && (i_beat_index >= BEAT_INDEX_W'(DESC_TARGET_BASE))
      && (i_beat_index < BEAT_INDEX_W'(DESC_SCAT_BASE)) && target_offset[0];

  always_ff @(posedge i_clk) begin
    if (target_beat) begin
      priority_r[target_offset[1+:TARGET_INDEX_W]] <= i_beat_priority;
    end
  end

  // ===========================================================================
  // Ranking pipeline
  // ===========================================================================

  logic                                    issue_r;
  index_t                                  issue_index_r;
  logic   [PIPE_STAGES-1:1]                valid_r;
  index_t [PIPE_STAGES-1:1]                index_r;
  logic   [ PRIORITY_W-1:0]                own_priority_r;
  logic   [MAX_TARGETS-1:0]                ahead_r;
  logic   [     GROUPS-1:0][PARTIAL_W-1:0] partial_r;
  logic   [     RANK_W-1:0]                rank_r;
  logic   [     GROUPS-1:0][PARTIAL_W-1:0] partial;
  logic   [     RANK_W-1:0]                rank_sum;
  logic                                    done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      issue_index_r <= '0;
      valid_r <= '0;
      done_r <= 1'b0;
    end else begin
      if (i_start) begin
        issue_r <= 1'b1;
        issue_index_r <= '0;
      end else if (issue_r) begin
        issue_index_r <= issue_index_r + 1'b1;
        if (issue_index_r == index_t'(MAX_TARGETS - 1)) begin
          issue_r <= 1'b0;
        end
      end
      valid_r <= {valid_r[PIPE_STAGES-2:1], issue_r};
      done_r  <= valid_r[PIPE_STAGES-1] && (index_r[PIPE_STAGES-1] == index_t'(MAX_TARGETS - 1));
    end
  end

  // Stage 1: own priority
  always_ff @(posedge i_clk) begin
    index_r[1] <= issue_index_r;
    own_priority_r <= priority_r[issue_index_r];
  end

  // Stage 2: targets ranked ahead, ties go to the lower index
  always_ff @(posedge i_clk) begin
    index_r[2] <= index_r[1];
    for (int other = 0; other < MAX_TARGETS; other++) begin
      ahead_r[other] <= (7'(other) < i_targets)
          && ((priority_r[other] > own_priority_r)
              || ((priority_r[other] == own_priority_r) && (index_t'(other) < index_r[1])));
    end
  end

  // Stage 3: group counts
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      partial[group] = '0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        partial[group] = partial[group] + PARTIAL_W'(ahead_r[group*GROUP_SIZE+member]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    index_r[3] <= index_r[2];
    partial_r  <= partial;
  end

  // Stage 4: rank
  always_comb begin
    rank_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      rank_sum = rank_sum + RANK_W'(partial_r[group]);
    end
  end

  always_ff @(posedge i_clk) begin
    index_r[4] <= index_r[3];
    rank_r <= rank_sum;
  end

  // ===========================================================================
  // Order table
  // ===========================================================================

  logic [               1:0][MAX_TARGETS-1:0][TARGET_INDEX_W-1:0] order_r;
  logic [TARGET_INDEX_W-1:0]                                      order_rd_r;
  logic                                                           write_order;

  assign write_order = valid_r[PIPE_STAGES-1] && ({1'b0, index_r[PIPE_STAGES-1]} < i_targets);

  always_ff @(posedge i_clk) begin
    if (write_order) begin
      order_r[i_load_bank][rank_r[TARGET_INDEX_W-1:0]] <= index_r[PIPE_STAGES-1];
    end
    order_rd_r <= order_r[i_order_rd_bank][i_order_rd_index];
  end

  assign o_order_rd_target = order_rd_r;
  assign o_busy = issue_r || (valid_r != '0);
  assign o_done = done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rank_in_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    write_order |-> ({1'b0, rank_r} < {1'b0, i_targets})
  );

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_targets_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |=> $stable(
      i_targets
  ) && $stable(
      i_load_bank
  ));
`endif

endmodule

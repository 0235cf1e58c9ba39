// =============================================================================
// group_props.sv : grouper conservation, slot keys and set queue use
// =============================================================================

module prt_group_props
  import prt_pkg::*;
#(
    parameter int LANES_IN  = 2,
    parameter int KEY_EXT_W = BETA_W + CROSS_W + 1
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_setq_rd_en,
    input logic [         1:0]                  state_r,
    input logic [         1:0]                  drain_r,
    input logic                                 clear,
    input logic                                 drain_done,
    input logic                                 write_en,
    input logic                                 commit,
    input logic                                 queue_full,
    input logic [LANES_IN-1:0]                  in_valid_r,
    input logic [LANES_IN-1:0][DELAY_INT_W-1:0] in_delay_r,
    input logic [LANES_IN-1:0][     BETA_W-1:0] in_beta_ref_r,
    input logic [LANES_IN-1:0][    CROSS_W-1:0] in_crossing_r,
    input logic [LANES_IN-1:0]                  in_down_r,
    input logic [LANES_IN-1:0]                  match_enable,
    input logic [LANES_IN-1:0][TAP_INDEX_W-1:0] match_slot,
    input logic [LANES_IN-1:0]                  match_drop,
    input logic [    TAPS-1:0]                  tag_valid,
    input logic [    TAPS-1:0][TAP_DELAY_W-1:0] tag,
    input logic [    TAPS-1:0][  KEY_EXT_W-1:0] tag_key,
    input logic [        11:0]                  contributions_r,
    input logic [        11:0]                  dropped_r,
    input logic [LANES_IN-1:0]                  match_valid,
    input logic [LANES_IN-1:0][DELAY_INT_W-1:0] match_delay,
    input logic [LANES_IN-1:0][  KEY_EXT_W-1:0] match_key,
    input logic [LANES_IN-1:0][DELAY_INT_W-1:0] match_s2_delay,
    input logic [LANES_IN-1:0][  KEY_EXT_W-1:0] match_s2_key
);

  localparam logic [1:0] ST_COLLECT = 2'd1;
  localparam logic [1:0] ST_DRAIN = 2'd2;

  function automatic logic [11:0] add_saturate(input logic [11:0] count,
                                               input logic [1:0] increment);
    logic [12:0] sum;
    sum = 13'(count) + 13'(increment);
    return sum[12] ? '1 : sum[11:0];
  endfunction

  // ===========================================================================
  // Contributions in flight and totals since the set began
  // ===========================================================================

  // The match result is registered twice after the input register
  logic [LANES_IN-1:0]                  valid1_r;
  logic [LANES_IN-1:0]                  valid2_r;
  logic [LANES_IN-1:0][TAP_DELAY_W-1:0] delay1_r;
  logic [LANES_IN-1:0][TAP_DELAY_W-1:0] delay2_r;
  logic [LANES_IN-1:0][  KEY_EXT_W-1:0] key1_r;
  logic [LANES_IN-1:0][  KEY_EXT_W-1:0] key2_r;
  logic [        11:0]                  received_r;
  logic [        11:0]                  accumulated_r;
  logic [        11:0]                  dropped_total_r;
  logic [        11:0]                  received_count_r;
  logic [        11:0]                  dropped_count_r;
  logic [        11:0]                  in_flight;
  logic                                 quiet;
  logic                                 aligned;
  logic [LANES_IN-1:0]                  one_outcome;
  logic [LANES_IN-1:0]                  right_slot;
  logic                                 tags_unique;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= '0;
      valid2_r <= '0;
    end else begin
      valid1_r <= in_valid_r;
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      delay1_r[lane] <= in_delay_r[lane][TAP_DELAY_W-1:0];
      key1_r[lane]   <= {in_beta_ref_r[lane], in_crossing_r[lane], in_down_r[lane]};
    end
    delay2_r <= delay1_r;
    key2_r   <= key1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      received_r      <= '0;
      accumulated_r   <= '0;
      dropped_total_r <= '0;
    end else begin
      received_r      <= received_r + 12'(in_valid_r[0]) + 12'(in_valid_r[1]);
      accumulated_r   <= accumulated_r + 12'(match_enable[0]) + 12'(match_enable[1]);
      dropped_total_r <= dropped_total_r + 12'(match_drop[0]) + 12'(match_drop[1]);
    end
  end

  // Header counts saturate, as every count of the block does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      received_count_r <= '0;
      dropped_count_r  <= '0;
    end else begin
      received_count_r <= add_saturate(received_count_r, 2'(in_valid_r[0]) + 2'(in_valid_r[1]));
      dropped_count_r  <= add_saturate(dropped_count_r, 2'(match_drop[0]) + 2'(match_drop[1]));
    end
  end

  // The pipeline empties one stage a clock of the drain and stays empty
  // between sets. This ties the long idle and write phases to the pipeline
  // in the inductive proofs.
  logic [2:0] empty_stages;

  always_comb begin
    unique case (state_r)
      ST_COLLECT: empty_stages = 3'd0;
      ST_DRAIN:   empty_stages = 3'(drain_r);
      default:    empty_stages = 3'd3;
    endcase
    quiet = ((empty_stages < 3'd1) || (in_valid_r == '0))
            && ((empty_stages < 3'd2) || (valid1_r == '0))
            && ((empty_stages < 3'd3)
                || ((valid2_r == '0) && (match_enable == '0) && (match_drop == '0)));
  end

  // The copies here follow the match registers of the same stage. Keys are
  // compared for valid lanes only, because a reset leaves them as they are.
  always_comb begin
    aligned = (valid1_r == match_valid);
    for (int lane = 0; lane < LANES_IN; lane++) begin
      if (valid1_r[lane] && ((delay1_r[lane] != match_delay[lane][TAP_DELAY_W-1:0])
                             || (key1_r[lane] != match_key[lane]))) begin
        aligned = 1'b0;
      end
      if (valid2_r[lane] && ((delay2_r[lane] != match_s2_delay[lane][TAP_DELAY_W-1:0])
                             || (key2_r[lane] != match_s2_key[lane]))) begin
        aligned = 1'b0;
      end
    end
  end

  // Counted in, not yet out
  assign in_flight = 12'(valid1_r[0]) + 12'(valid1_r[1]) + 12'(valid2_r[0]) + 12'(valid2_r[1]);

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      one_outcome[lane] = ((match_enable[lane] || match_drop[lane]) == valid2_r[lane])
                          && !(match_enable[lane] && match_drop[lane]);
      right_slot[lane] = !match_enable[lane]
                         || (tag_valid[match_slot[lane]] && (tag[match_slot[lane]] == delay2_r[lane])
                             && (tag_key[match_slot[lane]] == key2_r[lane]));
    end
    tags_unique = 1'b1;
    for (int first = 0; first < TAPS; first++) begin
      for (int second = first + 1; second < TAPS; second++) begin
        if (tag_valid[first] && tag_valid[second] && (tag[first] == tag[second])
            && (tag_key[first] == tag_key[second])) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_quiet : assert (quiet);
      a_aligned : assert (aligned);
`ifdef GROUP_RESULTS
      a_right_slot : assert (&right_slot);
`endif
`ifdef GROUP_COUNTS
      a_one_outcome : assert (&one_outcome);
      a_in_flight : assert (received_r == accumulated_r + dropped_total_r + in_flight);
      a_conserved : assert (!drain_done || (received_r == accumulated_r + dropped_total_r));
      a_drops_counted : assert (dropped_r == dropped_count_r);
      a_received_counted : assert (contributions_r == received_count_r);
`endif
`ifdef GROUP_QUEUE
      a_port_exclusive : assert (!(write_en && i_setq_rd_en));
      a_no_overflow : assert (!write_en || !queue_full);
`endif
      c_slots_full_drop : cover (match_drop[0] && (&tag_valid) && !clear);
    end
  end
`else
  a_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet);

  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aligned);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &one_outcome);

  a_right_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &right_slot);

  a_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tags_unique);

  a_in_flight :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    received_r == accumulated_r + dropped_total_r + in_flight
  );

  a_conserved :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    drain_done |-> received_r == accumulated_r + dropped_total_r
  );

  a_drops_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dropped_r == dropped_count_r);

  a_received_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) contributions_r == received_count_r);

  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_en && i_setq_rd_en));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en |-> !queue_full);

  c_slots_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) match_drop[0] && (&tag_valid));
`endif

endmodule

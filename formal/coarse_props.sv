// =============================================================================
// coarse_props.sv : coarse delay release order and marker properties
// =============================================================================

module prt_coarse_props
  import prt_pkg::*;
#(
    parameter int TAG_COUNT_W = 4
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input pulse_cmd_t                    i_tag,
    input logic                          tag_push_ready,
    input logic                          release_now,
    input pulse_info_t                   release_info,
    input logic                          release_empty,
    input marker_t                       o_marker,
    input logic        [TAG_COUNT_W-1:0] tag_count
);

  // Tags are numbered from zero after reset by the harness, so release k and
  // marker k must carry pulse k
  localparam int MARKER_WAIT_MAX = 6;

  // ===========================================================================
  // Counts since reset
  // ===========================================================================

  logic [PULSE_W-1:0] pushed_r;
  logic [PULSE_W-1:0] released_r;
  logic [PULSE_W-1:0] marked_r;
  logic [        2:0] marker_wait_r;
  logic               marker_owed;

  assign marker_owed = (released_r != marked_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r      <= '0;
      released_r    <= '0;
      marked_r      <= '0;
      marker_wait_r <= '0;
    end else begin
      pushed_r   <= pushed_r + PULSE_W'(i_tag.valid && tag_push_ready);
      released_r <= released_r + PULSE_W'(release_now);
      marked_r   <= marked_r + PULSE_W'(o_marker.valid);
      if (release_now || !marker_owed || o_marker.valid) begin
        marker_wait_r <= '0;
      end else if (marker_wait_r != '1) begin
        marker_wait_r <= marker_wait_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_tag_room : assert (!i_tag.valid || tag_push_ready);
      a_tags_kept : assert (pushed_r == released_r + PULSE_W'(tag_count));
      a_release_order : assert (!release_now || (release_info.pulse == released_r));
      a_marker_order : assert (!o_marker.valid || (o_marker.info.pulse == marked_r));
      a_marker_after_release : assert (PULSE_W'(released_r - marked_r) <= PULSE_W'(1));
      a_marker_in_time : assert (int'(marker_wait_r) < MARKER_WAIT_MAX);
      c_empty_marker : cover (o_marker.valid && (marked_r == PULSE_W'(1)));
      c_two_queued : cover (release_now && (tag_count == TAG_COUNT_W'(2)));
    end
  end
`else
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.valid |-> tag_push_ready);

  a_tags_kept :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    pushed_r == released_r + PULSE_W'(tag_count)
  );

  a_release_order :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    release_now |-> release_info.pulse == released_r
  );

  a_marker_order :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_marker.valid |-> o_marker.info.pulse == marked_r
  );

  a_marker_after_release :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    PULSE_W'(released_r - marked_r) <= PULSE_W'(1)
  );

  a_marker_in_time :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    release_now |-> ##[1:MARKER_WAIT_MAX] o_marker.valid
  );
`endif

endmodule

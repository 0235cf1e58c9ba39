// =============================================================================
// prt_status_cover.sv : status record cover points
// =============================================================================

module prt_status_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rotated_report,
    input logic i_record,
    input logic i_record_coef_sat,
    input logic i_hold_flushed,
    input logic i_two_held
);

  logic pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (i_rotated_report) begin
      pending_r <= 1'b1;
    end else if (i_record) begin
      pending_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  status_rotated_report :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rotated_report);
  status_record_rotated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_record && pending_r
                  && i_record_coef_sat);
  status_hold_flushed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_flushed);
  status_two_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_two_held);

endmodule

bind prt_status prt_status_cover status_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_rotated_report (i_rotator_report.valid && i_rotator_report.saturations != '0),
    .i_record         (o_record_valid),
    .i_record_coef_sat(o_record.coef_saturations != '0),
    .i_hold_flushed   (hold_valid_r[0] && flush_r),
    .i_two_held       (hold_valid_r[0] && hold_valid_r[1])
);

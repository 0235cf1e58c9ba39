// =============================================================================
// spare_props.sv : window bank access properties of the spare slots
// =============================================================================

module prt_spare_props
  import prt_taps_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic [FRAME_PHASE_W-1:0] i_phase,
    input logic [              1:0] bank_write,
    input logic [              1:0] bank_read,
    input logic [              1:0] bank_spare,
    input logic                     spare_en_r,
    input logic                     spare_bank_r
);

  // Free phases of each bank at the access
  localparam logic [FRAME_PHASE_W-1:0] EVEN_FREE_FIRST = FRAME_PHASE_W'(WORD_GROUPS + 1);
  localparam logic [FRAME_PHASE_W-1:0] ODD_FREE_FIRST = FRAME_PHASE_W'(1);
  localparam logic [FRAME_PHASE_W-1:0] ODD_FREE_LAST = FRAME_PHASE_W'(WORD_GROUPS - 1);

  logic free_phase;

  assign free_phase = spare_bank_r ? ((i_phase >= ODD_FREE_FIRST) && (i_phase <= ODD_FREE_LAST))
                                   : (i_phase >= EVEN_FREE_FIRST);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_spare_no_write_even : assert (!(bank_spare[0] && bank_write[0]));
      a_spare_no_write_odd : assert (!(bank_spare[1] && bank_write[1]));
      a_spare_no_main_even : assert (!(bank_spare[0] && bank_read[0]));
      a_spare_no_main_odd : assert (!(bank_spare[1] && bank_read[1]));
      a_write_no_main_even : assert (!(bank_write[0] && bank_read[0]));
      a_write_no_main_odd : assert (!(bank_write[1] && bank_read[1]));
      a_spare_free_phase : assert (!spare_en_r || free_phase);
      c_spare_even : cover (bank_spare[0] && bank_read[1]);
      c_spare_odd : cover (bank_spare[1] && bank_read[0]);
    end
  end
`else
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_spare_no_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_spare[bank] && bank_write[bank]));

    a_spare_no_main :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_spare[bank] && bank_read[bank]));

    a_write_no_main :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_write[bank] && bank_read[bank]));
  end

  a_spare_free_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_en_r |-> free_phase);
`endif

endmodule

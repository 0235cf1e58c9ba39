// =============================================================================
// fv_tap_rotator.sv : coefficient rotator abstraction with free outputs
// =============================================================================

// Proofs of the tap switch read this in place of the rotator. No property
// reads its coefficients or reports, so its outputs are left free, and the
// step properties assume of its step outputs only what the rotator
// specification promises. In
// simulation the file is empty and the RTL rotator runs.
`ifdef FORMAL
module prt_tap_rotator
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int CHANNELS = channels(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_load,
    input logic                            i_cw,
    input logic signed [TRIG_OFFSET_W-1:0] i_offset,
    input logic                            i_found,
    input logic        [        CPI_W-1:0] i_cpi,
    input logic        [       GATE_W-1:0] i_gate_width,
    input logic        [      EARLY_W-1:0] i_early,
    input slot_t       [    COPY_TAPS-1:0] i_slot,

    input logic i_close,
    input logic i_cancel,
    input logic i_cancel_soon,

    output logic  [COPY_TAPS-1:0]               o_write,
    output coef_t [COPY_TAPS-1:0][CHANNELS-1:0] o_w0,
    output coef_t [COPY_TAPS-1:0][CHANNELS-1:0] o_w1,

    output logic            [ROT_SAT_W-1:0] o_saturations,
    output rotator_report_t                 o_report,
    output logic                            o_busy,

    output logic [COPY_TAPS-1:0]                  o_write_pending,
    output logic                                  o_step_valid,
    output logic [COPY_TAPS-1:0]                  o_step,
    output logic [COPY_TAPS-1:0]                  o_step_off,
    output logic [COPY_TAPS-1:0][TAP_DELAY_W-1:0] o_step_delay
);

  logic unused_inputs;

  assign unused_inputs = ^{i_clk, i_rst_n, i_load, i_cw, i_offset, i_found, i_cpi, i_gate_width, i_early,
                           i_slot, i_close, i_cancel, i_cancel_soon};

endmodule
`endif

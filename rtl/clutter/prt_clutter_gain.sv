// =============================================================================
// prt_clutter_gain.sv : drive of the independent part, per bank
// =============================================================================

module prt_clutter_gain
  import prt_pkg::*;
#(
    parameter int OWN_DRIVE_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the AR(2) coefficients and the drive are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scene_t [1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [OWN_DRIVE_W-1:0] o_own_drive[2]
);

  // Unit power gain in 2^-16, and the clamp of the AR(2) power gain
  localparam int GAIN_W = 33;
  localparam logic [GAIN_W-1:0] GAIN_MAX = GAIN_W'(64'd1 << 32);
  localparam int UNITY = 16384;
  localparam int TERM_W = 17;
  localparam int SQUARE_W = 2 * TERM_W;
  localparam int DENOM_W = 49;
  localparam int REM_W = DENOM_W + 1;
  localparam int NUM_SHIFT = 44;
  localparam int QUOTIENT_BITS = 33;
  localparam int STEP_W = $clog2(QUOTIENT_BITS + 1);
  localparam int ROOT_W = 17;
  localparam int RADICAND_W = 2 * ROOT_W;
  localparam int ROOT_SHIFT = 8;
  localparam int PRODUCT_W = ROOT_W + 16;

  typedef enum logic [3:0] {
    STATE_LOAD,
    STATE_SQUARE,
    STATE_POLE,
    STATE_PARTIAL,
    STATE_DENOM,
    STATE_DIVIDE,
    STATE_CLAMP,
    STATE_ROOT,
    STATE_ROOT_WAIT,
    STATE_SCALE,
    STATE_STORE
  } state_e;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // One bank at a time, about 60 clocks each, because the factors change
  // only with a descriptor load and no throughput is needed
  state_e                        state_r;
  logic                          bank_r;
  logic signed [     TERM_W-1:0] a1_r;
  logic signed [     TERM_W-1:0] upper_r;
  logic signed [     TERM_W-1:0] lower_r;
  logic        [           15:0] drive_r;
  logic signed [   SQUARE_W-1:0] upper_square_r;
  logic signed [   SQUARE_W-1:0] a1_square_r;
  logic signed [   SQUARE_W-1:0] pole_r;
  logic                          unstable_r;
  logic        [    DENOM_W-1:0] partial_low_r;
  logic        [    DENOM_W-1:0] partial_high_r;
  logic        [    DENOM_W-1:0] denom_r;
  logic        [      REM_W-1:0] remainder_r;
  logic        [     GAIN_W-1:0] quotient_r;
  logic        [     STEP_W-1:0] step_r;
  logic        [     GAIN_W-1:0] gain_r;
  logic        [     ROOT_W-1:0] root_r;
  logic        [OWN_DRIVE_W-1:0] scaled_r;
  logic        [OWN_DRIVE_W-1:0] own_drive_r       [2];
  logic                          root_valid;
  logic        [     ROOT_W-1:0] root;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          root_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      REM_W-1:0] trial;
  logic        [      REM_W-1:0] shifted_remainder;

  assign shifted_remainder = {remainder_r[REM_W-2:0], 1'b0};
  assign trial = shifted_remainder - REM_W'(denom_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_LOAD;
      bank_r  <= 1'b0;
    end else begin
      case (state_r)
        STATE_LOAD:    state_r <= STATE_SQUARE;
        STATE_SQUARE:  state_r <= STATE_POLE;
        STATE_POLE:    state_r <= STATE_PARTIAL;
        STATE_PARTIAL: state_r <= STATE_DENOM;
        STATE_DENOM:   state_r <= STATE_DIVIDE;
        STATE_DIVIDE: begin
          if (step_r == STEP_W'(QUOTIENT_BITS)) begin
            state_r <= STATE_CLAMP;
          end
        end
        STATE_CLAMP:   state_r <= STATE_ROOT;
        STATE_ROOT:    state_r <= STATE_ROOT_WAIT;
        STATE_ROOT_WAIT: begin
          if (root_valid) begin
            state_r <= STATE_SCALE;
          end
        end
        STATE_SCALE:   state_r <= STATE_STORE;
        default: begin
          state_r <= STATE_LOAD;
          bank_r  <= !bank_r;
        end
      endcase
    end
  end

  // ===========================================================================
  // Power gain (1 - a2) / ((1 + a2) ((1 - a2)^2 - a1^2))
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    case (state_r)
      STATE_LOAD: begin
        a1_r    <= TERM_W'(i_scene[bank_r].clutter_a1);
        upper_r <= TERM_W'(UNITY) - TERM_W'(i_scene[bank_r].clutter_a2);
        lower_r <= TERM_W'(UNITY) + TERM_W'(i_scene[bank_r].clutter_a2);
        drive_r <= i_scene[bank_r].clutter_drive;
      end

      STATE_SQUARE: begin
        upper_square_r <= upper_r * upper_r;
        a1_square_r    <= a1_r * a1_r;
      end

      STATE_POLE: begin
        pole_r <= upper_square_r - a1_square_r;
        unstable_r <= (upper_r <= 0) || (lower_r <= 0);
      end

      STATE_PARTIAL: begin
        unstable_r <= unstable_r || (pole_r <= 0);
        partial_low_r <= DENOM_W'($unsigned(lower_r) * pole_r[15:0]);
        partial_high_r <= DENOM_W'($unsigned(lower_r) * pole_r[SQUARE_W-1:16]);
      end

      STATE_DENOM: begin
        denom_r <= (partial_high_r << 16) + partial_low_r;
        remainder_r <= REM_W'($unsigned(upper_r)) << (NUM_SHIFT - QUOTIENT_BITS);
        quotient_r <= '0;
        step_r <= '0;
      end

      // The numerator bits below the shift are zero, so only the
      // remainder shifts in
      STATE_DIVIDE: begin
        if (step_r == '0) begin
          unstable_r <= unstable_r || (remainder_r >= REM_W'(denom_r));
        end else begin
          quotient_r  <= {quotient_r[GAIN_W-2:0], !trial[REM_W-1]};
          remainder_r <= trial[REM_W-1] ? shifted_remainder : trial;
        end
        step_r <= step_r + 1'b1;
      end

      STATE_CLAMP: begin
        gain_r <= (unstable_r || (quotient_r > GAIN_MAX)) ? GAIN_MAX : quotient_r;
      end

      STATE_ROOT_WAIT: begin
        if (root_valid) begin
          root_r <= root;
        end
      end

      STATE_SCALE: begin
        scaled_r <= OWN_DRIVE_W'((PRODUCT_W'(root_r) * PRODUCT_W'(drive_r)) >> ROOT_SHIFT);
      end

      STATE_STORE: begin
        own_drive_r[bank_r] <= scaled_r;
      end

      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Square root
  // ===========================================================================

  prt_sqrt #(
      .IN_W (RADICAND_W),
      .TAG_W(1),
      .OUT_W(ROOT_W)
  ) u_sqrt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (state_r == STATE_ROOT),
      .i_radicand(RADICAND_W'(gain_r)),
      .i_tag     (1'b0),
      .o_valid   (root_valid),
      .o_root    (root),
      .o_tag     (root_tag)
  );

  assign o_own_drive = own_drive_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_gain_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_ROOT_WAIT |-> gain_r <= GAIN_MAX);

  a_root_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_ROOT |=> ##[0:ROOT_W+1] root_valid);
`endif

endmodule

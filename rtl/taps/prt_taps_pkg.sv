// =============================================================================
// prt_taps_pkg.sv : tap bank constants and types
// =============================================================================

package prt_taps_pkg;

  import prt_pkg::*;

  // ===========================================================================
  // Window words and copies
  // ===========================================================================

  localparam int WORD_GROUPS = 8;
  localparam int WORD_SLOT_W = 3;
  localparam int COPY_TAPS = 8;
  localparam int MAX_COPIES = TAPS / COPY_TAPS;
  localparam int COPY_TAP_W = 3;
  localparam int FRAME_CLOCKS = 16;
  localparam int FRAME_PHASE_W = $clog2(FRAME_CLOCKS);

  // Largest lag is 128 words, so one word beyond the 2,048-clock window
  localparam int BANK_WORDS = 129;
  localparam int BANK_ADDR_W = 8;

  localparam int WORD_INDEX_W = 10;
  localparam int GROUP_INDEX_W = WORD_INDEX_W + WORD_SLOT_W;
  localparam int GROUP_DELAY_W = 11;
  localparam int LANE_OFFSET_W = 2;
  localparam int LAG_W = 8;
  localparam int AGE_W = 12;
  localparam int BUFFER_WORDS = 3;
  localparam int BUFFER_PTR_W = 2;

  // ===========================================================================
  // Pipeline, in clocks after the group is on i_data
  // ===========================================================================

  localparam int WRITE_STAGE = 9;
  localparam int RESTART_STAGE = 1;
  localparam int DATAPATH_STAGES = 12;
  localparam int READ_STAGE = LAT_TAPS - DATAPATH_STAGES;
  localparam int SWITCH_STAGE = READ_STAGE + 1;

  // The shadow is freed two clocks after the switch, which keeps its port
  // timing from before the tree input and join registers
  localparam int RELEASE_STAGE = SWITCH_STAGE + 2;
  localparam int MARKER_STAGES = LAT_TAPS;

  // A broadcast word is in the buffers one clock after its write, and a
  // read word three clocks after its slot
  localparam int BROADCAST_READY = WRITE_STAGE + 1;
  localparam int READ_READY = WRITE_STAGE + 4;

  // Group delays up to this take every word from the broadcast
  localparam int BROADCAST_MAX_DELAY = FRAME_CLOCKS - 1 + BROADCAST_READY - READ_STAGE;
  localparam int LAG_BIAS = READ_STAGE - READ_READY;

  localparam int MARKER_SPACING_MIN = 32;
  localparam int CLEAR_GROUPS = 2 * BANK_WORDS * WORD_GROUPS + 2 * WORD_GROUPS;
  localparam int CLEAR_W = 12;

  // ===========================================================================
  // Continuous-wave switch
  // ===========================================================================

  // Lead start, main lag change and buffer exchange, in clocks from the
  // lead start; the marker comes LEAD_TO_MARKER clocks after it
  localparam int LEAD_TO_MARKER = CW_LEAD_CLOCKS - READ_STAGE;
  localparam int MAIN_SWITCH_STAGE = 10;
  localparam int LEAD_MAIN_SWITCH = LEAD_TO_MARKER + MAIN_SWITCH_STAGE - 1;
  localparam int LEAD_SWAP = CW_LEAD_CLOCKS - 1;
  localparam int LEAD_COUNT_W = 6;
  localparam int NOTICE_SETUP_CLOCKS = 2;

  localparam int NOTICE_DEPTH = 8;
  localparam int LEAD_TIME_W = 18;

  // ===========================================================================
  // Integer-delay steps
  // ===========================================================================

  // The rotators decide an instant one clock before its lead starts, and a
  // step ends with the coefficient switch two clocks after the exchange. The
  // step update of a tap is written in the last four clocks, its segment's
  // first group lying up to three groups before the step group.
  localparam int STEP_DECISION_CLOCKS = LEAD_TO_MARKER + 1;
  localparam int STEP_COEF_SWITCH = LEAD_SWAP + 2;
  localparam int STEP_PENDING_FIRST = STEP_COEF_SWITCH - 3;

  // A step's main slots take the new delay one clock later than a CW
  // switch's, so every lead start up to STEP_HOLD_LAST clocks after the
  // step's own is known in time to stop them, and such a lead holds the step
  localparam int STEP_MAIN_SWITCH = LEAD_MAIN_SWITCH + 1;
  localparam int STEP_HOLD_LAST = STEP_MAIN_SWITCH + NOTICE_SETUP_CLOCKS;
  localparam int DROPPED_MAX = 2 ** MEMBERS_W - 1;

  // Frame phase and number of the spare schedule, counted at the access
  localparam int SPARE_FRAMES = 8;
  localparam int SPARE_PHASE_W = FRAME_PHASE_W + $clog2(SPARE_FRAMES);
  localparam int BUFFERS = 2;

  // ===========================================================================
  // Arithmetic widths
  // ===========================================================================

  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int PART_W = PRODUCT_W + 1;
  localparam int TAP_SUM_W = PART_W + 1;

  // ===========================================================================
  // Coefficient rotator
  // ===========================================================================

  // Segment a of a tap is written in clock load + ROT_LEAD + a, the clock
  // before group a reaches the product stage, and leaves the lane pipeline
  // ROT_DEPTH clocks after its issue
  localparam int ROT_LEAD = SWITCH_STAGE - RESTART_STAGE;
  localparam int ROT_DEPTH = 10;
  localparam int ROT_LANES = 2;
  localparam int LANE_TAPS = COPY_TAPS / ROT_LANES;
  localparam int LANE_TAP_W = 2;

  // Copies of the invert tap select in each channel, one for the real and
  // one for the imaginary parts of the result
  localparam int INVERT_COPIES = 2;

  // Segment starts, saturating with the pulse group at 65,535
  localparam int SEGMENT_W = 18;
  localparam int SEGMENT_LAST = 65535;
  localparam int WINDOW_SEGMENTS = 2048;

  localparam int LOCAL_W = 19;
  localparam int THETA_W = 24;
  localparam int SINE_INDEX_W = 10;
  localparam int SINE_FRAC_W = THETA_W - SINE_INDEX_W;
  localparam int SINE_W = 22;
  localparam int ANGLE_STEP_W = 25;
  localparam int OPERAND_W = 24;
  localparam int ROTATED_W = 23;
  localparam int MPI_W = 25;
  localparam int MOMENT_TERM_W = 32;
  localparam int PHASE_TERM_W = 27;

  localparam int ROT_SAT_W = 7;
  localparam int REPORT_SAT_W = 16;

  // Integer-delay steps of the rotator: the scene's early window, the
  // per-tap time origin and the accumulator of the delay drift
  localparam int EARLY_W = $clog2(EARLY_MAX_CLOCKS + 1);
  localparam int ORIGIN_W = LOCAL_W + 2;
  localparam int DRIFT_W = 26;
  localparam int DRIFT_SUM_W = ALPHA_W;
  localparam int INSTANT_W = 5;
  localparam int INSTANT_GROUP_W = 18;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef group_t [WORD_GROUPS-1:0] word_t;

  // Base coefficient of a rotator tap, in the operand unit 2^-21
  typedef struct packed {
    logic signed [OPERAND_W-1:0] im;
    logic signed [OPERAND_W-1:0] re;
  } base_coef_t;

  typedef cplx16_t [LANES-1:0] lanes_t;

  typedef struct packed {
    logic signed [TAP_SUM_W-1:0] im;
    logic signed [TAP_SUM_W-1:0] re;
  } cplx_tap_t;

  typedef cplx_tap_t [LANES-1:0] tap_lanes_t;

  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [COPY_TAP_W-1:0] tap;
  } spare_owner_t;

  typedef struct packed {
    logic [GROUP_DELAY_W-1:0] group_delay;
    logic [LANE_OFFSET_W-1:0] lane_offset;
    logic                     broadcast;
    logic [LAG_W-1:0]         lag;
  } tap_delay_t;

endpackage

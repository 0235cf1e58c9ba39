// =============================================================================
// prt_pkg.sv : Potto-RTS shared types, formats and constants
// =============================================================================

package prt_pkg;

  // ===========================================================================
  // Builds
  // ===========================================================================

  typedef enum logic {
    BUILD_W = 1'b0,
    BUILD_M = 1'b1
  } build_e;

  localparam int LANES = 4;
  localparam int MAX_CHANNELS = 4;
  localparam int SAMPLE_W = 16;
  localparam int GROUP_W = LANES * 2 * SAMPLE_W;

  function automatic int channels(build_e build);
    return (build == BUILD_W) ? 1 : 4;
  endfunction

  function automatic int samples_per_clock(build_e build);
    return (build == BUILD_W) ? 4 : 1;
  endfunction

  // Largest tap delay in samples: the window less the interpolation sample
  function automatic int tap_delay_max(build_e build);
    return (build == BUILD_W) ? 8190 : 2046;
  endfunction

  // ===========================================================================
  // Timing limits, in clocks
  // ===========================================================================

  localparam int PRI_MIN_CLOCKS = 3840;
  localparam int PRI_MAX_CLOCKS = 38400;
  localparam int CPI_MAX_PULSES = 1024;
  localparam int EARLY_MAX_CLOCKS = 384;
  localparam int LATE_MAX_CLOCKS = 16;
  localparam int COARSE_MAX_CLOCKS = 16384;
  localparam int WINDOW_CLOCKS = 2048;
  localparam int GLITCH_MAX_CLOCKS = 8;
  localparam int SYNC_STAGES = 3;

  // Trigger synchronizer, longest glitch filter and longest late window
  localparam int ALIGN_CLOCKS = SYNC_STAGES + GLITCH_MAX_CLOCKS + LATE_MAX_CLOCKS;

  // Quiet gap after every receive window: prefetch re-prime and AGC gain
  localparam int GUARD_CLOCKS = 64;

  // Scene path: fixed pipeline overhead beyond the streaming clocks
  localparam int UPDATE_OVERHEAD_CLOCKS = 256;
  localparam int UPDATE_TARGET_CLOCKS = 2600;

  // ===========================================================================
  // Latency budget, in clocks, input port to output port at zero delay
  // ===========================================================================

  localparam int LAT_INGRESS = ALIGN_CLOCKS + 3;
  localparam int LAT_COARSE = 6;
  localparam int LAT_TAPS = 26;
  localparam int LAT_AGC = 10;
  localparam int LATENCY_CLOCKS = LAT_INGRESS + LAT_COARSE + LAT_TAPS + LAT_AGC;
  localparam int LATENCY_MAX_CLOCKS = 80;

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int PULSE_W = 16;
  localparam int CPI_W = 16;
  localparam int CPI_LEN_W = 11;
  localparam int PRI_W = 16;
  localparam int COARSE_W = 15;
  localparam int GATE_W = 16;
  localparam int TAP_DELAY_W = 13;
  localparam int DELAY_INT_W = 18;
  localparam int DELAY_FRAC_W = 16;
  localparam int POS_W = 40;
  localparam int POS_FRAC_W = 20;
  localparam int VEL_W = 24;
  localparam int RANGE_W = 34;
  localparam int PHASE_W = 24;
  localparam int ANGLE_W = 16;
  localparam int KPHASE_W = 40;
  localparam int KDELAY_W = 40;
  localparam int CONTRIB_W = 18;
  localparam int COEF_W = 18;
  localparam int COEF_FRAC_W = 17;
  localparam int TREE_W = 41;
  localparam int GAIN_SHIFT_W = 6;
  localparam int GAIN_FINE_W = 16;
  localparam int TAPS = 32;
  localparam int TAP_INDEX_W = 5;
  localparam int SET_QUEUE_DEPTH = 8;
  localparam int TAG_FIFO_DEPTH = 8;
  localparam int SETS_IN_FLIGHT_MAX = 7;
  localparam int SCAT_CREDITS = 16;

  // Intra-pulse Doppler
  localparam int RATE_W = 32;
  localparam int ALPHA_W = 30;
  localparam int BETA_W = 28;
  localparam int MOMENT_W = 32;
  localparam int BIN_SHIFT_W = 5;
  localparam int BIN_SHIFT_MAX = 16;
  localparam int BETA_OFFSET_W = 16;

  // Integer-delay steps: instants every STEP_SAMPLES of local time plus tap
  // delay, crossing index of a key, NONE for a member that does not cross
  localparam int STEP_SAMPLES = 16384;
  localparam int STEP_SAMPLES_W = 14;
  localparam int CROSS_W = 4;
  localparam logic [CROSS_W-1:0] CROSS_NONE = 4'hF;
  localparam int STEP_COUNT_W = 3;
  localparam int FRAC_KEY_W = DELAY_FRAC_W + 2;
  localparam int MEMBERS_W = 12;

  // Continuous-wave mode
  localparam int TRIG_OFFSET_W = 10;
  localparam int CW_LEAD_CLOCKS = 48;

  // Notice of an internal update ahead of its reference, more than the lead
  localparam int NOTICE_LEAD_CLOCKS = 144;

  // A trigger-sourced notice is 11 clocks after its reference, or late + 11
  // for a flywheel update, and the lead needs gate_delay + D at least that
  localparam int CW_NOTICE_MIN_CLOCKS = LATE_MAX_CLOCKS + 11;

  // Groups before a CPI-first marker whose peak counts toward its CPI, equal
  // to the depth from a group's arrival to the peak read by the gain update
  localparam int AGC_LEAD_CLOCKS = 14;

  localparam int MAX_TARGETS = 64;
  localparam int MAX_SCATTERERS = 4;
  localparam int MAX_PATHS = 8;
  localparam int MAX_CONTRIBUTIONS = MAX_TARGETS * MAX_SCATTERERS * MAX_PATHS;
  localparam int TARGET_INDEX_W = 6;
  localparam int SCAT_INDEX_W = 8;
  localparam int PATH_INDEX_W = 11;
  localparam int ANTENNA_ENTRIES = 256;
  localparam int CLUTTER_CELLS = 1024;

  // ===========================================================================
  // Samples
  // ===========================================================================

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cplx16_t;

  // Lane k: W sample 4n+k of the channel (lane 0 oldest), M channel k
  typedef cplx16_t [LANES-1:0] group_t;

  typedef struct packed {
    logic signed [TREE_W-1:0] im;
    logic signed [TREE_W-1:0] re;
  } cplx_tree_t;

  typedef cplx_tree_t [LANES-1:0] tree_group_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] im;
    logic signed [COEF_W-1:0] re;
  } coef_t;

  // ===========================================================================
  // Pulses and markers
  // ===========================================================================

  // offset: accepted trigger less its predicted clock, zero for the scene path
  typedef struct packed {
    logic signed [TRIG_OFFSET_W-1:0] offset;
    logic [CPI_W-1:0]   cpi;
    logic [PULSE_W-1:0] pulse;
    logic               bank;
    logic               cpi_first;
    logic               scene_first;
  } pulse_info_t;

  typedef struct packed {
    logic        valid;
    pulse_info_t info;
  } pulse_cmd_t;

  // Notice of an update, in its decision clock: age is the clock count since
  // the update's reference, negative when the notice comes ahead of it
  localparam int NOTICE_AGE_W = 10;

  typedef struct packed {
    logic                           valid;
    logic signed [NOTICE_AGE_W-1:0] age;
    pulse_info_t                    info;
  } notice_t;

  // Travels with the first group of each released pulse
  typedef struct packed {
    logic        valid;
    logic        set_present;
    pulse_info_t info;
  } marker_t;

  // ===========================================================================
  // Coefficient sets
  // ===========================================================================

  typedef struct packed {
    logic signed [MOMENT_W-1:0] im;
    logic signed [MOMENT_W-1:0] re;
  } moment_t;

  // alpha is the delay rate of the slot's first member, members the count of
  // contributions accumulated into the slot, saturating
  typedef struct packed {
    logic                       valid;
    logic [TAP_DELAY_W-1:0]     delay;
    logic [CROSS_W-1:0]         crossing;
    logic signed [ALPHA_W-1:0]  alpha;
    logic [MEMBERS_W-1:0]       members;
    logic signed [BETA_W-1:0]   beta_ref;
    moment_t [MAX_CHANNELS-1:0] b1;
    moment_t [MAX_CHANNELS-1:0] b0;
    moment_t [MAX_CHANNELS-1:0] c;
    coef_t [MAX_CHANNELS-1:0]   w1;
    coef_t [MAX_CHANNELS-1:0]   w0;
  } slot_t;

  typedef struct packed {
    pulse_info_t info;
    logic [11:0] contributions;
    logic [11:0] dropped;
    logic [31:0] dropped_power;
    logic [11:0] coef_saturations;
  } set_header_t;

  // ===========================================================================
  // Scene path records
  // ===========================================================================

  typedef struct packed {
    logic                      valid;
    logic                      last;
    logic [TARGET_INDEX_W-1:0] target;
    logic [1:0]                scatterer;
    logic [3:0]                paths;
    logic                      out_of_range;
    logic [RANGE_W-1:0]        range;
    logic [ANGLE_W-1:0]        look_angle;
    logic signed [17:0]        sin_look;
    logic [15:0]               rcs_amp;
    logic                      swerling;
    logic signed [RATE_W-1:0]  range_rate;
  } scat_rec_t;

  typedef struct packed {
    logic                                   valid;
    logic                                   out_of_window;
    logic [DELAY_INT_W-1:0]                 delay_int;
    logic signed [FRAC_KEY_W-1:0]           delay_frac;
    logic [CROSS_W-1:0]                     crossing;
    logic signed [ALPHA_W-1:0]              alpha;
    logic signed [BETA_W-1:0]               beta;
    logic [MAX_CHANNELS-1:0][CONTRIB_W-1:0] re;
    logic [MAX_CHANNELS-1:0][CONTRIB_W-1:0] im;
  } contrib_t;

  // Amplitude factor m·2^e, with bit 23 of the mantissa set unless zero
  localparam int AMP_MANT_W = 24;
  localparam int AMP_EXP_W = 9;

  typedef struct packed {
    logic                        zero;
    logic signed [AMP_EXP_W-1:0] exponent;
    logic [AMP_MANT_W-1:0]       mantissa;
  } amp_pair_t;

  // ===========================================================================
  // Scene parameters, one copy per bank
  // ===========================================================================

  typedef struct packed {
    logic [31:0]                   scene_id;
    logic [6:0]                    targets;
    logic [PRI_W-1:0]              pri;
    logic [CPI_LEN_W-1:0]          cpi_len;
    logic [8:0]                    early;
    logic [4:0]                    late;
    logic [COARSE_W-1:0]           coarse_delay;
    logic [GATE_W-1:0]             gate_delay;
    logic [GATE_W-1:0]             gate_width;
    logic [GATE_W-1:0]             arm_window;
    logic [KPHASE_W-1:0]           k_phase;
    logic [KDELAY_W-1:0]           k_delay;
    logic [15:0]                   amp_scale;
    logic [15:0]                   path_ratio;
    logic [GAIN_SHIFT_W-1:0]       agc_init_shift;
    logic [GAIN_FINE_W-1:0]        agc_init_fine;
    logic [15:0]                   noise_power;
    logic [MAX_CHANNELS-1:0][15:0] chan_phase;
    logic [31:0]                   swerling_seed;
    logic signed [POS_W-1:0]       platform_x;
    logic signed [POS_W-1:0]       platform_y;
    logic signed [VEL_W-1:0]       platform_vx;
    logic signed [VEL_W-1:0]       platform_vy;
    logic signed [15:0]            clutter_a1;
    logic signed [15:0]            clutter_a2;
    logic [15:0]                   clutter_drive;
    logic [15:0]                   clutter_indep;
    logic [MAX_CHANNELS-1:0][15:0] clutter_phase;
    logic [31:0]                   noise_seed;
    logic [31:0]                   clutter_seed;
    logic                          doppler_enable;
    logic [BIN_SHIFT_W-1:0]        rate_bin_shift;
    logic                          cw_mode;
    logic                          update_internal;
  } scene_t;

  // ===========================================================================
  // Instrument set-up registers
  // ===========================================================================

  typedef enum logic [1:0] {
    AGC_AUTO   = 2'd0,
    AGC_MANUAL = 2'd1,
    AGC_FROZEN = 2'd2
  } agc_mode_e;

  typedef struct packed {
    logic                    enable;
    logic                    gate_envelope;
    logic                    dc_enable;
    logic [3:0]              dc_shift;
    agc_mode_e               agc_mode;
    logic                    noise_enable;
    logic                    clutter_enable;
    logic [3:0]              glitch_len;
    logic [3:0]              missing_limit;
    logic [15:0]             env_high;
    logic [15:0]             env_low;
    logic [15:0]             env_min_width;
    logic [14:0]             agc_target;
    logic [GAIN_SHIFT_W-1:0] agc_manual_shift;
    logic [GAIN_FINE_W-1:0]  agc_manual_fine;
  } ctrl_t;

  // ===========================================================================
  // Error log
  // ===========================================================================

  typedef enum logic [4:0] {
    LOG_NONE          = 5'd0,
    LOG_GLITCH        = 5'd1,
    LOG_EARLY         = 5'd2,
    LOG_MISSING       = 5'd3,
    LOG_LATE          = 5'd4,
    LOG_LOCK_LOST     = 5'd5,
    LOG_OVERRANGE     = 5'd6,
    LOG_GAP           = 5'd7,
    LOG_ENVELOPE_MISS = 5'd8,
    LOG_SET_LATE      = 5'd9,
    LOG_SET_STALE     = 5'd10,
    LOG_DESC_REJECT   = 5'd11,
    LOG_LANE_MISMATCH = 5'd12
  } log_code_e;

  typedef struct packed {
    logic               valid;
    log_code_e          code;
    logic [PULSE_W-1:0] pulse;
    logic [31:0]        info;
  } log_evt_t;

  localparam int LOG_DEPTH = 64;

  typedef enum logic [2:0] {
    LOG_SRC_TIMING  = 3'd0,
    LOG_SRC_INGRESS = 3'd1,
    LOG_SRC_TAPS    = 3'd2,
    LOG_SRC_HOST    = 3'd3
  } log_src_e;

  localparam int LOG_SOURCES = 4;

  // ===========================================================================
  // Descriptor
  // ===========================================================================

  localparam logic [31:0] DESC_MAGIC = 32'h3154_5250;  // "PRT1"
  localparam int DESC_BEAT_BYTES = 16;
  localparam int DESC_HEADER_BEATS = 8;
  localparam int DESC_TARGET_BEATS = 2 * MAX_TARGETS;
  localparam int DESC_SCAT_BEATS = MAX_TARGETS * MAX_SCATTERERS;
  localparam int DESC_PATH_BEATS = MAX_CONTRIBUTIONS / 2;
  localparam int DESC_ANTENNA_BEATS = ANTENNA_ENTRIES / 8;
  localparam int DESC_CLUTTER_BEATS = CLUTTER_CELLS / 8;
  localparam int DESC_TARGET_BASE = DESC_HEADER_BEATS;
  localparam int DESC_SCAT_BASE = DESC_TARGET_BASE + DESC_TARGET_BEATS;
  localparam int DESC_PATH_BASE = DESC_SCAT_BASE + DESC_SCAT_BEATS;
  localparam int DESC_ANTENNA_BASE = DESC_PATH_BASE + DESC_PATH_BEATS;
  localparam int DESC_CLUTTER_BASE = DESC_ANTENNA_BASE + DESC_ANTENNA_BEATS;
  localparam int DESC_CRC_BEAT = DESC_CLUTTER_BASE + DESC_CLUTTER_BEATS;
  localparam int DESC_BEATS = DESC_CRC_BEAT + 1;

  typedef enum logic [3:0] {
    REASON_OK     = 4'd0,
    REASON_CRC    = 4'd1,
    REASON_BUDGET = 4'd2,
    REASON_WINDOW = 4'd3,
    REASON_STEP   = 4'd4,
    REASON_RANGE  = 4'd5,
    REASON_BUS    = 4'd6,
    REASON_BUSY   = 4'd7,
    REASON_MODE   = 4'd8
  } reason_e;

  // Target record, two beats, read as one 256-bit table word
  typedef struct packed {
    logic [95:0]             reserved;
    logic [15:0]             rcs_amp;
    logic [3:0]              reserved_flags;
    logic                    swerling;
    logic [2:0]              scatterers;
    logic [7:0]              priority_level;
    logic signed [VEL_W-1:0] vy;
    logic signed [VEL_W-1:0] vx;
    logic signed [POS_W-1:0] y;
    logic signed [POS_W-1:0] x;
  } target_rec_t;

  typedef struct packed {
    logic [59:0]        reserved;
    logic [3:0]         paths;
    logic [15:0]        rcs_amp;
    logic signed [23:0] offset_y;
    logic signed [23:0] offset_x;
  } scat_tab_t;

  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] extra_length;
  } path_rec_t;

  // ===========================================================================
  // Register map, byte offsets
  // ===========================================================================

  localparam int AXIL_ADDR_W = 12;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_ADDR_LO = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_ADDR_HI = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DOORBELL = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_RESULT = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCENE_ACTIVE = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCENE_PENDING = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TRIG_CFG = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENV_HIGH = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENV_LOW = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENV_MIN_WIDTH = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DC_CFG = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_AGC_TARGET = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_AGC_MANUAL = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTER_BASE = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_RECORD_BASE = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOG_STATUS = 12'h180;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOG_DATA_LO = 12'h184;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOG_DATA_HI = 12'h188;

  localparam logic [31:0] ID_VALUE = 32'h5052_5453;  // "PRTS"
  // Major in bits 23:16, minor in 15:8, capabilities from bit 24, build M in 31
  localparam logic [31:0] VERSION_VALUE = 32'h0301_0200;
  localparam int VERSION_CAP_DOPPLER = 24;
  localparam int VERSION_CAP_CW = 25;

  // Interrupt status bits
  localparam int IRQ_DESC_DONE = 0;
  localparam int IRQ_DESC_REJECT = 1;
  localparam int IRQ_RECORD = 2;
  localparam int IRQ_LOG = 3;
  localparam int IRQ_LOCK_LOST = 4;
  localparam int IRQ_LOG_OVERFLOW = 5;
  localparam int IRQ_BITS = 6;

  // ===========================================================================
  // Counters, one saturating 32-bit register each
  // ===========================================================================

  typedef enum logic [4:0] {
    CNT_PULSES        = 5'd0,
    CNT_TRIGGERS      = 5'd1,
    CNT_GLITCHES      = 5'd2,
    CNT_EARLY         = 5'd3,
    CNT_MISSING       = 5'd4,
    CNT_LATE          = 5'd5,
    CNT_LOCK_LOST     = 5'd6,
    CNT_OVR_PULSES    = 5'd7,
    CNT_GAP_PULSES    = 5'd8,
    CNT_ENV_MISSING   = 5'd9,
    CNT_SET_LATE      = 5'd10,
    CNT_SET_STALE     = 5'd11,
    CNT_DESC_ACCEPTED = 5'd12,
    CNT_DESC_REJECTED = 5'd13,
    CNT_LOG_OVERFLOW  = 5'd14,
    CNT_CPIS          = 5'd15,
    CNT_OUT_SAT       = 5'd16,
    CNT_COEF_SAT      = 5'd17,
    CNT_DROPPED       = 5'd18
  } counter_e;

  localparam int COUNTERS = 19;

  typedef logic [COUNTERS-1:0] count_evt_t;

  // ===========================================================================
  // Per-pulse reports and the per-CPI status record
  // ===========================================================================

  typedef struct packed {
    logic        valid;
    pulse_info_t info;
    logic [15:0] overrange;
    logic [15:0] gaps;
  } ingress_report_t;

  // Rotated coefficient saturations of one pulse, from the tap bank
  // Rotated coefficient saturations of one pulse and the members of the
  // slots turned off at the window edge, from the tap bank
  typedef struct packed {
    logic                 valid;
    logic [CPI_W-1:0]     cpi;
    logic [15:0]          saturations;
    logic [MEMBERS_W-1:0] dropped;
  } rotator_report_t;

  typedef struct packed {
    logic        valid;
    pulse_info_t info;
    logic        glitch;
    logic        early;
    logic        missing;
    logic        late;
    logic        lock_lost;
  } timing_report_t;

  typedef struct packed {
    logic [CPI_W-1:0]        cpi;
    logic [31:0]             scene_id;
    logic [CPI_LEN_W-1:0]    pulses;
    logic                    broken;
    logic [GAIN_SHIFT_W-1:0] gain_shift;
    logic [GAIN_FINE_W-1:0]  gain_fine;
    logic [15:0]             dropped;
    logic [31:0]             dropped_power;
    logic [15:0]             coef_saturations;
    logic [31:0]             out_saturations;
    logic [15:0]             overrange;
    logic [15:0]             gaps;
    logic [7:0]              trigger_faults;
    logic [7:0]              set_faults;
  } status_rec_t;

  localparam int STATUS_WORDS = 8;

endpackage

package mth_pkg;

  // variants
  typedef enum logic {
    VARIANT_D = 1'b0,
    VARIANT_S = 1'b1
  } variant_e;

  // release 1.5, read through VERSION as a major and a minor byte
  localparam int RELEASE_MAJOR = 1;
  localparam int RELEASE_MINOR = 5;
  localparam int RELEASE_FIELD_W = 8;

  // converter side
  localparam int LANE_COUNT = 9;
  localparam int LANE_W = 4;
  localparam int SAMPLE_W = 14;
  localparam int CHIP_SAMPLES = 8;
  localparam int CHIP_SAMPLES_LOG2 = 3;
  localparam int IF_PERIOD = 6;

  // codes
  localparam int CODE_LOG2_MIN = 6;
  localparam int CODE_LOG2_MAX = 9;
  localparam int CODE_LOG2_W = 4;
  localparam int CHIP_INDEX_W = CODE_LOG2_MAX;

  // datapath widths
  localparam int CHIP_W = 16;
  localparam int CORR_W = CHIP_W + CODE_LOG2_MAX;
  localparam int MANT_W = 10;
  localparam int EXP_W = 4;
  localparam int BFP_W = 2 * MANT_W + EXP_W;
  localparam int NORM_W = 16;
  localparam int SUM_W = 26;
  localparam int PHASE_W = 14;
  localparam int MAG_W = 16;
  localparam int ACC_W = 24;
  localparam int WORD_W = 32;

  // loop values
  localparam int FREQ_W = 24;
  localparam int NCO_W = 24;
  localparam int ANGLE_W = 16;
  localparam int PHASOR_W = 16;
  localparam int PHASOR_FRAC = 14;
  localparam int DELAY_W = 16;
  localparam int BURST_LATENCY = 96;
  localparam int LAUNCH_DELAY_MIN = 8;

  // shots, time and configuration
  localparam int SHOT_W = 32;
  localparam int EPOCH_W = 8;
  localparam int SECONDS_W = 32;
  localparam int TICKS_W = 32;
  localparam int TIME_W = SECONDS_W + TICKS_W;
  localparam int BIN_W = 16;
  localparam int GAUGE_W = 5;
  localparam int GAUGE_MAX = 16;
  localparam int FIBER_MAX = 8;
  localparam int FIBER_W = 3;
  localparam int REF_CLOCKS = 48;

  // S tables and reflector store
  localparam int REFLECTOR_MAX = 512;
  localparam int REFLECTOR_W = 9;
  localparam int MARK_W = REFLECTOR_W + 1;
  localparam int SENSOR_MAX = 256;
  localparam int SENSOR_COUNT_W = 9;
  localparam int SENSOR_INDEX_W = FIBER_W + 8;
  localparam int BITMAP_WORD_BINS = 32;
  localparam int BITMAP_ADDR_W = 10;
  localparam int SENSOR_ADDR_W = SENSOR_INDEX_W;
  localparam int TABLE_READ_LATENCY = 3;
  localparam int WALK_CLOCKS = 4224;
  localparam logic [WORD_W-1:0] INVALID_SENSOR_WORD = 32'h0100_0000;

  // buses
  localparam int CSR_ADDR_W = 16;
  localparam int CSR_DATA_W = 32;
  localparam int MEM_ADDR_W = 40;
  localparam int MEM_DATA_W = 64;
  localparam int MEM_STRB_W = MEM_DATA_W / 8;
  localparam int MEM_ID_W = 4;
  localparam int BURST_BEATS = 32;
  localparam int BURST_BYTES = BURST_BEATS * MEM_STRB_W;
  localparam int HEADER_BEATS = 4;

  // laser correction
  localparam int LASER_BANDWIDTH_W = 4;
  localparam int LASER_BANDWIDTH_MIN = 2;
  localparam int LASER_BANDWIDTH_MAX = 14;
  localparam int LASER_SHIFT_BASE = 8;
  localparam int LASER_GAIN_W = 12;
  localparam int LASER_GAIN_ONE = 1024;
  localparam int AUX_MIN_W = 12;
  localparam int LASER_PHASE_W = 16;
  localparam int LASER_SUM_W = 26;
  localparam int LASER_FREQ_W = 54;
  localparam int LASER_TRACK_W = 40;
  localparam int LASER_SKIP_W = 12;
  localparam int LASER_STAGE_W = 2;
  localparam int LASER_LATENCY_MAX = 32;

  // frequency average held for corrected pairs
  localparam int LASER_AVERAGE_W = 4;
  localparam int LASER_AVERAGE_FRAC = 15;
  localparam int LASER_AVERAGE_COUNT_W = 16;

  // output decimation
  localparam int DECIMATE_PAIRS_W = 9;
  localparam int DECIMATE_PAIRS_MAX = 256;
  localparam int PERIOD_INDEX_W = 8;
  localparam int DECIMATE_BINS_W = 5;
  localparam int DECIMATE_BINS_MAX = 16;
  localparam int DECIMATE_BINS_LOG2_W = 3;
  localparam int SPAN_PAIRS_W = 12;
  localparam int SPAN_COUNT_W = 10;
  localparam int FLAG_TWO_TRAILERS = 6;

  // event triggers
  localparam int EVENT_THRESHOLD_W = 14;
  localparam int EVENT_ZONES = 64;
  localparam int EVENT_ZONE_W = 6;
  localparam int EVENT_ZONE_SHIFT_W = 4;
  localparam int THRESHOLD_ADDR_W = FIBER_W + EVENT_ZONE_W;
  localparam int EVENT_LIMIT_W = 7;
  localparam int EVENT_LIMIT_MAX = 64;
  localparam int EVENT_BUFFER_RECORDS = 64;
  localparam int EVENT_OUTPUT_W = 15;
  localparam int EVENT_PAIR_W = 31;
  localparam int EVENT_BURST_BEATS = 8;
  localparam int EVENT_RECORDS_MIN = 8;
  localparam int EVENT_RECORDS_MAX = 65536;
  localparam int EVENT_INDEX_W = 17;

  // converter lane of the aux interferometer
  function automatic int aux_lane(variant_e variant);
    return (variant == VARIANT_D) ? 5 : 8;
  endfunction

  function automatic int sense_lanes(variant_e variant);
    return (variant == VARIANT_D) ? 4 : 8;
  endfunction

  function automatic int fiber_count(variant_e variant);
    return (variant == VARIANT_D) ? 2 : 8;
  endfunction

  function automatic int lanes_per_fiber(variant_e variant);
    return (variant == VARIANT_D) ? 2 : 1;
  endfunction

  function automatic int clog2_min1(int value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // block floating point on magnitudes of up to 32 bits: one shift serves both
  // components of a sample, and the result is rounded half away from zero
  localparam int MAGNITUDE_MAX_W = 32;
  localparam int MAGNITUDE_BITS_W = 6;

  // bits of a magnitude, 0 for 0
  function automatic logic [MAGNITUDE_BITS_W-1:0] magnitude_bits(
      logic [MAGNITUDE_MAX_W-1:0] magnitude);
    logic [MAGNITUDE_BITS_W-1:0] bits;
    bits = '0;
    for (int position = 0; position < MAGNITUDE_MAX_W; position++) begin
      if (magnitude[position]) begin
        bits = MAGNITUDE_BITS_W'(position + 1);
      end
    end
    return bits;
  endfunction

  // right shift that leaves at most keep bits
  function automatic logic [MAGNITUDE_BITS_W-1:0] shift_to_keep(logic [MAGNITUDE_BITS_W-1:0] bits,
                                                                logic [MAGNITUDE_BITS_W-1:0] keep);
    return (bits > keep) ? bits - keep : '0;
  endfunction

  // rounding of a shifted magnitude that keeps one bit below its result
  function automatic logic [MAGNITUDE_MAX_W-1:0] round_half(logic [MAGNITUDE_MAX_W-1:0] half);
    return MAGNITUDE_MAX_W'(({1'b0, half} + 1'b1) >> 1);
  endfunction

  // lowest fiber of a mask, or its highest, 0 for an empty mask
  function automatic logic [FIBER_W-1:0] end_fiber(logic [FIBER_MAX-1:0] mask, bit highest);
    logic [FIBER_W-1:0] fiber;
    logic [FIBER_W-1:0] index;
    fiber = '0;
    for (int step = 0; step < FIBER_MAX; step++) begin
      index = FIBER_W'(highest ? step : FIBER_MAX - 1 - step);
      if (mask[index]) begin
        fiber = index;
      end
    end
    return fiber;
  endfunction

  // golay construction
  // a(k+1) = a(k) ++ b(k) and b(k+1) = a(k) ++ -b(k), so stage k of the
  // lattice delays by 2**k chips with weight +1 in both the generator and
  // the correlator. Chip value +1 is code bit 0, chip value -1 is code bit 1.
  function automatic int unsigned golay_delay(int stage);
    return 1 << stage;
  endfunction

  function automatic logic golay_bit(logic code_b, logic [CODE_LOG2_W-1:0] code_log2,
                                     logic [CHIP_INDEX_W-1:0] index);
    logic is_b;
    logic bit_value;
    is_b = code_b;
    bit_value = 1'b0;
    for (int stage = CODE_LOG2_MAX - 1; stage >= 0; stage--) begin
      if (stage < int'(code_log2)) begin
        if (index[stage]) begin
          bit_value = bit_value ^ is_b;
          is_b = 1'b1;
        end else begin
          is_b = 1'b0;
        end
      end
    end
    return bit_value;
  endfunction

  // RAM wrappers: a RAM of more than RAM_FLOP_BITS_MAX bits is built from
  // platform macros, given as depth and width, the single-port kinds first
  localparam int RAM_FLOP_BITS_MAX = 4096;
  localparam int RAM_KINDS = 10;
  localparam int RAM_SP_FIRST = 0;
  localparam int RAM_SP_LAST = 6;
  localparam int RAM_1R1W_FIRST = 7;
  localparam int RAM_1R1W_LAST = 9;
  localparam int RAM_DEPTH[RAM_KINDS] = '{2048, 256, 256, 128, 64, 256, 256, 64, 128, 32};
  localparam int RAM_WIDTH[RAM_KINDS] = '{39, 256, 32, 64, 256, 128, 64, 64, 64, 46};

  function automatic int ceil_div(int value, int step);
    return (value + step - 1) / step;
  endfunction

  // least macro bits wins, then fewest macros
  function automatic int ram_macro(int words, int width, int first, int last);
    int best = first;
    longint best_bits = 0;
    int best_count = 0;
    for (int kind = first; kind <= last; kind++) begin
      int count = ceil_div(words, RAM_DEPTH[kind]) * ceil_div(width, RAM_WIDTH[kind]);
      longint bits = longint'(count) * RAM_DEPTH[kind] * RAM_WIDTH[kind];
      if (kind == first || bits < best_bits || (bits == best_bits && count < best_count)) begin
        best = kind;
        best_bits = bits;
        best_count = count;
      end
    end
    return best;
  endfunction

  // a correlator stage keeps its delay in RAM above the flop limit of the
  // RAM wrapper, and then takes 3 clocks instead of 1
  function automatic bit golay_stage_in_ram(variant_e variant, int stage);
    return sense_lanes(variant) * (1 << stage) * 2 * (CHIP_W + stage) > RAM_FLOP_BITS_MAX;
  endfunction

  function automatic int golay_latency(variant_e variant, int code_log2_max);
    int clocks;
    clocks = 0;
    for (int stage = 0; stage < code_log2_max; stage++) begin
      clocks += golay_stage_in_ram(variant, stage) ? 3 : 1;
    end
    return clocks;
  endfunction

  // one sensor table entry, both indices counted in the fiber's reflectors
  typedef struct packed {
    logic [REFLECTOR_W-1:0] second;
    logic [REFLECTOR_W-1:0] first;
  } sensor_t;

  // banked configuration, applied at a pair boundary
  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    logic [EPOCH_W-1:0]     layout_epoch;
    logic [CODE_LOG2_W-1:0] code_log2;
    logic [BIN_W-1:0]       bin_count;
    logic [BIN_W-1:0]       bin_offset;
    logic [BIN_W-1:0]       round_trip;
    logic [7:0]             guard;
    logic [GAUGE_W-1:0]     gauge;
    logic [FIBER_MAX-1:0]   fiber_enable;
    logic [MAG_W-1:0]       fade_threshold;
    logic                   accumulate;
    logic                   highpass;
    logic [3:0]             highpass_shift;
    logic [DELAY_W-1:0]     mod_delay;
    logic [7:0]             search_window;
    logic [7:0]             lock_window;
    logic [7:0]             jump_tolerance;
    logic [3:0]             miss_limit;
    logic [15:0]            energy_min;
    logic [15:0]            peak_min;
    logic [9:0]             clip_max;
    logic [3:0]             carrier_kp;
    logic [3:0]             carrier_ki;
    logic [3:0]             timing_gain;
    logic [2:0]             timing_hysteresis;
    logic                   laser_enable;
    logic [LASER_BANDWIDTH_W-1:0] laser_bandwidth;
    logic [LASER_GAIN_W-1:0] laser_gain;
    logic [AUX_MIN_W-1:0]   aux_min;
    logic [LASER_AVERAGE_W-1:0] laser_average;
    logic [DECIMATE_PAIRS_W-1:0] decimate_pairs;
    logic [DECIMATE_BINS_W-1:0] decimate_bins;
    logic                   event_enable;
    logic [EVENT_ZONE_SHIFT_W-1:0] event_zone;
    logic [EVENT_LIMIT_W-1:0] event_limit;
  } cfg_t;

  // grid fields, taken at the origin PPS only
  typedef struct packed {
    logic [TICKS_W-1:0] period;
    logic [TICKS_W-1:0] offset;
    logic [15:0]        launch_delay;
  } grid_t;

  typedef struct packed {
    logic [SECONDS_W-1:0] seconds;
    logic [TICKS_W-1:0]   ticks;
  } time_t;

  // one record per launch, stable from its launch to the next
  typedef struct packed {
    logic               first;
    logic               after_a;
    logic               pps_failed;
    logic               ref_failed;
    logic [SHOT_W-1:0]  shot;
    logic [SHOT_W-1:0]  pair;
    logic               code_b;
    time_t              launch_time;
    logic [DELAY_W-1:0] held_delay;
    logic [FREQ_W-1:0]  held_freq;
    logic               unlocked;
    logic               laser_apply;
    logic [PERIOD_INDEX_W-1:0] period_index;
    logic               period_end;
    cfg_t               cfg;
  } shot_t;

  // context that follows the bin stream from mth_pair to mth_dma
  typedef struct packed {
    logic [SHOT_W-1:0]    pair;
    logic                 event_enable;
    logic [EVENT_ZONE_SHIFT_W-1:0] event_zone;
    logic [EVENT_LIMIT_W-1:0] event_limit;
    logic [SHOT_W-1:0]    shot;
    logic [EPOCH_W-1:0]   epoch;
    logic [EPOCH_W-1:0]   layout_epoch;
    logic [BIN_W-1:0]     bin_count;
    logic [GAUGE_W-1:0]   gauge;
    logic [FIBER_MAX-1:0] fiber_enable;
    logic [MAG_W-1:0]     fade_threshold;
    logic                 accumulate;
    logic                 highpass;
    logic [3:0]           highpass_shift;
    logic                 emit;
    logic                 decimate_pairs;
    logic [DECIMATE_BINS_W-1:0] decimate_bins;
  } frame_ctx_t;

  // frame context of a record, limited to the fibers of the variant
  function automatic frame_ctx_t frame_context(shot_t record, logic [FIBER_MAX-1:0] fiber_mask);
    frame_ctx_t frame;
    frame = '0;
    frame.pair = record.pair;
    frame.event_enable = record.cfg.event_enable;
    frame.event_zone = record.cfg.event_zone;
    frame.event_limit = record.cfg.event_limit;
    frame.shot = record.shot;
    frame.epoch = record.cfg.epoch;
    frame.layout_epoch = record.cfg.layout_epoch;
    frame.bin_count = record.cfg.bin_count;
    frame.gauge = record.cfg.gauge;
    frame.fiber_enable = record.cfg.fiber_enable & fiber_mask;
    frame.fade_threshold = record.cfg.fade_threshold;
    frame.accumulate = record.cfg.accumulate;
    frame.highpass = record.cfg.highpass;
    frame.highpass_shift = record.cfg.highpass_shift;
    frame.emit = record.period_end;
    frame.decimate_pairs = record.cfg.decimate_pairs > DECIMATE_PAIRS_W'(1);
    frame.decimate_bins = record.cfg.decimate_bins;
    return frame;
  endfunction

  // per-shot result of the reference path
  typedef struct packed {
    logic [SHOT_W-1:0]   shot;
    logic                missing;
    logic                clipped;
    logic                jump;
    logic [ANGLE_W-1:0]  launch_phase;
    logic [FREQ_W-1:0]   freq;
    logic [PHASOR_W-1:0] phasor_re;
    logic [PHASOR_W-1:0] phasor_im;
  } burst_t;

  // header of one frame
  typedef struct packed {
    logic [SHOT_W-1:0]   pair;
    logic [15:0]         flags;
    logic [15:0]         outputs;
    time_t               launch_time;
    logic [EPOCH_W-1:0]  epoch;
    logic [EPOCH_W-1:0]  layout_epoch;
    logic [DELAY_W-1:0]  held_delay;
    logic [31:0]         freq;
    logic [ANGLE_W-1:0]  phase_a;
    logic [ANGLE_W-1:0]  phase_b;
    logic [PHASOR_W-1:0] phasor_re;
    logic [PHASOR_W-1:0] phasor_im;
    logic [SPAN_PAIRS_W-1:0] span_pairs;
  } header_t;

  // verdict of the laser correction over a pair, the frame's trailer word
  typedef struct packed {
    logic [3:0]              reserved;
    logic [LASER_SKIP_W-1:0] skipped_b;
    logic [LASER_SKIP_W-1:0] skipped_a;
    logic                    lock_lost;
    logic                    degraded;
    logic                    applied;
    logic                    enabled;
  } trailer_t;

  // second trailer word of a decimated frame, counted over its span
  typedef struct packed {
    logic [SPAN_COUNT_W-1:0] degraded_pairs;
    logic [SPAN_COUNT_W-1:0] applied_pairs;
    logic [SPAN_PAIRS_W-1:0] pairs;
  } span_t;

  // one trigger of an output, the upper word of its event record
  typedef struct packed {
    logic [EVENT_OUTPUT_W-1:0] output_index;
    logic [FIBER_W-1:0]        fiber;
    logic [PHASE_W-1:0]        increment;
  } event_t;

  // live state of the laser tracker
  typedef struct packed {
    logic                     settled;
    logic                     locked;
    logic [LASER_STAGE_W-1:0] stage;
    logic [31:0]              freq;
    logic [MAG_W-1:0]         mag;
  } laser_status_t;

  // counted events, one counter and one interrupt bit each
  typedef enum int {
    EV_FRAME       = 0,
    EV_REF_FAULT   = 1,
    EV_LOST_LOCK   = 2,
    EV_LAUNCH_SKIP = 3,
    EV_MISSING     = 4,
    EV_CLIPPED     = 5,
    EV_JUMP        = 6,
    EV_UNLOCKED    = 7,
    EV_B_WITHOUT_A = 8,
    EV_A_WITHOUT_B = 9,
    EV_RING_FULL   = 10,
    EV_OVERFLOW    = 11,
    EV_WRITE_ERROR = 12,
    EV_LASER       = 13,
    EV_EVENT_GROUP = 14,
    EV_EVENT_ERROR = 15,
    EV_EVENT_LIMIT = 16,
    EV_COUNT       = 17
  } event_e;

endpackage

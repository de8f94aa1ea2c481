package mth_regs_pkg;

  import mth_pkg::*;

  localparam int WORD_ADDR_W = CSR_ADDR_W - 2;
  localparam int BANK_WORDS = 16;
  localparam int TAIL_WORDS = 4;
  localparam logic [LASER_AVERAGE_W-1:0] LASER_AVERAGE_RESET = LASER_AVERAGE_W'(6);

  // word addresses
  localparam logic [WORD_ADDR_W-1:0] ADDR_ID = WORD_ADDR_W'('h000 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CAPS = WORD_ADDR_W'('h004 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CONTROL = WORD_ADDR_W'('h008 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_COMMIT = WORD_ADDR_W'('h00C >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_STATUS = WORD_ADDR_W'('h010 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_STATUS = WORD_ADDR_W'('h014 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_ENABLE = WORD_ADDR_W'('h018 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_SECONDS_SET = WORD_ADDR_W'('h01C >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_TICKS = WORD_ADDR_W'('h020 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_SECONDS = WORD_ADDR_W'('h024 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_LOOP_FREQ = WORD_ADDR_W'('h028 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_LOOP_DELAY = WORD_ADDR_W'('h02C >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_VERSION = WORD_ADDR_W'('h030 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_LASER_STATUS = WORD_ADDR_W'('h034 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_LASER_FREQ = WORD_ADDR_W'('h038 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_GRID_PERIOD = WORD_ADDR_W'('h040 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_GRID_OFFSET = WORD_ADDR_W'('h044 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_LAUNCH_DELAY = WORD_ADDR_W'('h048 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_BASE_LO = WORD_ADDR_W'('h050 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_BASE_HI = WORD_ADDR_W'('h054 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_SLOTS = WORD_ADDR_W'('h058 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_SLOT_PAGES = WORD_ADDR_W'('h05C >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_PRODUCER = WORD_ADDR_W'('h060 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CONSUMER = WORD_ADDR_W'('h064 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_EVENT_BASE_LO = WORD_ADDR_W'('h068 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_EVENT_BASE_HI = WORD_ADDR_W'('h06C >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_EVENT_RECORDS = WORD_ADDR_W'('h070 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_EVENT_PRODUCER = WORD_ADDR_W'('h074 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_EVENT_CONSUMER = WORD_ADDR_W'('h078 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_COUNT = WORD_ADDR_W'('h080 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_STAGING = WORD_ADDR_W'('h100 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_STAGING_TAIL = WORD_ADDR_W'('h180 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_ACTIVE = WORD_ADDR_W'('h200 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_ACTIVE_TAIL = WORD_ADDR_W'('h280 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_EPOCH = WORD_ADDR_W'('h240 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_SENSORS = WORD_ADDR_W'('h300 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_THRESHOLD = WORD_ADDR_W'('h400 >> 2);

  // bank words
  typedef enum logic [3:0] {
    BANK_CODE = 4'd0,
    BANK_BINS = 4'd1,
    BANK_BIN_OFFSET = 4'd2,
    BANK_ROUND_TRIP = 4'd3,
    BANK_GUARD = 4'd4,
    BANK_GAUGE = 4'd5,
    BANK_FIBERS = 4'd6,
    BANK_FADE = 4'd7,
    BANK_UNWRAP = 4'd8,
    BANK_MOD_DELAY = 4'd9,
    BANK_SEARCH = 4'd10,
    BANK_ENERGY = 4'd11,
    BANK_PEAK = 4'd12,
    BANK_CLIP = 4'd13,
    BANK_LOOP = 4'd14,
    BANK_LASER = 4'd15
  } bank_word_e;

  // bank words past the sixteen, from bank offset 0x80
  typedef enum logic [1:0] {
    TAIL_LASER_AVERAGE  = 2'd0,
    TAIL_DECIMATE_PAIRS = 2'd1,
    TAIL_DECIMATE_BINS  = 2'd2,
    TAIL_EVENT          = 2'd3
  } tail_word_e;

  function automatic cfg_t bank_reset(variant_e variant);
    cfg_t bank;
    bank = '0;
    bank.code_log2 = CODE_LOG2_W'(CODE_LOG2_MIN);
    bank.bin_count = BIN_W'(64);
    bank.round_trip = BIN_W'(64);
    bank.guard = 8'd16;
    bank.gauge = GAUGE_W'(1);
    bank.fiber_enable = variant == VARIANT_S ? '0 : FIBER_MAX'((1 << fiber_count(variant)) - 1);
    bank.mod_delay = DELAY_W'(64);
    bank.search_window = 8'h10;
    bank.lock_window = 8'h08;
    bank.jump_tolerance = 8'h02;
    bank.miss_limit = 4'h4;
    bank.energy_min = 16'h0100;
    bank.peak_min = 16'h0100;
    bank.clip_max = 10'd16;
    bank.carrier_kp = 4'h4;
    bank.carrier_ki = 4'h4;
    bank.timing_gain = 4'h6;
    bank.timing_hysteresis = 3'h2;
    bank.laser_bandwidth = LASER_BANDWIDTH_W'(8);
    bank.laser_gain = LASER_GAIN_W'(LASER_GAIN_ONE);
    bank.aux_min = AUX_MIN_W'(64);
    bank.laser_average = LASER_AVERAGE_RESET;
    bank.decimate_pairs = DECIMATE_PAIRS_W'(1);
    bank.decimate_bins = DECIMATE_BINS_W'(1);
    bank.event_limit = EVENT_LIMIT_W'(EVENT_LIMIT_MAX);
    return bank;
  endfunction

  // The epochs ride in the bank but are read through EPOCH. The words from
  // offset 0x80 lie apart from the sixteen and are decoded as a range of their own.
  function automatic logic [CSR_DATA_W-1:0] bank_read(cfg_t bank, logic [3:0] index);
    logic [CSR_DATA_W-1:0] word;
    logic unused_fields;
    unused_fields = ^{
      bank.epoch,
      bank.layout_epoch,
      bank.laser_average,
      bank.decimate_pairs,
      bank.decimate_bins,
      bank.event_enable,
      bank.event_zone,
      bank.event_limit
    };
    word = '0;
    case (index)
      BANK_CODE: word[CODE_LOG2_W-1:0] = bank.code_log2;
      BANK_BINS: word[BIN_W-1:0] = bank.bin_count;
      BANK_BIN_OFFSET: word[BIN_W-1:0] = bank.bin_offset;
      BANK_ROUND_TRIP: word[BIN_W-1:0] = bank.round_trip;
      BANK_GUARD: word[7:0] = bank.guard;
      BANK_GAUGE: word[GAUGE_W-1:0] = bank.gauge;
      BANK_FIBERS: word[FIBER_MAX-1:0] = bank.fiber_enable;
      BANK_FADE: word[MAG_W-1:0] = bank.fade_threshold;
      BANK_UNWRAP: word[7:0] = {bank.highpass_shift, 2'b00, bank.highpass, bank.accumulate};
      BANK_MOD_DELAY: word[DELAY_W-1:0] = bank.mod_delay;
      BANK_SEARCH:
      word[27:0] = {bank.miss_limit, bank.jump_tolerance, bank.lock_window, bank.search_window};
      BANK_ENERGY: word[15:0] = bank.energy_min;
      BANK_PEAK: word[15:0] = bank.peak_min;
      BANK_CLIP: word[9:0] = bank.clip_max;
      BANK_LOOP:
      word[14:0] = {bank.timing_hysteresis, bank.timing_gain, bank.carrier_ki, bank.carrier_kp};
      BANK_LASER:
      word = {bank.aux_min, bank.laser_gain, bank.laser_bandwidth, 3'b000, bank.laser_enable};
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic cfg_t bank_write(cfg_t bank, logic [3:0] index, logic [CSR_DATA_W-1:0] word);
    cfg_t result;
    result = bank;
    case (index)
      BANK_CODE: result.code_log2 = word[CODE_LOG2_W-1:0];
      BANK_BINS: result.bin_count = word[BIN_W-1:0];
      BANK_BIN_OFFSET: result.bin_offset = word[BIN_W-1:0];
      BANK_ROUND_TRIP: result.round_trip = word[BIN_W-1:0];
      BANK_GUARD: result.guard = word[7:0];
      BANK_GAUGE: result.gauge = word[GAUGE_W-1:0];
      BANK_FIBERS: result.fiber_enable = word[FIBER_MAX-1:0];
      BANK_FADE: result.fade_threshold = word[MAG_W-1:0];
      BANK_UNWRAP: begin
        result.accumulate = word[0];
        result.highpass = word[1];
        result.highpass_shift = word[7:4];
      end
      BANK_MOD_DELAY: result.mod_delay = word[DELAY_W-1:0];
      BANK_SEARCH: begin
        result.search_window = word[7:0];
        result.lock_window = word[15:8];
        result.jump_tolerance = word[23:16];
        result.miss_limit = word[27:24];
      end
      BANK_ENERGY: result.energy_min = word[15:0];
      BANK_PEAK: result.peak_min = word[15:0];
      BANK_CLIP: result.clip_max = word[9:0];
      BANK_LOOP: begin
        result.carrier_kp = word[3:0];
        result.carrier_ki = word[7:4];
        result.timing_gain = word[11:8];
        result.timing_hysteresis = word[14:12];
      end
      BANK_LASER: begin
        result.laser_enable = word[0];
        result.laser_bandwidth = word[7:4];
        result.laser_gain = word[19:8];
        result.aux_min = word[31:20];
      end
      default: result = bank;
    endcase
    return result;
  endfunction

  function automatic logic [CSR_DATA_W-1:0] bank_tail_read(
      logic [LASER_AVERAGE_W-1:0] average, logic [DECIMATE_PAIRS_W-1:0] pairs,
      logic [DECIMATE_BINS_W-1:0] bin_group, logic event_enable,
      logic [EVENT_ZONE_SHIFT_W-1:0] zone, logic [EVENT_LIMIT_W-1:0] limit, logic [1:0] index);
    logic [CSR_DATA_W-1:0] word;
    word = '0;
    case (index)
      TAIL_LASER_AVERAGE: word[LASER_AVERAGE_W-1:0] = average;
      TAIL_DECIMATE_PAIRS: word[DECIMATE_PAIRS_W-1:0] = pairs;
      TAIL_DECIMATE_BINS: word[DECIMATE_BINS_W-1:0] = bin_group;
      TAIL_EVENT: word[14:0] = {limit, zone, 3'b000, event_enable};
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic cfg_t bank_tail_write(cfg_t bank, logic [1:0] index,
                                           logic [CSR_DATA_W-1:0] word);
    cfg_t result;
    logic unused_bits;
    unused_bits = ^word[CSR_DATA_W-1:15];
    result = bank;
    case (index)
      TAIL_LASER_AVERAGE: result.laser_average = word[LASER_AVERAGE_W-1:0];
      TAIL_DECIMATE_PAIRS: result.decimate_pairs = word[DECIMATE_PAIRS_W-1:0];
      TAIL_DECIMATE_BINS: result.decimate_bins = word[DECIMATE_BINS_W-1:0];
      TAIL_EVENT: begin
        result.event_enable = word[0];
        result.event_zone   = word[7:4];
        result.event_limit  = word[14:8];
      end
      default: result = bank;
    endcase
    return result;
  endfunction

  // address classes
  function automatic logic is_bank(logic [WORD_ADDR_W-1:0] address, logic [WORD_ADDR_W-1:0] base);
    return (address >= base) && (address < base + WORD_ADDR_W'(BANK_WORDS));
  endfunction

  function automatic logic is_tail(logic [WORD_ADDR_W-1:0] address, logic [WORD_ADDR_W-1:0] base);
    return (address >= base) && (address < base + WORD_ADDR_W'(TAIL_WORDS));
  endfunction

endpackage

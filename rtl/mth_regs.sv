module mth_regs
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768,
    parameter int MAX_CODE_LOG2 = CODE_LOG2_MAX,
    parameter int RING_SLOTS_MAX = 65536
) (
    input logic i_clk,
    input logic i_rst_n,

    // control slave
    input  logic                    i_csr_awvalid,
    output logic                    o_csr_awready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [             2:0] i_csr_awprot,
    input  logic                    i_csr_wvalid,
    output logic                    o_csr_wready,
    input  logic [  CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                    o_csr_bvalid,
    input  logic                    i_csr_bready,
    output logic [             1:0] o_csr_bresp,
    input  logic                    i_csr_arvalid,
    output logic                    o_csr_arready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [             2:0] i_csr_arprot,
    output logic                    o_csr_rvalid,
    input  logic                    i_csr_rready,
    output logic [  CSR_DATA_W-1:0] o_csr_rdata,
    output logic [             1:0] o_csr_rresp,

    // configuration out
    output cfg_t                  o_cfg,
    output grid_t                 o_grid,
    output logic                  o_enable,
    output logic                  o_resync,
    output logic                  o_seconds_set,
    output logic  [SECONDS_W-1:0] o_seconds_value,

    // frame ring
    output logic [          MEM_ADDR_W-1:0] o_ring_base,
    output logic [$clog2(RING_SLOTS_MAX):0] o_ring_slots,
    output logic [                    15:0] o_slot_pages,
    output logic [$clog2(RING_SLOTS_MAX):0] o_consumer,
    input  logic [$clog2(RING_SLOTS_MAX):0] i_producer,
    input  logic                            i_dma_idle,

    // event ring
    output logic [   MEM_ADDR_W-1:0] o_event_base,
    output logic [EVENT_INDEX_W-1:0] o_event_records,
    output logic [EVENT_INDEX_W-1:0] o_event_consumer,
    input  logic [EVENT_INDEX_W-1:0] i_event_producer,

    // launches and drain
    input logic              i_pair_boundary,
    input logic              i_running,
    input logic              i_launch,
    input logic [SHOT_W-1:0] i_launch_shot,
    input logic              i_shot_done,
    input logic [SHOT_W-1:0] i_shot_done_num,

    // S tables, datapath side
    input  logic                                               i_bitmap_read,
    input  logic    [   BITMAP_ADDR_W-1:0]                     i_bitmap_addr,
    output logic    [BITMAP_WORD_BINS-1:0]                     o_bitmap_data,
    input  logic                                               i_sensor_read,
    input  logic    [   SENSOR_ADDR_W-1:0]                     i_sensor_addr,
    output sensor_t                                            o_sensor_data,
    output logic    [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] o_sensor_count,

    // thresholds, datapath side
    input  logic                         i_threshold_read,
    input  logic [ THRESHOLD_ADDR_W-1:0] i_threshold_addr,
    output logic [EVENT_THRESHOLD_W-1:0] o_threshold,

    // status
    input  time_t                        i_time,
    input  logic                         i_lost_lock,
    input  logic                         i_ref_fault,
    input  logic                         i_timing_locked,
    input  logic          [ DELAY_W-1:0] i_track_delay,
    input  logic          [  FREQ_W-1:0] i_track_freq,
    input  laser_status_t                i_laser_status,
    input  logic          [EV_COUNT-1:0] i_events,
    output logic                         o_irq
);

  localparam int INDEX_W = $clog2(RING_SLOTS_MAX) + 1;
  localparam int WORD_ADDR_W = CSR_ADDR_W - 2;
  localparam int BANK_WORDS = 16;
  localparam int TAIL_WORDS = 4;
  localparam logic [LASER_AVERAGE_W-1:0] LASER_AVERAGE_RESET = LASER_AVERAGE_W'(6);
  localparam int FIBERS = fiber_count(VARIANT);
  localparam logic [FIBER_MAX-1:0] FIBER_MASK = FIBER_MAX'((1 << FIBERS) - 1);
  localparam int CAUSE_W = 8;
  localparam int CHECK_CLOCKS = 3;
  localparam logic [CSR_DATA_W-1:0] BLOCK_ID = 32'h4D54_4844;
  localparam logic [CSR_DATA_W-1:0] VERSION = CSR_DATA_W'({
    RELEASE_FIELD_W'(RELEASE_MAJOR), RELEASE_FIELD_W'(RELEASE_MINOR)
  });
  localparam logic [15:0] CAPS_BINS = (MAX_BINS >= 65536) ? 16'hFFFF : 16'(MAX_BINS);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam bit HAS_TABLES = VARIANT == VARIANT_S;
  localparam int FIBER_WORDS = ceil_div(MAX_BINS, BITMAP_WORD_BINS);
  localparam int BITMAP_WORD_W = BITMAP_ADDR_W - FIBER_W;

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
  localparam int THRESHOLD_WORDS = FIBERS * EVENT_ZONES;

  // S tables: bitmap at 0x4000 + 512f + 4w, sensor table at 0x8000 + 1024f + 4s
  localparam int BITMAP_SPACE_W = BITMAP_ADDR_W;
  localparam int SENSOR_SPACE_W = SENSOR_ADDR_W;
  localparam int BITMAP_SPACE_BITS = WORD_ADDR_W - BITMAP_SPACE_W;
  localparam int SENSOR_SPACE_BITS = WORD_ADDR_W - SENSOR_SPACE_W;
  localparam logic [BITMAP_SPACE_BITS-1:0] BITMAP_SPACE = BITMAP_SPACE_BITS'('h4000 >> (BITMAP_SPACE_W + 2));
  localparam logic [SENSOR_SPACE_BITS-1:0] SENSOR_SPACE = SENSOR_SPACE_BITS'('h8000 >> (SENSOR_SPACE_W + 2));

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

  function automatic cfg_t bank_reset();
    cfg_t bank;
    bank = '0;
    bank.code_log2 = CODE_LOG2_W'(CODE_LOG2_MIN);
    bank.bin_count = BIN_W'(64);
    bank.round_trip = BIN_W'(64);
    bank.guard = 8'd16;
    bank.gauge = GAUGE_W'(1);
    bank.fiber_enable = HAS_TABLES ? '0 : FIBER_MASK;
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

  function automatic logic is_sensors(logic [WORD_ADDR_W-1:0] address);
    return HAS_TABLES && (address >= ADDR_SENSORS) && (address < ADDR_SENSORS + WORD_ADDR_W'(FIBER_MAX));
  endfunction

  function automatic logic is_bitmap(logic [BITMAP_SPACE_BITS-1:0] space,
                                     logic [BITMAP_WORD_W-1:0] word);
    return HAS_TABLES && (space == BITMAP_SPACE) && (32'(word) < 32'(FIBER_WORDS));
  endfunction

  function automatic logic is_sensor(logic [SENSOR_SPACE_BITS-1:0] space);
    return HAS_TABLES && (space == SENSOR_SPACE);
  endfunction

  function automatic logic is_threshold(logic [WORD_ADDR_W-1:0] address);
    return (address >= ADDR_THRESHOLD) && (address < ADDR_THRESHOLD + WORD_ADDR_W'(THRESHOLD_WORDS));
  endfunction

  // host channels
  logic                                            alive_r;
  logic                                            aw_held_r;
  logic [     WORD_ADDR_W-1:0]                     aw_addr_r;
  logic                                            w_held_r;
  logic [      CSR_DATA_W-1:0]                     w_data_r;
  logic                                            bvalid_r;
  logic [                 1:0]                     bresp_r;
  logic                                            ar_held_r;
  logic [     WORD_ADDR_W-1:0]                     ar_addr_r;
  logic                                            rvalid_r;
  logic [      CSR_DATA_W-1:0]                     rdata_r;
  logic                                            write_go;
  logic                                            read_go;
  logic                                            write_stall;

  // register state
  logic                                            enable_r;
  logic                                            resync_r;
  logic                                            pending_r;
  logic [       FIBER_MAX-1:0]                     replaced_fibers_r;
  logic                                            error_r;
  logic [         CAUSE_W-1:0]                     cause_r;
  logic                                            apply_wait_r;
  logic                                            draining_r;
  logic                                            drain_idle_r;
  logic [          SHOT_W-1:0]                     drain_shot_r;
  logic                                            launched_r;
  logic [          SHOT_W-1:0]                     launched_shot_r;
  logic                                            done_r;
  logic [          SHOT_W-1:0]                     done_shot_r;
  logic [        EV_COUNT-1:0]                     irq_status_r;
  logic [        EV_COUNT-1:0]                     irq_enable_r;
  logic                                            irq_r;
  logic [       SECONDS_W-1:0]                     seconds_value_r;
  logic                                            seconds_set_r;
  logic [       SECONDS_W-1:0]                     seconds_latch_r;
  logic [         TICKS_W-1:0]                     grid_period_r;
  logic [         TICKS_W-1:0]                     grid_offset_r;
  logic [                15:0]                     launch_delay_r;
  logic [               31:12]                     ring_base_lo_r;
  logic [                 7:0]                     ring_base_hi_r;
  logic [         INDEX_W-1:0]                     ring_slots_r;
  logic [                15:0]                     slot_pages_r;
  logic [         INDEX_W-1:0]                     consumer_r;
  logic [               31:12]                     event_base_lo_r;
  logic [                 7:0]                     event_base_hi_r;
  logic [   EVENT_INDEX_W-1:0]                     event_records_r;
  logic [   EVENT_INDEX_W-1:0]                     event_consumer_r;
  logic [      CSR_DATA_W-1:0]                     count_r              [EV_COUNT];
  cfg_t                                            staged_r;
  cfg_t                                            active_r;
  logic [                 1:0]                     check_wait_r;
  logic [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] sensor_count_r;

  // table accesses
  logic                                            waddr_bitmap;
  logic                                            waddr_sensor;
  logic                                            waddr_table;
  logic                                            raddr_bitmap;
  logic                                            raddr_sensor;
  logic                                            raddr_table;
  logic                                            waddr_sensors;
  logic [         FIBER_W-1:0]                     waddr_fiber;
  logic                                            table_refused;
  logic                                            table_busy;
  logic                                            table_read_s1_r;
  logic                                            table_read_s2_r;
  logic                                            table_sensor_s1_r;
  logic                                            table_sensor_s2_r;
  logic                                            bitmap_busy;
  logic                                            sensor_busy;
  logic                                            host_bitmap;
  logic                                            host_sensor;
  logic [  SENSOR_SPACE_W-1:0]                     host_addr;
  logic [      CSR_DATA_W-1:0]                     table_word;
  logic                                            waddr_threshold;
  logic                                            raddr_threshold;
  logic                                            raddr_ram;
  logic                                            threshold_busy;
  logic                                            host_threshold;
  logic [THRESHOLD_ADDR_W-1:0]                     threshold_addr;
  logic                                            table_threshold_s1_r;
  logic                                            table_threshold_s2_r;
  logic [        EV_COUNT-1:0]                     count_select;

  // decoded write and read
  logic [     WORD_ADDR_W-1:0]                     waddr;
  logic [     WORD_ADDR_W-1:0]                     raddr;
  logic [      CSR_DATA_W-1:0]                     wdata;
  logic                                            ring_locked;
  logic                                            write_error;
  logic                                            staging_write;
  logic                                            waddr_tail;
  logic                                            check_input_write;
  logic                                            commit_request;

  assign waddr = aw_addr_r;
  assign wdata = w_data_r;
  assign raddr = ar_addr_r;
  assign ring_locked = enable_r || !i_dma_idle;
  assign waddr_tail = is_tail(waddr, ADDR_STAGING_TAIL);
  assign staging_write = is_bank(waddr, ADDR_STAGING) || waddr_tail;
  assign waddr_sensors = is_sensors(waddr);
  assign check_input_write = staging_write || (waddr == ADDR_GRID_PERIOD) || (waddr == ADDR_SLOT_PAGES)
      || waddr_sensors;
  assign commit_request = (waddr == ADDR_COMMIT) && wdata[0] && !pending_r;

  // the guard reads the banks as they are in the clock of the write
  assign waddr_bitmap = is_bitmap(waddr[WORD_ADDR_W-1:BITMAP_SPACE_W], waddr[BITMAP_WORD_W-1:0]);
  assign waddr_sensor = is_sensor(waddr[WORD_ADDR_W-1:SENSOR_SPACE_W]);
  assign waddr_table = waddr_bitmap || waddr_sensor || waddr_sensors;
  assign raddr_bitmap = is_bitmap(raddr[WORD_ADDR_W-1:BITMAP_SPACE_W], raddr[BITMAP_WORD_W-1:0]);
  assign raddr_sensor = is_sensor(raddr[WORD_ADDR_W-1:SENSOR_SPACE_W]);
  assign raddr_table = raddr_bitmap || raddr_sensor;
  assign waddr_threshold = is_threshold(waddr);
  assign raddr_threshold = is_threshold(raddr);
  assign raddr_ram = raddr_table || raddr_threshold;
  assign waddr_fiber = waddr_sensor ? waddr[SENSOR_SPACE_W-1-:FIBER_W]
      : (waddr_bitmap ? waddr[BITMAP_SPACE_W-1-:FIBER_W] : waddr[FIBER_W-1:0]);
  // the walk of the replaced bank can run after the new bank is applied
  assign table_refused = active_r.fiber_enable[waddr_fiber]
      || (pending_r && (staged_r.fiber_enable[waddr_fiber] || replaced_fibers_r[waddr_fiber]));

  always_comb begin
    write_error = 1'b0;
    if (staging_write) begin
      write_error = pending_r;
    end else if (waddr_table) begin
      write_error = table_refused
          || (waddr_sensors && (wdata[SENSOR_COUNT_W-1:0] > SENSOR_COUNT_W'(SENSOR_MAX)));
    end else begin
      case (waddr)
        ADDR_LAUNCH_DELAY: write_error = (wdata[15:0] < 16'(LAUNCH_DELAY_MIN));
        ADDR_RING_BASE_LO: write_error = ring_locked;
        ADDR_RING_BASE_HI: write_error = ring_locked;
        ADDR_RING_SLOTS:
        write_error = ring_locked || (wdata == '0) || (wdata > CSR_DATA_W'(RING_SLOTS_MAX));
        ADDR_SLOT_PAGES: write_error = ring_locked || (wdata[15:0] == '0);
        ADDR_CONSUMER: write_error = ({1'b0, wdata} >= (CSR_DATA_W + 1)'({ring_slots_r, 1'b0}));
        ADDR_EVENT_BASE_LO: write_error = ring_locked;
        ADDR_EVENT_BASE_HI: write_error = ring_locked;
        ADDR_EVENT_RECORDS:
        write_error = ring_locked || !$onehot(wdata[EVENT_INDEX_W-1:0]) ||
            (wdata[EVENT_INDEX_W-1:0] < EVENT_INDEX_W'(EVENT_RECORDS_MIN));
        ADDR_EVENT_CONSUMER:
        write_error = ({1'b0, wdata[EVENT_INDEX_W-1:0]} >= {event_records_r, 1'b0});
        default: write_error = 1'b0;
      endcase
    end
  end

  // a commit waits for the check pipeline to see the latest staging write, a
  // table access for a clock that the datapath leaves free, and a write for the
  // end of a table read, so that the read returns the table as it was handled
  assign table_busy = table_read_s1_r || table_read_s2_r;
  assign write_stall = (commit_request && (check_wait_r != '0)) || table_busy
      || (waddr_bitmap && bitmap_busy) || (waddr_sensor && sensor_busy)
      || (waddr_threshold && threshold_busy);
  assign write_go = aw_held_r && w_held_r && !bvalid_r && !write_stall;
  assign read_go = ar_held_r && !rvalid_r && !write_go && !table_busy
      && !(raddr_bitmap && bitmap_busy) && !(raddr_sensor && sensor_busy)
      && !(raddr_threshold && threshold_busy);

  assign o_csr_awready = alive_r && i_rst_n && !aw_held_r;
  assign o_csr_wready = alive_r && i_rst_n && !w_held_r;
  assign o_csr_arready = alive_r && i_rst_n && !ar_held_r;
  assign o_csr_bvalid = bvalid_r && i_rst_n;
  assign o_csr_bresp = bresp_r;
  assign o_csr_rvalid = rvalid_r && i_rst_n;
  assign o_csr_rdata = rdata_r;
  assign o_csr_rresp = RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
      aw_held_r <= 1'b0;
      w_held_r <= 1'b0;
      bvalid_r <= 1'b0;
      ar_held_r <= 1'b0;
      rvalid_r <= 1'b0;
      table_read_s1_r <= 1'b0;
      table_read_s2_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
      if (o_csr_awready && i_csr_awvalid) begin
        aw_held_r <= 1'b1;
      end else if (write_go) begin
        aw_held_r <= 1'b0;
      end
      if (o_csr_wready && i_csr_wvalid) begin
        w_held_r <= 1'b1;
      end else if (write_go) begin
        w_held_r <= 1'b0;
      end
      if (write_go) begin
        bvalid_r <= 1'b1;
      end else if (i_csr_bready) begin
        bvalid_r <= 1'b0;
      end
      if (o_csr_arready && i_csr_arvalid) begin
        ar_held_r <= 1'b1;
      end else if (read_go) begin
        ar_held_r <= 1'b0;
      end
      table_read_s1_r <= read_go && raddr_ram;
      table_read_s2_r <= table_read_s1_r;
      if ((read_go && !raddr_ram) || table_read_s2_r) begin
        rvalid_r <= 1'b1;
      end else if (i_csr_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_csr_awready && i_csr_awvalid) begin
      aw_addr_r <= i_csr_awaddr[CSR_ADDR_W-1:2];
    end
    if (o_csr_wready && i_csr_wvalid) begin
      w_data_r <= i_csr_wdata;
    end
    if (o_csr_arready && i_csr_arvalid) begin
      ar_addr_r <= i_csr_araddr[CSR_ADDR_W-1:2];
    end
    if (write_go) begin
      bresp_r <= write_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // commit checks
  logic               check_fail_r;
  logic [CAUSE_W-1:0] check_cause_r;

  mth_regs_check #(
      .VARIANT(VARIANT),
      .MAX_BINS(MAX_BINS),
      .MAX_CODE_LOG2(MAX_CODE_LOG2)
  ) u_check (
      .i_clk(i_clk),
      .i_staged(staged_r),
      .i_grid_period(grid_period_r),
      .i_slot_pages(slot_pages_r),
      .i_sensor_count(sensor_count_r),
      .o_fail(check_fail_r),
      .o_cause(check_cause_r)
  );

  // apply and drain
  logic              apply;
  logic              drain_end;
  logic              layout_changed;
  logic              enable_rise;
  logic              launched_any;
  logic [SHOT_W-1:0] launched_last;
  logic              done_any;
  logic [SHOT_W-1:0] done_last;

  assign apply = apply_wait_r && (!i_running || i_pair_boundary);
  assign drain_end = draining_r && (drain_idle_r || (i_shot_done && (i_shot_done_num == drain_shot_r)));
  // with M above 1 the accumulator of an output holds the boxcar in increment
  // mode, so a change of ACCUMULATE must re-initialize
  assign layout_changed = (staged_r.bin_count != active_r.bin_count)
      || (staged_r.bin_offset != active_r.bin_offset) || (staged_r.gauge != active_r.gauge)
      || (staged_r.fiber_enable != active_r.fiber_enable)
      || (staged_r.decimate_pairs != active_r.decimate_pairs)
      || (staged_r.decimate_bins != active_r.decimate_bins)
      || ((staged_r.accumulate != active_r.accumulate)
          && (staged_r.decimate_pairs > DECIMATE_PAIRS_W'(1)));
  assign enable_rise = write_go && (waddr == ADDR_CONTROL) && wdata[0] && !enable_r;
  assign launched_any = launched_r || i_launch;
  assign launched_last = i_launch ? i_launch_shot : launched_shot_r;
  assign done_any = done_r || i_shot_done;
  assign done_last = i_shot_done ? i_shot_done_num : done_shot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launched_r <= 1'b0;
      done_r <= 1'b0;
      draining_r <= 1'b0;
      apply_wait_r <= 1'b0;
      active_r <= bank_reset();
    end else begin
      launched_r <= launched_any;
      done_r <= done_any;
      if (apply) begin
        active_r <= staged_r;
        active_r.epoch <= active_r.epoch + 1'b1;
        active_r.layout_epoch <= active_r.layout_epoch + EPOCH_W'(layout_changed || enable_rise);
        apply_wait_r <= 1'b0;
        draining_r <= 1'b1;
      end else begin
        if (enable_rise) begin
          active_r.layout_epoch <= active_r.layout_epoch + 1'b1;
        end
        if (drain_end) begin
          draining_r <= 1'b0;
        end
        if (write_go && commit_request && !check_fail_r) begin
          apply_wait_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      launched_shot_r <= i_launch_shot;
    end
    if (i_shot_done) begin
      done_shot_r <= i_shot_done_num;
    end
    if (apply) begin
      drain_shot_r <= launched_last;
      drain_idle_r <= !launched_any || (done_any && (done_last == launched_last));
    end
  end

  // host writes
  logic [EV_COUNT-1:0] irq_status_nxt;
  logic [EV_COUNT-1:0] irq_enable_nxt;

  always_comb begin
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    if (write_go && (waddr == ADDR_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_nxt & ~wdata[EV_COUNT-1:0];
    end
    if (write_go && (waddr == ADDR_IRQ_ENABLE)) begin
      irq_enable_nxt = wdata[EV_COUNT-1:0];
    end
    irq_status_nxt = irq_status_nxt | i_events;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      resync_r <= 1'b0;
      pending_r <= 1'b0;
      replaced_fibers_r <= '0;
      error_r <= 1'b0;
      cause_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      seconds_value_r <= '0;
      seconds_set_r <= 1'b0;
      seconds_latch_r <= '0;
      grid_period_r <= '0;
      grid_offset_r <= '0;
      launch_delay_r <= 16'(LAUNCH_DELAY_MIN);
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
      ring_slots_r <= INDEX_W'(1);
      slot_pages_r <= 16'd1;
      consumer_r <= '0;
      event_base_lo_r <= '0;
      event_base_hi_r <= '0;
      event_records_r <= EVENT_INDEX_W'(EVENT_RECORDS_MIN);
      event_consumer_r <= '0;
      staged_r <= bank_reset();
      check_wait_r <= 2'(CHECK_CLOCKS);
      sensor_count_r <= '0;
    end else begin
      resync_r <= 1'b0;
      seconds_set_r <= 1'b0;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      if (check_wait_r != '0) begin
        check_wait_r <= check_wait_r - 1'b1;
      end
      if (drain_end) begin
        pending_r <= 1'b0;
      end
      if (read_go && (ar_addr_r == ADDR_TICKS)) begin
        seconds_latch_r <= i_time.seconds;
      end
      if (write_go && !write_error) begin
        if (check_input_write) begin
          check_wait_r <= 2'(CHECK_CLOCKS);
        end
        if (waddr_tail) begin
          staged_r <= bank_tail_write(staged_r, 2'(waddr - ADDR_STAGING_TAIL), wdata);
        end else if (staging_write) begin
          staged_r <= bank_write(staged_r, 4'(waddr - ADDR_STAGING), wdata);
        end
        if (waddr_sensors) begin
          sensor_count_r[waddr[FIBER_W-1:0]] <= wdata[SENSOR_COUNT_W-1:0];
        end
        case (waddr)
          ADDR_CONTROL: begin
            enable_r <= wdata[0];
            resync_r <= wdata[0] && wdata[1];
          end
          ADDR_COMMIT: begin
            if (commit_request) begin
              pending_r <= !check_fail_r;
              replaced_fibers_r <= active_r.fiber_enable;
              error_r <= check_fail_r;
              if (check_fail_r) begin
                cause_r <= check_cause_r;
              end
            end
          end
          ADDR_SECONDS_SET: begin
            seconds_value_r <= wdata;
            seconds_set_r   <= 1'b1;
          end
          ADDR_GRID_PERIOD: grid_period_r <= wdata;
          ADDR_GRID_OFFSET: grid_offset_r <= wdata;
          ADDR_LAUNCH_DELAY: launch_delay_r <= wdata[15:0];
          ADDR_RING_BASE_LO: ring_base_lo_r <= wdata[31:12];
          ADDR_RING_BASE_HI: ring_base_hi_r <= wdata[7:0];
          ADDR_RING_SLOTS: ring_slots_r <= INDEX_W'(wdata);
          ADDR_SLOT_PAGES: slot_pages_r <= wdata[15:0];
          ADDR_CONSUMER: consumer_r <= INDEX_W'(wdata);
          ADDR_EVENT_BASE_LO: event_base_lo_r <= wdata[31:12];
          ADDR_EVENT_BASE_HI: event_base_hi_r <= wdata[7:0];
          ADDR_EVENT_RECORDS: event_records_r <= EVENT_INDEX_W'(wdata);
          ADDR_EVENT_CONSUMER: event_consumer_r <= EVENT_INDEX_W'(wdata);
          default: ;
        endcase
      end
    end
  end

  // event counters
  always_ff @(posedge i_clk) begin
    for (int event_index = 0; event_index < EV_COUNT; event_index++) begin
      if (!i_rst_n) begin
        count_r[event_index] <= '0;
      end else if (i_events[event_index]) begin
        count_r[event_index] <= count_r[event_index] + 1'b1;
      end
    end
  end

  // read data
  logic [CSR_DATA_W-1:0] read_word;

  always_comb begin
    for (int event_index = 0; event_index < EV_COUNT; event_index++) begin
      count_select[event_index] = raddr == ADDR_COUNT + WORD_ADDR_W'(event_index);
    end
  end

  always_comb begin
    read_word = '0;
    if (count_select != '0) begin
      for (int event_index = 0; event_index < EV_COUNT; event_index++) begin
        if (count_select[event_index]) begin
          read_word = count_r[event_index];
        end
      end
    end else if (is_bank(raddr, ADDR_STAGING)) begin
      read_word = bank_read(staged_r, 4'(raddr - ADDR_STAGING));
    end else if (is_bank(raddr, ADDR_ACTIVE)) begin
      read_word = bank_read(active_r, 4'(raddr - ADDR_ACTIVE));
    end else if (is_tail(raddr, ADDR_STAGING_TAIL)) begin
      read_word = bank_tail_read(
        staged_r.laser_average,
        staged_r.decimate_pairs,
        staged_r.decimate_bins,
        staged_r.event_enable,
        staged_r.event_zone,
        staged_r.event_limit,
        2'(raddr - ADDR_STAGING_TAIL)
      );
    end else if (is_tail(raddr, ADDR_ACTIVE_TAIL)) begin
      read_word = bank_tail_read(
        active_r.laser_average,
        active_r.decimate_pairs,
        active_r.decimate_bins,
        active_r.event_enable,
        active_r.event_zone,
        active_r.event_limit,
        2'(raddr - ADDR_ACTIVE_TAIL)
      );
    end else if (is_sensors(raddr)) begin
      read_word[SENSOR_COUNT_W-1:0] = sensor_count_r[raddr[FIBER_W-1:0]];
    end else begin
      case (raddr)
        ADDR_ID: read_word = BLOCK_ID;
        ADDR_CAPS: read_word = {CAPS_BINS, 8'h00, 4'(MAX_CODE_LOG2), 3'b000, VARIANT == VARIANT_S};
        ADDR_CONTROL: read_word[0] = enable_r;
        ADDR_COMMIT: read_word[15:0] = {cause_r, 6'b000000, error_r, pending_r};
        ADDR_STATUS:
        read_word[4:0] = {i_dma_idle, i_timing_locked, i_ref_fault, i_lost_lock, i_running};
        ADDR_IRQ_STATUS: read_word[EV_COUNT-1:0] = irq_status_r;
        ADDR_IRQ_ENABLE: read_word[EV_COUNT-1:0] = irq_enable_r;
        ADDR_SECONDS_SET: read_word = seconds_value_r;
        ADDR_TICKS: read_word = i_time.ticks;
        ADDR_SECONDS: read_word = seconds_latch_r;
        ADDR_LOOP_FREQ: read_word = CSR_DATA_W'($signed(i_track_freq));
        ADDR_LOOP_DELAY: read_word[DELAY_W-1:0] = i_track_delay;
        ADDR_VERSION: read_word = VERSION;
        ADDR_LASER_STATUS: begin
          read_word[0] = i_laser_status.locked;
          read_word[LASER_STAGE_W:1] = i_laser_status.stage;
          read_word[LASER_STAGE_W+1] = i_laser_status.settled;
          read_word[31:16] = i_laser_status.mag;
        end
        ADDR_LASER_FREQ: read_word = i_laser_status.freq;
        ADDR_GRID_PERIOD: read_word = grid_period_r;
        ADDR_GRID_OFFSET: read_word = grid_offset_r;
        ADDR_LAUNCH_DELAY: read_word[15:0] = launch_delay_r;
        ADDR_RING_BASE_LO: read_word[31:12] = ring_base_lo_r;
        ADDR_RING_BASE_HI: read_word[7:0] = ring_base_hi_r;
        ADDR_RING_SLOTS: read_word[INDEX_W-1:0] = ring_slots_r;
        ADDR_SLOT_PAGES: read_word[15:0] = slot_pages_r;
        ADDR_PRODUCER: read_word[INDEX_W-1:0] = i_producer;
        ADDR_CONSUMER: read_word[INDEX_W-1:0] = consumer_r;
        ADDR_EVENT_BASE_LO: read_word[31:12] = event_base_lo_r;
        ADDR_EVENT_BASE_HI: read_word[7:0] = event_base_hi_r;
        ADDR_EVENT_RECORDS: read_word[EVENT_INDEX_W-1:0] = event_records_r;
        ADDR_EVENT_PRODUCER: read_word[EVENT_INDEX_W-1:0] = i_event_producer;
        ADDR_EVENT_CONSUMER: read_word[EVENT_INDEX_W-1:0] = event_consumer_r;
        ADDR_EPOCH: read_word[15:0] = {active_r.layout_epoch, active_r.epoch};
        default: read_word = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    table_sensor_s1_r <= raddr_sensor;
    table_sensor_s2_r <= table_sensor_s1_r;
    table_threshold_s1_r <= raddr_threshold;
    table_threshold_s2_r <= table_threshold_s1_r;
    if (table_read_s2_r && table_threshold_s2_r) begin
      rdata_r <= CSR_DATA_W'(o_threshold);
    end else if (table_read_s2_r) begin
      rdata_r <= table_word;
    end else if (read_go) begin
      rdata_r <= read_word;
    end
  end

  // outputs
  assign o_cfg = active_r;
  assign o_grid.period = grid_period_r;
  assign o_grid.offset = grid_offset_r;
  assign o_grid.launch_delay = launch_delay_r;
  assign o_enable = enable_r;
  assign o_resync = resync_r;
  assign o_seconds_set = seconds_set_r;
  assign o_seconds_value = seconds_value_r;
  assign o_ring_base = {ring_base_hi_r, ring_base_lo_r, 12'h000};
  assign o_ring_slots = ring_slots_r;
  assign o_slot_pages = slot_pages_r;
  assign o_consumer = consumer_r;
  assign o_event_base = {event_base_hi_r, event_base_lo_r, 12'h000};
  assign o_event_records = event_records_r;
  assign o_event_consumer = event_consumer_r;
  assign o_irq = irq_r && i_rst_n;

  // protection and write strobes are not used by this slave
  logic unused_inputs;
  assign unused_inputs = ^{i_csr_awprot, i_csr_arprot, i_csr_wstrb, i_csr_awaddr[1:0], i_csr_araddr[1:0]};

  // S tables
  assign host_bitmap = (write_go && waddr_bitmap && !write_error) || (read_go && raddr_bitmap);
  assign host_sensor = (write_go && waddr_sensor && !write_error) || (read_go && raddr_sensor);
  assign host_addr = write_go ? waddr[SENSOR_SPACE_W-1:0] : raddr[SENSOR_SPACE_W-1:0];
  assign o_sensor_count = sensor_count_r;

  // thresholds
  assign host_threshold = (write_go && waddr_threshold) || (read_go && raddr_threshold);
  assign threshold_addr = THRESHOLD_ADDR_W'(write_go ? waddr - ADDR_THRESHOLD : raddr - ADDR_THRESHOLD);

  mth_regs_thresholds #(
      .VARIANT(VARIANT)
  ) u_thresholds (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_threshold_read(i_threshold_read),
      .i_threshold_addr(i_threshold_addr),
      .o_threshold(o_threshold),
      .o_busy(threshold_busy),
      .i_host_access(host_threshold),
      .i_host_write(write_go),
      .i_host_addr(threshold_addr),
      .i_host_data(wdata[EVENT_THRESHOLD_W-1:0])
  );

  if (HAS_TABLES) begin : g_tables
    sensor_t host_sensor_data;

    assign host_sensor_data.first  = wdata[REFLECTOR_W-1:0];
    assign host_sensor_data.second = wdata[16+:REFLECTOR_W];

    mth_regs_tables #(
        .MAX_BINS(MAX_BINS)
    ) u_tables (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_bitmap_read(i_bitmap_read),
        .i_bitmap_addr(i_bitmap_addr),
        .o_bitmap_data(o_bitmap_data),
        .i_sensor_read(i_sensor_read),
        .i_sensor_addr(i_sensor_addr),
        .o_sensor_data(o_sensor_data),
        .o_bitmap_busy(bitmap_busy),
        .o_sensor_busy(sensor_busy),
        .i_host_bitmap(host_bitmap),
        .i_host_sensor(host_sensor),
        .i_host_write(write_go),
        .i_host_bitmap_addr(host_addr[BITMAP_SPACE_W-1:0]),
        .i_host_sensor_addr(host_addr),
        .i_host_bitmap_data(wdata),
        .i_host_sensor_data(host_sensor_data)
    );

    always_comb begin
      table_word = '0;
      if (table_sensor_s2_r) begin
        table_word[REFLECTOR_W-1:0] = o_sensor_data.first;
        table_word[16+:REFLECTOR_W] = o_sensor_data.second;
      end else begin
        table_word = o_bitmap_data;
      end
    end
  end else begin : g_no_tables
    assign o_bitmap_data = '0;
    assign o_sensor_data = '0;
    assign bitmap_busy = 1'b0;
    assign sensor_busy = 1'b0;
    assign table_word = '0;

    logic unused_tables;
    assign unused_tables = ^{i_bitmap_read, i_bitmap_addr, i_sensor_read, i_sensor_addr, host_bitmap,
                             host_sensor, host_addr, table_sensor_s2_r};
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ))
  else $error("mth_regs: write response dropped or changed before bready");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csr_rvalid && !i_csr_rready |=> o_csr_rvalid && $stable(
      o_csr_rdata
  ))
  else $error("mth_regs: read data dropped or changed before rready");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_go && read_go))
  else $error("mth_regs: read and write executed in one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_wait_r |-> pending_r)
  else $error("mth_regs: apply waiting without pending");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) draining_r |-> pending_r)
  else $error("mth_regs: drain without pending");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_cfg
  ) |-> $past(
      apply
  ) || $past(
      enable_rise
  ) || !$past(
      i_rst_n
  ))
  else $error("mth_regs: active bank changed outside an apply");

  // A threshold access waits only for the datapath and for a table read in
  // flight, so it is handled in the first clock that leaves the RAM free.
  logic threshold_write_waiting;
  logic threshold_read_waiting;

  assign threshold_write_waiting = aw_held_r && w_held_r && !bvalid_r && waddr_threshold;
  assign threshold_read_waiting  = ar_held_r && !rvalid_r && raddr_threshold;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      threshold_write_waiting && !threshold_busy && !table_busy |-> write_go)
  else $error("mth_regs: threshold write not handled in a free clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      threshold_read_waiting && !threshold_busy && !table_busy && !write_go |-> read_go)
  else $error("mth_regs: threshold read not handled in a free clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_go && waddr_threshold |-> !write_error)
  else $error("mth_regs: threshold write refused");

  // the active bank only ever takes a bank that passed checks 13 and 14
  logic active_pairs_ok;
  logic active_bins_ok;
  logic active_group_fits;
  logic active_decimation_ok;
  logic decimation_changed;

  assign active_pairs_ok = (o_cfg.decimate_pairs != '0)
      && (o_cfg.decimate_pairs <= DECIMATE_PAIRS_W'(DECIMATE_PAIRS_MAX));
  assign active_bins_ok = $onehot(o_cfg.decimate_bins);
  assign active_group_fits = HAS_TABLES ? (o_cfg.decimate_bins == DECIMATE_BINS_W'(1))
      : (o_cfg.bin_count >= BIN_W'(o_cfg.gauge) + BIN_W'(o_cfg.decimate_bins));
  assign active_decimation_ok = active_pairs_ok && active_bins_ok && active_group_fits;
  assign decimation_changed = (staged_r.decimate_pairs != active_r.decimate_pairs)
      || (staged_r.decimate_bins != active_r.decimate_bins);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_decimation_ok)
  else $error("mth_regs: active bank holds a decimation that no commit accepts");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply && decimation_changed |=>
      o_cfg.layout_epoch == $past(
      o_cfg.layout_epoch
  ) + 1'b1)
  else $error("mth_regs: decimation changed without a new layout epoch");

  // cover points, registered first since the simulator samples input terms late
  logic cover_commit_at_boundary_r;
  logic cover_commit_while_stopped_r;
  logic cover_commit_refused_r;
  logic cover_commit_meets_boundary_r;
  logic cover_drain_by_shot_done_r;
  logic cover_staging_write_refused_r;
  logic cover_enable_meets_apply_r;
  logic cover_irq_clear_meets_event_r;
  logic cover_count_read_meets_increment_r;
  logic cover_ticks_read_at_wrap_r;
  logic cover_read_waits_for_write_r;
  logic consumer_write_r;
  logic cover_consumer_meets_frame_r;
  logic cover_table_waits_for_datapath_r;
  logic cover_table_write_refused_by_staging_r;
  logic cover_table_write_meets_apply_r;
  logic threshold_waited_r;
  logic cover_threshold_waits_for_datapath_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_commit_at_boundary_r <= 1'b0;
      cover_commit_while_stopped_r <= 1'b0;
      cover_commit_refused_r <= 1'b0;
      cover_commit_meets_boundary_r <= 1'b0;
      cover_drain_by_shot_done_r <= 1'b0;
      cover_staging_write_refused_r <= 1'b0;
      cover_enable_meets_apply_r <= 1'b0;
      cover_irq_clear_meets_event_r <= 1'b0;
      cover_count_read_meets_increment_r <= 1'b0;
      cover_ticks_read_at_wrap_r <= 1'b0;
      cover_read_waits_for_write_r <= 1'b0;
      consumer_write_r <= 1'b0;
      cover_consumer_meets_frame_r <= 1'b0;
      cover_table_waits_for_datapath_r <= 1'b0;
      cover_table_write_refused_by_staging_r <= 1'b0;
      cover_table_write_meets_apply_r <= 1'b0;
      threshold_waited_r <= 1'b0;
      cover_threshold_waits_for_datapath_r <= 1'b0;
    end else begin
      cover_commit_at_boundary_r <= apply && i_running && i_pair_boundary;
      cover_commit_while_stopped_r <= apply && !i_running;
      cover_commit_refused_r <= write_go && commit_request && check_fail_r;
      cover_commit_meets_boundary_r <= write_go && commit_request && !check_fail_r && i_running && i_pair_boundary;
      cover_drain_by_shot_done_r <= drain_end && !drain_idle_r;
      cover_staging_write_refused_r <= write_go && staging_write && pending_r;
      cover_enable_meets_apply_r <= enable_rise && apply;
      cover_irq_clear_meets_event_r <= write_go && (waddr == ADDR_IRQ_STATUS) && |(wdata[EV_COUNT-1:0] & i_events);
      cover_count_read_meets_increment_r <= read_go && ((count_select & i_events) != '0);
      cover_ticks_read_at_wrap_r <= read_go && (raddr == ADDR_TICKS) && (i_time.ticks == '0);
      cover_read_waits_for_write_r <= write_go && ar_held_r && !rvalid_r;
      consumer_write_r <= write_go && !write_error && (waddr == ADDR_CONSUMER);
      cover_consumer_meets_frame_r <= consumer_write_r && i_events[EV_FRAME];
      cover_table_waits_for_datapath_r <= (ar_held_r && !rvalid_r && !table_busy
          && ((raddr_bitmap && bitmap_busy) || (raddr_sensor && sensor_busy)))
          || (aw_held_r && w_held_r && !bvalid_r
          && ((waddr_bitmap && bitmap_busy) || (waddr_sensor && sensor_busy)));
      cover_table_write_refused_by_staging_r <= write_go && waddr_table
          && !active_r.fiber_enable[waddr_fiber] && pending_r && staged_r.fiber_enable[waddr_fiber];
      cover_table_write_meets_apply_r <= write_go && waddr_table && apply;
      if (host_threshold) begin
        threshold_waited_r <= 1'b0;
      end else if ((threshold_write_waiting || threshold_read_waiting) && threshold_busy) begin
        threshold_waited_r <= 1'b1;
      end
      cover_threshold_waits_for_datapath_r <= host_threshold && threshold_waited_r;
    end
  end

  cover_commit_at_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_at_boundary_r);
  cover_commit_while_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_while_stopped_r);
  cover_commit_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_refused_r);
  cover_commit_meets_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_meets_boundary_r);
  cover_drain_by_shot_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drain_by_shot_done_r);
  cover_staging_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_staging_write_refused_r);
  cover_enable_meets_apply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_enable_meets_apply_r);
  cover_irq_clear_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_irq_clear_meets_event_r);
  cover_count_read_meets_increment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_count_read_meets_increment_r);
  cover_ticks_read_at_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_ticks_read_at_wrap_r);
  cover_read_waits_for_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_read_waits_for_write_r);
  cover_consumer_meets_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_consumer_meets_frame_r);
  cover_table_waits_for_datapath :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_table_waits_for_datapath_r);
  cover_table_write_refused_by_staging :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_table_write_refused_by_staging_r);
  cover_table_write_meets_apply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_table_write_meets_apply_r);
  cover_threshold_waits_for_datapath :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_threshold_waits_for_datapath_r);
`endif

endmodule

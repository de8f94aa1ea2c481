module mth_top
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768,
    parameter int MAX_CODE_LOG2 = CODE_LOG2_MAX,
    parameter int CLOCKS_PER_SECOND = 480_000_000,
    parameter int RING_SLOTS_MAX = 65536
) (
    input logic i_clk,
    input logic i_rst_n,

    // converter lanes
    input logic [LANE_COUNT-1:0][SAMPLE_W-1:0] i_lane,

    // timing card
    input logic i_ref_tick,
    input logic i_pps,

    // modulator and gate
    output logic o_code_bit,
    output logic o_ao_gate,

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

    // frame ring master
    output logic                  o_mem_awvalid,
    input  logic                  i_mem_awready,
    output logic [  MEM_ID_W-1:0] o_mem_awid,
    output logic [MEM_ADDR_W-1:0] o_mem_awaddr,
    output logic [           7:0] o_mem_awlen,
    output logic [           2:0] o_mem_awsize,
    output logic [           1:0] o_mem_awburst,
    output logic                  o_mem_awlock,
    output logic [           3:0] o_mem_awcache,
    output logic [           2:0] o_mem_awprot,
    output logic [           3:0] o_mem_awqos,
    output logic                  o_mem_wvalid,
    input  logic                  i_mem_wready,
    output logic [MEM_DATA_W-1:0] o_mem_wdata,
    output logic [MEM_STRB_W-1:0] o_mem_wstrb,
    output logic                  o_mem_wlast,
    input  logic                  i_mem_bvalid,
    output logic                  o_mem_bready,
    input  logic [  MEM_ID_W-1:0] i_mem_bid,
    input  logic [           1:0] i_mem_bresp,

    output logic o_irq
);

  localparam int LANES = sense_lanes(VARIANT);
  localparam int AUX_LANE = aux_lane(VARIANT);
  localparam int SLOT_W = $clog2(RING_SLOTS_MAX);

  // control
  cfg_t                                                      cfg;
  grid_t                                                     grid;
  logic                                                      enable;
  logic                                                      resync;
  logic                                                      seconds_set;
  logic          [        SECONDS_W-1:0]                     seconds_value;
  logic          [       MEM_ADDR_W-1:0]                     ring_base;
  logic          [             SLOT_W:0]                     ring_slots;
  logic          [                 15:0]                     slot_pages;
  logic          [             SLOT_W:0]                     consumer;
  logic          [             SLOT_W:0]                     producer;
  logic                                                      dma_idle;
  logic          [         EV_COUNT-1:0]                     events;

  // event triggers
  logic          [       MEM_ADDR_W-1:0]                     event_base;
  logic          [    EVENT_INDEX_W-1:0]                     event_records;
  logic          [    EVENT_INDEX_W-1:0]                     event_consumer;
  logic          [    EVENT_INDEX_W-1:0]                     event_producer;
  logic                                                      threshold_read;
  logic          [ THRESHOLD_ADDR_W-1:0]                     threshold_addr;
  logic          [EVENT_THRESHOLD_W-1:0]                     threshold;
  logic          [    EVENT_LIMIT_W-1:0]                     event_room;
  logic                                                      event_valid;
  event_t                                                    event_record;
  logic                                                      event_limited;
  logic                                                      group_end;
  logic                                                      group_more;
  logic          [           SHOT_W-1:0]                     group_pair;
  logic          [         EV_COUNT-1:0]                     unwrap_events;

  // S tables
  logic                                                      bitmap_read;
  logic          [    BITMAP_ADDR_W-1:0]                     bitmap_addr;
  logic          [ BITMAP_WORD_BINS-1:0]                     bitmap_data;
  logic                                                      sensor_read;
  logic          [    SENSOR_ADDR_W-1:0]                     sensor_addr;
  sensor_t                                                   sensor_data;
  logic          [        FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] sensor_count;

  // timebase
  logic                                                      launch;
  shot_t                                                     shot;
  logic                                                      pair_boundary;
  logic                                                      running;
  time_t                                                     now;
  logic                                                      lost_lock;
  logic                                                      ref_fault;
  logic          [         EV_COUNT-1:0]                     timebase_events;

  // reference path
  logic          [          DELAY_W-1:0]                     ref_delay;
  logic                                                      ref_valid;
  logic                                                      ref_first;
  logic                                                      ref_mid;
  logic          [           CHIP_W-1:0]                     ref_i;
  logic          [           CHIP_W-1:0]                     ref_q;
  logic                                                      unused_ref_clip;
  logic          [          DELAY_W-1:0]                     track_delay;
  logic          [           FREQ_W-1:0]                     track_freq;
  logic          [           FREQ_W-1:0]                     freq_average;
  logic                                                      timing_locked;
  logic                                                      burst_valid;
  burst_t                                                    burst;
  logic          [                  7:0]                     ref_window;
  logic                                                      verdict_valid;
  logic                                                      verdict_missing;
  logic                                                      verdict_jump;
  logic                                                      verdict_update;
  logic                                                      result_valid;
  logic                                                      result_clipped;
  logic signed   [                 11:0]                     result_offset;

  // sensing lanes
  logic          [            LANES-1:0]                     chip_valid;
  logic          [            LANES-1:0]                     chip_first;
  logic          [            LANES-1:0]                     chip_clip;
  logic          [            LANES-1:0][        CHIP_W-1:0] chip_i;
  logic          [            LANES-1:0][        CHIP_W-1:0] chip_q;

  // laser correction
  logic                                                      aux_valid;
  logic                                                      aux_first;
  logic                                                      aux_clip;
  logic          [           CHIP_W-1:0]                     aux_i;
  logic          [           CHIP_W-1:0]                     aux_q;
  logic                                                      angle_valid;
  logic                                                      angle_first;
  logic          [            NCO_W-1:0]                     angle;
  laser_status_t                                             laser_status;
  logic                                                      laser_verdict_valid;
  logic          [           SHOT_W-1:0]                     trailer_shot;
  trailer_t                                                  trailer;
  logic                                                      laser_degraded;
  logic          [         EV_COUNT-1:0]                     laser_events;

  // slot stream
  logic                                                      derot_valid;
  logic                                                      derot_first;
  logic          [           LANE_W-1:0]                     derot_lane;
  logic          [           CHIP_W-1:0]                     derot_i;
  logic          [           CHIP_W-1:0]                     derot_q;
  shot_t                                                     derot_ctx;

  logic                                                      corr_valid;
  logic                                                      corr_first;
  logic          [           LANE_W-1:0]                     corr_lane;
  logic          [           CORR_W-1:0]                     corr_a_i;
  logic          [           CORR_W-1:0]                     corr_a_q;
  logic          [           CORR_W-1:0]                     corr_b_i;
  logic          [           CORR_W-1:0]                     corr_b_q;
  shot_t                                                     corr_ctx;

  // bin stream
  logic                                                      bin_valid;
  logic                                                      bin_first;
  logic                                                      bin_last;
  logic          [           LANE_W-1:0]                     bin_lane;
  logic          [            SUM_W-1:0]                     bin_i;
  logic          [            SUM_W-1:0]                     bin_q;
  frame_ctx_t                                                bin_ctx;
  logic          [      REFLECTOR_W-1:0]                     bin_index;
  logic                                                      walk;
  logic          [        FIBER_MAX-1:0][        MARK_W-1:0] marks;
  logic                                                      header_valid;
  header_t                                                   header;
  logic          [           SHOT_W-1:0]                     header_shot;
  logic                                                      shot_end;
  logic          [           SHOT_W-1:0]                     shot_end_num;
  logic          [         EV_COUNT-1:0]                     pair_events;

  logic                                                      phase_valid;
  logic                                                      phase_first;
  logic                                                      phase_last;
  logic          [          PHASE_W-1:0]                     phase_value;
  logic          [            MAG_W-1:0]                     phase_mag;
  logic                                                      phase_fade;
  frame_ctx_t                                                phase_ctx;
  logic          [   SENSOR_INDEX_W-1:0]                     phase_index;
  logic                                                      phase_invalid;
  logic                                                      shot_done;
  logic          [           SHOT_W-1:0]                     shot_done_num;

  logic                                                      word_valid;
  logic                                                      word_first;
  logic                                                      word_last;
  logic          [           WORD_W-1:0]                     word;

  logic          [         EV_COUNT-1:0]                     dma_events;

  // registers
  mth_regs #(
      .VARIANT(VARIANT),
      .MAX_BINS(MAX_BINS),
      .MAX_CODE_LOG2(MAX_CODE_LOG2),
      .RING_SLOTS_MAX(RING_SLOTS_MAX)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_csr_awvalid(i_csr_awvalid),
      .o_csr_awready(o_csr_awready),
      .i_csr_awaddr(i_csr_awaddr),
      .i_csr_awprot(i_csr_awprot),
      .i_csr_wvalid(i_csr_wvalid),
      .o_csr_wready(o_csr_wready),
      .i_csr_wdata(i_csr_wdata),
      .i_csr_wstrb(i_csr_wstrb),
      .o_csr_bvalid(o_csr_bvalid),
      .i_csr_bready(i_csr_bready),
      .o_csr_bresp(o_csr_bresp),
      .i_csr_arvalid(i_csr_arvalid),
      .o_csr_arready(o_csr_arready),
      .i_csr_araddr(i_csr_araddr),
      .i_csr_arprot(i_csr_arprot),
      .o_csr_rvalid(o_csr_rvalid),
      .i_csr_rready(i_csr_rready),
      .o_csr_rdata(o_csr_rdata),
      .o_csr_rresp(o_csr_rresp),
      .o_cfg(cfg),
      .o_grid(grid),
      .o_enable(enable),
      .o_resync(resync),
      .o_seconds_set(seconds_set),
      .o_seconds_value(seconds_value),
      .o_ring_base(ring_base),
      .o_ring_slots(ring_slots),
      .o_slot_pages(slot_pages),
      .o_consumer(consumer),
      .i_producer(producer),
      .i_dma_idle(dma_idle),
      .o_event_base(event_base),
      .o_event_records(event_records),
      .o_event_consumer(event_consumer),
      .i_event_producer(event_producer),
      .i_threshold_read(threshold_read),
      .i_threshold_addr(threshold_addr),
      .o_threshold(threshold),
      .i_pair_boundary(pair_boundary),
      .i_running(running),
      .i_launch(launch),
      .i_launch_shot(shot.shot),
      .i_shot_done(shot_done),
      .i_shot_done_num(shot_done_num),
      .i_bitmap_read(bitmap_read),
      .i_bitmap_addr(bitmap_addr),
      .o_bitmap_data(bitmap_data),
      .i_sensor_read(sensor_read),
      .i_sensor_addr(sensor_addr),
      .o_sensor_data(sensor_data),
      .o_sensor_count(sensor_count),
      .i_time(now),
      .i_lost_lock(lost_lock),
      .i_ref_fault(ref_fault),
      .i_timing_locked(timing_locked),
      .i_track_delay(track_delay),
      .i_track_freq(track_freq),
      .i_laser_status(laser_status),
      .i_events(events),
      .o_irq(o_irq)
  );

  // launch grid and codes
  logic [LASER_AVERAGE_COUNT_W-1:0] average_count;

  mth_timebase #(
      .CLOCKS_PER_SECOND(CLOCKS_PER_SECOND)
  ) u_timebase (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ref_tick(i_ref_tick),
      .i_pps(i_pps),
      .i_enable(enable),
      .i_resync(resync),
      .i_grid(grid),
      .i_cfg(cfg),
      .i_seconds_set(seconds_set),
      .i_seconds_value(seconds_value),
      .i_track_delay(track_delay),
      .i_track_freq(track_freq),
      .i_freq_average(freq_average),
      .i_average_count(average_count),
      .i_timing_locked(timing_locked),
      .i_laser_locked(laser_status.locked),
      .o_code_bit(o_code_bit),
      .o_ao_gate(o_ao_gate),
      .o_launch(launch),
      .o_shot(shot),
      .o_pair_boundary(pair_boundary),
      .o_running(running),
      .o_time(now),
      .o_lost_lock(lost_lock),
      .o_ref_fault(ref_fault),
      .o_events(timebase_events),
      .o_laser_settled(laser_status.settled)
  );

  // reference lane
  mth_ddc #(
      .REFERENCE(1'b1)
  ) u_ddc_ref (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sample(i_lane[0]),
      .i_launch(launch),
      .i_delay(ref_delay),
      .o_valid(ref_valid),
      .o_first(ref_first),
      .o_mid(ref_mid),
      .o_clip(unused_ref_clip),
      .o_i(ref_i),
      .o_q(ref_q)
  );

  mth_timing u_timing (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(launch),
      .i_shot(shot),
      .i_ref_valid(ref_valid),
      .i_ref_first(ref_first),
      .i_ref_mid(ref_mid),
      .i_ref_i(ref_i),
      .i_ref_q(ref_q),
      .i_result_valid(result_valid),
      .i_result_clipped(result_clipped),
      .i_result_offset(result_offset),
      .o_ref_delay(ref_delay),
      .o_window(ref_window),
      .o_verdict_valid(verdict_valid),
      .o_verdict_missing(verdict_missing),
      .o_verdict_jump(verdict_jump),
      .o_verdict_update(verdict_update),
      .o_track_delay(track_delay),
      .o_locked(timing_locked)
  );

  mth_carrier u_carrier (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(launch),
      .i_shot(shot),
      .i_lane0(i_lane[0]),
      .i_ref_valid(ref_valid),
      .i_ref_first(ref_first),
      .i_ref_mid(ref_mid),
      .i_ref_i(ref_i),
      .i_ref_q(ref_q),
      .i_ref_delay(ref_delay),
      .i_window(ref_window),
      .i_verdict_valid(verdict_valid),
      .i_verdict_missing(verdict_missing),
      .i_verdict_jump(verdict_jump),
      .i_verdict_update(verdict_update),
      .o_result_valid(result_valid),
      .o_result_clipped(result_clipped),
      .o_result_offset(result_offset),
      .o_track_freq(track_freq),
      .o_freq_average(freq_average),
      .o_average_count(average_count),
      .o_burst_valid(burst_valid),
      .o_burst(burst)
  );

  // sensing lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic unused_mid;

    mth_ddc #(
        .REFERENCE(1'b0)
    ) u_ddc (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_sample(i_lane[lane+1]),
        .i_launch(launch),
        .i_delay(shot.held_delay),
        .o_valid(chip_valid[lane]),
        .o_first(chip_first[lane]),
        .o_mid(unused_mid),
        .o_clip(chip_clip[lane]),
        .o_i(chip_i[lane]),
        .o_q(chip_q[lane])
    );
  end

  // aux lane, on the sensing alignment
  // In S the aux lane is fiber 7's lane, and fiber 7 keeps its own fs/6 DDC.
  logic unused_aux_mid;
  logic unused_chip_clip;

  mth_ddc #(
      .REFERENCE(1'b0),
      .MIXER(mth_ddc_pkg::MIXER_FS4)
  ) u_ddc_aux (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sample(i_lane[AUX_LANE]),
      .i_launch(launch),
      .i_delay(shot.held_delay),
      .o_valid(aux_valid),
      .o_first(aux_first),
      .o_mid(unused_aux_mid),
      .o_clip(aux_clip),
      .o_i(aux_i),
      .o_q(aux_q)
  );

  assign unused_chip_clip = ^chip_clip;

  mth_laser u_laser (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(launch),
      .i_shot(shot),
      .i_cfg(cfg),
      .i_valid(aux_valid),
      .i_first(aux_first),
      .i_clip(aux_clip),
      .i_i(aux_i),
      .i_q(aux_q),
      .o_valid(angle_valid),
      .o_first(angle_first),
      .o_angle(angle),
      .o_locked(laser_status.locked),
      .o_stage(laser_status.stage),
      .o_freq(laser_status.freq),
      .o_mag(laser_status.mag),
      .o_verdict_valid(laser_verdict_valid),
      .o_verdict_shot(trailer_shot),
      .o_verdict(trailer),
      .o_degraded(laser_degraded)
  );

  always_comb begin
    laser_events = '0;
    laser_events[EV_LASER] = laser_degraded;
  end

  mth_derot #(
      .VARIANT(VARIANT),
      .MAX_CODE_LOG2(MAX_CODE_LOG2)
  ) u_derot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(launch),
      .i_shot(shot),
      .i_valid(chip_valid[0]),
      .i_first(chip_first[0]),
      .i_i(chip_i),
      .i_q(chip_q),
      .i_angle_valid(angle_valid),
      .i_angle_first(angle_first),
      .i_angle(angle),
      .o_valid(derot_valid),
      .o_first(derot_first),
      .o_lane(derot_lane),
      .o_i(derot_i),
      .o_q(derot_q),
      .o_ctx(derot_ctx)
  );

  mth_golay #(
      .VARIANT(VARIANT),
      .MAX_CODE_LOG2(MAX_CODE_LOG2)
  ) u_golay (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(derot_valid),
      .i_first(derot_first),
      .i_lane(derot_lane),
      .i_i(derot_i),
      .i_q(derot_q),
      .i_ctx(derot_ctx),
      .o_valid(corr_valid),
      .o_first(corr_first),
      .o_lane(corr_lane),
      .o_a_i(corr_a_i),
      .o_a_q(corr_a_q),
      .o_b_i(corr_b_i),
      .o_b_q(corr_b_q),
      .o_ctx(corr_ctx)
  );

  mth_pair #(
      .VARIANT (VARIANT),
      .MAX_BINS(MAX_BINS)
  ) u_pair (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(corr_valid),
      .i_first(corr_first),
      .i_lane(corr_lane),
      .i_a_i(corr_a_i),
      .i_a_q(corr_a_q),
      .i_b_i(corr_b_i),
      .i_b_q(corr_b_q),
      .i_ctx(corr_ctx),
      .i_burst_valid(burst_valid),
      .i_burst(burst),
      .i_sensor_count(sensor_count),
      .o_bitmap_read(bitmap_read),
      .o_bitmap_addr(bitmap_addr),
      .i_bitmap_data(bitmap_data),
      .o_valid(bin_valid),
      .o_first(bin_first),
      .o_last(bin_last),
      .o_lane(bin_lane),
      .o_i(bin_i),
      .o_q(bin_q),
      .o_ctx(bin_ctx),
      .o_index(bin_index),
      .o_walk(walk),
      .o_marks(marks),
      .o_header_valid(header_valid),
      .o_header(header),
      .o_header_shot(header_shot),
      .o_shot_end(shot_end),
      .o_shot_end_num(shot_end_num),
      .o_events(pair_events)
  );

  mth_phase #(
      .VARIANT (VARIANT),
      .MAX_BINS(MAX_BINS)
  ) u_phase (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bin_valid),
      .i_first(bin_first),
      .i_last(bin_last),
      .i_lane(bin_lane),
      .i_i(bin_i),
      .i_q(bin_q),
      .i_ctx(bin_ctx),
      .i_shot_end(shot_end),
      .i_shot_end_num(shot_end_num),
      .i_index(bin_index),
      .i_walk(walk),
      .i_marks(marks),
      .i_sensor_count(sensor_count),
      .o_sensor_read(sensor_read),
      .o_sensor_addr(sensor_addr),
      .i_sensor_data(sensor_data),
      .o_valid(phase_valid),
      .o_first(phase_first),
      .o_last(phase_last),
      .o_phase(phase_value),
      .o_mag(phase_mag),
      .o_fade(phase_fade),
      .o_ctx(phase_ctx),
      .o_index(phase_index),
      .o_invalid(phase_invalid),
      .o_shot_done(shot_done),
      .o_shot_done_num(shot_done_num)
  );

  mth_unwrap #(
      .VARIANT (VARIANT),
      .MAX_BINS(MAX_BINS)
  ) u_unwrap (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(phase_valid),
      .i_first(phase_first),
      .i_last(phase_last),
      .i_phase(phase_value),
      .i_mag(phase_mag),
      .i_fade(phase_fade),
      .i_ctx(phase_ctx),
      .i_index(phase_index),
      .i_invalid(phase_invalid),
      .o_threshold_read(threshold_read),
      .o_threshold_addr(threshold_addr),
      .i_threshold(threshold),
      .i_event_room(event_room),
      .o_event_valid(event_valid),
      .o_event(event_record),
      .o_event_limited(event_limited),
      .o_group_end(group_end),
      .o_group_more(group_more),
      .o_group_pair(group_pair),
      .o_valid(word_valid),
      .o_first(word_first),
      .o_last(word_last),
      .o_word(word)
  );

  always_comb begin
    unwrap_events = '0;
    unwrap_events[EV_EVENT_LIMIT] = event_limited;
  end

  mth_dma #(
      .RING_SLOTS_MAX(RING_SLOTS_MAX)
  ) u_dma (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable),
      .i_ring_base(ring_base),
      .i_ring_slots(ring_slots),
      .i_slot_pages(slot_pages),
      .i_consumer(consumer),
      .o_producer(producer),
      .o_idle(dma_idle),
      .i_header_valid(header_valid),
      .i_header(header),
      .i_header_shot(header_shot),
      .i_valid(word_valid),
      .i_first(word_first),
      .i_last(word_last),
      .i_word(word),
      .i_trailer_valid(laser_verdict_valid),
      .i_trailer_shot(trailer_shot),
      .i_trailer(trailer),
      .i_event_base(event_base),
      .i_event_records(event_records),
      .i_event_consumer(event_consumer),
      .o_event_producer(event_producer),
      .i_event_valid(event_valid),
      .i_event(event_record),
      .i_group_end(group_end),
      .i_group_more(group_more),
      .i_group_pair(group_pair),
      .o_event_room(event_room),
      .o_mem_awvalid(o_mem_awvalid),
      .i_mem_awready(i_mem_awready),
      .o_mem_awid(o_mem_awid),
      .o_mem_awaddr(o_mem_awaddr),
      .o_mem_awlen(o_mem_awlen),
      .o_mem_awsize(o_mem_awsize),
      .o_mem_awburst(o_mem_awburst),
      .o_mem_awlock(o_mem_awlock),
      .o_mem_awcache(o_mem_awcache),
      .o_mem_awprot(o_mem_awprot),
      .o_mem_awqos(o_mem_awqos),
      .o_mem_wvalid(o_mem_wvalid),
      .i_mem_wready(i_mem_wready),
      .o_mem_wdata(o_mem_wdata),
      .o_mem_wstrb(o_mem_wstrb),
      .o_mem_wlast(o_mem_wlast),
      .i_mem_bvalid(i_mem_bvalid),
      .o_mem_bready(o_mem_bready),
      .i_mem_bid(i_mem_bid),
      .i_mem_bresp(i_mem_bresp),
      .o_events(dma_events)
  );

  // each unit drives only its own event bits
  assign events = timebase_events | pair_events | dma_events | laser_events | unwrap_events;

  // lanes 6 to 8 carry nothing in D
  if (AUX_LANE < LANE_COUNT - 1) begin : g_unused_lanes
    logic unused_lanes;
    assign unused_lanes = ^i_lane[LANE_COUNT-1:AUX_LANE+1];
  end

`ifndef SYNTHESIS
  // the sensing DDCs share one alignment, so lane 0 speaks for all
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (chip_valid == {LANES{chip_valid[0]}}) && (chip_first == {LANES{chip_first[0]}}))
  else $error("mth_top: sensing lanes out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (aux_valid == chip_valid[0]) && (aux_first == chip_first[0]))
  else $error("mth_top: aux lane out of step with the sensing lanes");

  // A frame without outputs waits in mth_dma for the verdict of its pair, which
  // must come within the grid period. The period is taken from the launches of
  // the pair, A and B being consecutive grid points, because GRID_PERIOD may
  // have been written since the origin.
  localparam int SPACING_W = TICKS_W + 1;

  logic [SPACING_W-1:0]                launch_clocks_r;
  logic [          1:0]                spacing_valid_r;
  logic [          1:0][   SHOT_W-1:0] spacing_shot_r;
  logic [          1:0][SPACING_W-1:0] spacing_r;
  logic [SPACING_W-1:0]                header_spacing;
  logic                                header_spacing_found;
  logic                                empty_wait_r;
  logic [   SHOT_W-1:0]                empty_shot_r;
  logic [SPACING_W-1:0]                empty_limit_r;
  logic [SPACING_W-1:0]                empty_clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_clocks_r <= '0;
      spacing_valid_r <= '0;
      spacing_shot_r <= '0;
      spacing_r <= '0;
    end else if (launch) begin
      launch_clocks_r <= SPACING_W'(1);
      if (shot.after_a) begin
        spacing_valid_r <= {spacing_valid_r[0], 1'b1};
        spacing_shot_r <= {spacing_shot_r[0], shot.shot};
        spacing_r <= {spacing_r[0], launch_clocks_r};
      end
    end else if (launch_clocks_r != '1) begin
      launch_clocks_r <= launch_clocks_r + 1'b1;
    end
  end

  always_comb begin
    header_spacing_found = 1'b0;
    header_spacing = '1;
    for (int entry = 1; entry >= 0; entry--) begin
      if (spacing_valid_r[entry] && spacing_shot_r[entry] == header_shot) begin
        header_spacing_found = 1'b1;
        header_spacing = spacing_r[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_wait_r   <= 1'b0;
      empty_shot_r   <= '0;
      empty_limit_r  <= '0;
      empty_clocks_r <= '0;
    end else if (header_valid && header.outputs == '0) begin
      empty_wait_r   <= (trailer_shot != header_shot);
      empty_shot_r   <= header_shot;
      empty_limit_r  <= header_spacing;
      empty_clocks_r <= SPACING_W'(1);
    end else if (empty_wait_r) begin
      empty_wait_r   <= (trailer_shot != empty_shot_r);
      empty_clocks_r <= empty_clocks_r + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   header_valid && header.outputs == '0 |-> header_spacing_found)
  else $error("mth_top: frame without outputs from a pair whose launches were not seen");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   empty_wait_r |-> empty_clocks_r < empty_limit_r)
  else $error("mth_top: frame without outputs still waits for its verdict after a grid period");

  // An applied A was locked in the clock before its launch, and the average
  // holds 2^k updates once mth_carrier has restarted its count at the launch.
  // mth_laser checks that the lock carried a full dwell.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch && !shot.code_b && shot.laser_apply |-> $past(
      laser_status.locked
  ))
  else $error("mth_top: applied A without the lock in the clock before its launch");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch && !shot.code_b && shot.laser_apply
                   |=> (average_count >> shot.cfg.laser_average) != '0)
  else $error("mth_top: applied A with fewer than 2^k updates of the frequency average");
`endif

endmodule

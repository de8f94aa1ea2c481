module mth_unwrap
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic                               i_first,
    input  logic                               i_last,
    input  logic       [          PHASE_W-1:0] i_phase,
    input  logic       [            MAG_W-1:0] i_mag,
    input  logic                               i_fade,
    input  frame_ctx_t                         i_ctx,
    input  logic       [   SENSOR_INDEX_W-1:0] i_index,
    input  logic                               i_invalid,
    output logic                               o_valid,
    output logic                               o_first,
    output logic                               o_last,
    output logic       [           WORD_W-1:0] o_word,
    // thresholds
    output logic                               o_threshold_read,
    output logic       [ THRESHOLD_ADDR_W-1:0] o_threshold_addr,
    input  logic       [EVENT_THRESHOLD_W-1:0] i_threshold,
    // admission and records
    input  logic       [    EVENT_LIMIT_W-1:0] i_event_room,
    output logic                               o_event_valid,
    output event_t                             o_event,
    output logic                               o_event_limited,
    output logic                               o_group_end,
    output logic                               o_group_more,
    output logic       [           SHOT_W-1:0] o_group_pair
);

  localparam int INDEXES_PER_FIBER = (VARIANT == VARIANT_D) ? MAX_BINS : SENSOR_MAX;
  localparam int INDEXES = fiber_count(VARIANT) * INDEXES_PER_FIBER;
  localparam int INDEX_W = $clog2(INDEXES);
  localparam int STATE_W = 1 + PHASE_W + ACC_W;
  localparam int SHIFT_W = 4;
  localparam int DITHER_W = (1 << SHIFT_W) - 1;
  localparam int LEAK_W = ACC_W + 1;
  localparam int EXP_POS_W = 4;
  localparam int MANT_BITS = 3;
  localparam int MAG_CODE_W = EXP_POS_W + MANT_BITS;
  localparam int COMPARE_W = EVENT_THRESHOLD_W + 1;

  typedef struct packed {
    logic               armed;
    logic [PHASE_W-1:0] phase;
    logic [ACC_W-1:0]   acc;
  } state_t;

  // leading one and the three bits below it
  function automatic logic [MAG_CODE_W-1:0] mag_code(logic [MAG_W-1:0] mag);
    logic [EXP_POS_W-1:0] position;
    position = '0;
    for (int bit_index = 1; bit_index < MAG_W; bit_index++) begin
      if (mag[bit_index]) begin
        position = EXP_POS_W'(bit_index);
      end
    end
    return {position, MANT_BITS'({mag, {MANT_BITS{1'b0}}} >> position)};
  endfunction

  function automatic logic [DITHER_W-1:0] reverse_bits(logic [DITHER_W-1:0] value);
    logic [DITHER_W-1:0] reversed;
    for (int bit_index = 0; bit_index < DITHER_W; bit_index++) begin
      reversed[bit_index] = value[DITHER_W-1-bit_index];
    end
    return reversed;
  endfunction

  // frame settings
  logic                            primed_r;
  logic   [           EPOCH_W-1:0] layout_r;
  logic                            init_r;
  logic                            leak_enable_r;
  logic                            running_r;
  logic                            boxcar_clear_r;
  logic                            emit_r;
  logic   [           SHIFT_W-1:0] shift_r;
  logic   [          DITHER_W-1:0] frame_count_r;
  logic   [          DITHER_W-1:0] dither_r;
  logic                            event_enable_r;
  logic   [EVENT_ZONE_SHIFT_W-1:0] zone_shift_r;
  logic   [     EVENT_LIMIT_W-1:0] event_limit_r;
  logic   [            SHOT_W-1:0] pair_r;
  logic                            frame_init;
  logic                            frame_boxcar;
  logic                            frame_emit;
  logic   [          DITHER_W-1:0] frame_count_nxt;
  logic   [           INDEX_W-1:0] read_index;
  logic                            invalid;

  // trigger position and threshold read
  logic   [    EVENT_OUTPUT_W-1:0] read_output;
  logic   [           FIBER_W-1:0] read_fiber;
  logic   [EVENT_ZONE_SHIFT_W-1:0] frame_zone_shift;
  logic   [    EVENT_OUTPUT_W-1:0] zone_wide;
  logic   [      EVENT_ZONE_W-1:0] read_zone;

  // pipeline
  logic                            s1_valid_r;
  logic                            s1_first_r;
  logic                            s1_last_r;
  logic   [           PHASE_W-1:0] s1_phase_r;
  logic   [             MAG_W-1:0] s1_mag_r;
  logic                            s1_fade_r;
  logic                            s1_invalid_r;
  logic   [    EVENT_OUTPUT_W-1:0] s1_output_r;
  logic   [           FIBER_W-1:0] s1_fiber_r;
  logic                            s2_valid_r;
  logic                            s2_first_r;
  logic                            s2_last_r;
  logic   [           PHASE_W-1:0] s2_phase_r;
  logic   [        MAG_CODE_W-1:0] s2_mag_code_r;
  logic                            s2_fade_r;
  logic                            s2_invalid_r;
  logic   [    EVENT_OUTPUT_W-1:0] s2_output_r;
  logic   [           FIBER_W-1:0] s2_fiber_r;
  logic                            s3_valid_r;
  logic                            s3_first_r;
  logic                            s3_last_r;
  logic   [           PHASE_W-1:0] s3_phase_r;
  logic   [        MAG_CODE_W-1:0] s3_mag_code_r;
  logic                            s3_fade_r;
  logic                            s3_invalid_r;
  logic   [    EVENT_OUTPUT_W-1:0] s3_output_r;
  logic   [           FIBER_W-1:0] s3_fiber_r;
  logic                            s3_armed_r;
  logic   [           PHASE_W-1:0] s3_delta_r;
  logic   [             ACC_W-1:0] s3_acc_r;
  logic   [            LEAK_W-1:0] s3_biased_r;
  logic                            s4_valid_r;
  logic                            s4_first_r;
  logic                            s4_last_r;
  logic   [           PHASE_W-1:0] s4_phase_r;
  logic   [        MAG_CODE_W-1:0] s4_mag_code_r;
  logic                            s4_fade_r;
  logic                            s4_invalid_r;
  logic   [    EVENT_OUTPUT_W-1:0] s4_output_r;
  logic   [           FIBER_W-1:0] s4_fiber_r;
  logic                            s4_armed_r;
  logic   [           PHASE_W-1:0] s4_magnitude_r;
  logic   [ EVENT_THRESHOLD_W-1:0] s4_threshold_r;
  logic   [             ACC_W-1:0] s4_increment_r;
  logic   [             ACC_W-1:0] s4_sum_r;
  logic   [             ACC_W-1:0] s4_leak_r;
  logic                            s5_valid_r;
  logic                            s5_invalid_r;
  logic   [            WORD_W-1:0] s5_word_r;
  state_t                          s5_state_r;
  logic                            out_valid_r;
  logic                            out_first_r;
  logic                            out_last_r;

  state_t                          read_state;
  logic   [           PHASE_W-1:0] delta_nxt;
  logic   [            LEAK_W-1:0] biased_nxt;
  logic   [             ACC_W-1:0] leak;
  logic   [             ACC_W-1:0] update;
  logic   [             ACC_W-1:0] acc_nxt;
  logic   [             ACC_W-1:0] field_nxt;
  logic   [           PHASE_W-1:0] magnitude_nxt;

  // trigger decision and admission
  logic   [     EVENT_LIMIT_W-1:0] room;
  logic   [     EVENT_LIMIT_W-1:0] allowance_r;
  logic                            more_r;
  logic                            exceeds;
  logic                            calm;
  logic                            trigger;
  logic                            admit;
  logic                            limited;
  logic                            frame_more;
  logic                            armed_nxt;
  logic                            event_valid_r;
  event_t                          event_r;
  logic                            limited_r;
  logic                            group_end_r;
  logic                            group_more_r;

  // write back
  logic   [           INDEX_W-1:0] write_index;
  logic                            state_read;
  logic                            state_write;
  logic                            write_direct;
  logic                            write_enable;
  logic   [           INDEX_W-1:0] state_addr;
  state_t                          state_wdata;
  logic   [           STATE_W-1:0] state_rdata;
  logic                            hold_valid_r;
  logic   [           INDEX_W-1:0] hold_addr_r;
  state_t                          hold_state_r;
  logic                            hold_valid_nxt;

  // an invalid sensor neither reads nor writes its state; D has none
  assign invalid = (VARIANT == VARIANT_S) && i_invalid;
  assign frame_init = !primed_r || (i_ctx.layout_epoch != layout_r);
  assign frame_count_nxt = frame_init ? '0 : frame_count_r + 1'b1;

  // increment mode with M above 1 keeps the boxcar of the period
  assign frame_boxcar = i_ctx.decimate_pairs && !i_ctx.accumulate;
  assign frame_emit = i_first ? i_ctx.emit : emit_r;

  // frame settings, taken at the first output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= 1'b0;
      layout_r <= '0;
      init_r <= 1'b0;
      leak_enable_r <= 1'b0;
      running_r <= 1'b0;
      boxcar_clear_r <= 1'b0;
      emit_r <= 1'b0;
      shift_r <= '0;
      frame_count_r <= '0;
      dither_r <= '0;
      event_enable_r <= 1'b0;
      zone_shift_r <= '0;
      event_limit_r <= '0;
      pair_r <= '0;
    end else if (i_valid && i_first) begin
      primed_r <= 1'b1;
      layout_r <= i_ctx.layout_epoch;
      init_r <= frame_init;
      leak_enable_r <= i_ctx.highpass && !frame_boxcar;
      running_r <= i_ctx.accumulate || frame_boxcar;
      boxcar_clear_r <= frame_boxcar && i_ctx.emit;
      emit_r <= i_ctx.emit;
      shift_r <= i_ctx.highpass_shift;
      frame_count_r <= frame_count_nxt;
      dither_r <= reverse_bits(frame_count_nxt) >> (DITHER_W - int'(i_ctx.highpass_shift));
      event_enable_r <= i_ctx.event_enable;
      zone_shift_r <= i_ctx.event_zone;
      event_limit_r <= i_ctx.event_limit;
      pair_r <= i_ctx.pair;
    end
  end

  // output index: the running count of the frame in D, the sensor index in S
  if (VARIANT == VARIANT_D) begin : g_count_index
    logic [INDEX_W-1:0] read_count_r;
    logic [INDEX_W-1:0] write_count_r;
    logic               write_first_r;
    logic [        1:0] fibers_r;
    logic [        1:0] frame_fibers;
    logic               both_fibers;
    logic [INDEX_W-2:0] position;

    assign read_index = i_first ? '0 : read_count_r;
    assign write_index = write_first_r ? '0 : write_count_r;

    // with both fibers enabled the outputs alternate between them
    assign frame_fibers = i_first ? i_ctx.fiber_enable[1:0] : fibers_r;
    assign both_fibers = &frame_fibers;
    assign read_fiber = both_fibers ? FIBER_W'(read_index[0]) : FIBER_W'(!frame_fibers[0]);
    assign position = (INDEX_W - 1)'(both_fibers ? read_index >> 1 : read_index);
    assign read_output = EVENT_OUTPUT_W'(position);

    always_ff @(posedge i_clk) begin
      write_first_r <= s4_first_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_count_r  <= '0;
        write_count_r <= '0;
      end else begin
        if (i_valid) begin
          read_count_r <= read_index + 1'b1;
        end
        if (s5_valid_r) begin
          write_count_r <= write_index + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fibers_r <= '0;
      end else if (i_valid && i_first) begin
        fibers_r <= i_ctx.fiber_enable[1:0];
      end
    end

    logic unused_index;
    assign unused_index = ^i_index;
  end else begin : g_sensor_index
    logic [INDEX_W-1:0] index_r[5];

    assign read_index  = i_index;
    assign write_index = index_r[4];
    assign read_fiber  = i_index[SENSOR_INDEX_W-1-:FIBER_W];
    assign read_output = EVENT_OUTPUT_W'(i_index[SENSOR_INDEX_W-FIBER_W-1:0]);

    always_ff @(posedge i_clk) begin
      index_r[0] <= i_index;
      for (int stage = 1; stage < 5; stage++) begin
        index_r[stage] <= index_r[stage-1];
      end
    end
  end

  // threshold read, issued with the state read
  assign frame_zone_shift = i_first ? i_ctx.event_zone : zone_shift_r;
  assign zone_wide = read_output >> frame_zone_shift;
  assign read_zone = (zone_wide >= EVENT_OUTPUT_W'(EVENT_ZONES))
      ? EVENT_ZONE_W'(EVENT_ZONES - 1) : EVENT_ZONE_W'(zone_wide);
  assign o_threshold_read = state_read;
  assign o_threshold_addr = {read_fiber, read_zone};

  // state read, two clocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_first_r <= i_first;
    s1_last_r <= i_last;
    s1_phase_r <= i_phase;
    s1_mag_r <= i_mag;
    s1_fade_r <= i_fade;
    s1_invalid_r <= invalid;
    s1_output_r <= read_output;
    s1_fiber_r <= read_fiber;

    s2_first_r <= s1_first_r;
    s2_last_r <= s1_last_r;
    s2_phase_r <= s1_phase_r;
    s2_mag_code_r <= mag_code(s1_mag_r);
    s2_fade_r <= s1_fade_r;
    s2_invalid_r <= s1_invalid_r;
    s2_output_r <= s1_output_r;
    s2_fiber_r <= s1_fiber_r;
  end

  // increment and dithered leak operand
  assign read_state = state_rdata;
  assign delta_nxt  = s2_phase_r - read_state.phase;
  assign biased_nxt = {read_state.acc[ACC_W-1], read_state.acc} + LEAK_W'(dither_r);

  always_ff @(posedge i_clk) begin
    s3_first_r <= s2_first_r;
    s3_last_r <= s2_last_r;
    s3_phase_r <= s2_phase_r;
    s3_mag_code_r <= s2_mag_code_r;
    s3_fade_r <= s2_fade_r;
    s3_invalid_r <= s2_invalid_r;
    s3_output_r <= s2_output_r;
    s3_fiber_r <= s2_fiber_r;
    s3_armed_r <= read_state.armed;
    s3_delta_r <= delta_nxt;
    s3_acc_r <= read_state.acc;
    s3_biased_r <= biased_nxt;
  end

  // sum, leak and magnitude of the increment
  assign leak = leak_enable_r ? ACC_W'($signed(s3_biased_r) >>> shift_r) : '0;
  assign magnitude_nxt = s3_delta_r[PHASE_W-1] ? -s3_delta_r : s3_delta_r;

  always_ff @(posedge i_clk) begin
    s4_first_r <= s3_first_r;
    s4_last_r <= s3_last_r;
    s4_phase_r <= s3_phase_r;
    s4_mag_code_r <= s3_mag_code_r;
    s4_fade_r <= s3_fade_r;
    s4_invalid_r <= s3_invalid_r;
    s4_output_r <= s3_output_r;
    s4_fiber_r <= s3_fiber_r;
    s4_armed_r <= s3_armed_r;
    s4_magnitude_r <= magnitude_nxt;
    // the threshold read with the state arrives in this stage
    s4_threshold_r <= i_threshold;
    s4_increment_r <= ACC_W'($signed(s3_delta_r));
    s4_sum_r <= s3_acc_r + ACC_W'($signed(s3_delta_r));
    s4_leak_r <= leak;
  end

  // allowance of the frame, from the room 3 clocks after its first output
  assign room = (i_event_room < event_limit_r) ? i_event_room : event_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allowance_r <= '0;
    end else if (s3_valid_r && s3_first_r) begin
      allowance_r <= event_enable_r ? room : '0;
    end else if (admit) begin
      allowance_r <= allowance_r - 1'b1;
    end
  end

  // hysteresis and admission
  assign exceeds = COMPARE_W'(s4_magnitude_r) >= COMPARE_W'(s4_threshold_r);
  assign calm = (COMPARE_W'(s4_magnitude_r) << 1) < COMPARE_W'(s4_threshold_r);
  assign trigger = s4_valid_r && !s4_invalid_r && !init_r && !s4_fade_r && s4_armed_r
      && event_enable_r && exceeds;
  assign admit = trigger && (allowance_r != '0);
  assign limited = trigger && !admit;
  assign frame_more = (more_r && !s4_first_r) || limited;

  always_comb begin
    if (init_r) begin
      armed_nxt = 1'b1;
    end else if (s4_fade_r) begin
      armed_nxt = 1'b0;
    end else if (s4_armed_r) begin
      armed_nxt = !admit;
    end else begin
      armed_nxt = calm;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      more_r <= 1'b0;
      event_valid_r <= 1'b0;
      limited_r <= 1'b0;
      group_end_r <= 1'b0;
      group_more_r <= 1'b0;
    end else begin
      if (s4_valid_r) begin
        more_r <= frame_more;
      end
      event_valid_r <= admit;
      limited_r <= limited;
      group_end_r <= s4_valid_r && s4_last_r;
      group_more_r <= s4_valid_r && s4_last_r && frame_more;
    end
  end

  always_ff @(posedge i_clk) begin
    event_r <= '{
        output_index: s4_output_r,
        fiber: s4_fiber_r,
        increment: s4_increment_r[PHASE_W-1:0]
    };
  end

  assign o_event_valid = event_valid_r;
  assign o_event = event_r;
  assign o_event_limited = limited_r;
  assign o_group_end = group_end_r;
  assign o_group_more = group_more_r;
  // pair_r still holds in the clock of the group end, because the next frame
  // can start no earlier than that clock
  assign o_group_pair = pair_r;

  // new accumulator and body word
  assign update    = s4_sum_r - s4_leak_r;
  assign acc_nxt   = (init_r || boxcar_clear_r) ? '0 : update;
  assign field_nxt = init_r ? '0 : (running_r ? update : s4_increment_r);

  always_ff @(posedge i_clk) begin
    s5_invalid_r <= s4_invalid_r;
    s5_word_r <= s4_invalid_r ? INVALID_SENSOR_WORD : {s4_mag_code_r, s4_fade_r, field_nxt};
    s5_state_r <= '{armed: armed_nxt, phase: s4_phase_r, acc: acc_nxt};
  end

  // words of emitting frames only, the state is written back for every frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_first_r <= 1'b0;
      out_last_r  <= 1'b0;
    end else begin
      out_valid_r <= s4_valid_r && emit_r;
      out_first_r <= s4_valid_r && s4_first_r && emit_r;
      out_last_r  <= s4_valid_r && s4_last_r && emit_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_last = out_last_r;
  assign o_word = s5_word_r;

  // write back, deferred one clock when a read takes the RAM
  assign state_read = i_valid && !invalid;
  assign write_direct = s5_valid_r && !s5_invalid_r;

  always_comb begin
    state_write = 1'b0;
    state_addr = read_index;
    state_wdata = s5_state_r;
    hold_valid_nxt = hold_valid_r;
    if (state_read) begin
      hold_valid_nxt = hold_valid_r || write_direct;
    end else if (hold_valid_r) begin
      state_write = 1'b1;
      state_addr = hold_addr_r;
      state_wdata = hold_state_r;
      hold_valid_nxt = write_direct;
    end else if (write_direct) begin
      state_write = 1'b1;
      state_addr  = write_index;
    end
  end

  assign write_enable = state_read || state_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_direct && (state_read || hold_valid_r)) begin
      hold_addr_r  <= write_index;
      hold_state_r <= s5_state_r;
    end
  end

  mth_ram_sp #(
      .WORDS(INDEXES),
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk(i_clk),
      .i_en(write_enable),
      .i_we(state_write),
      .i_addr(state_addr),
      .i_wdata(state_wdata),
      .o_rdata(state_rdata)
  );

  // context fields used elsewhere
  logic unused_ctx;
  assign unused_ctx = ^{i_ctx.shot, i_ctx.epoch, i_ctx.bin_count, i_ctx.gauge, i_ctx.fiber_enable,
                        i_ctx.fade_threshold, i_ctx.decimate_bins, i_invalid};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("mth_unwrap: unknown valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_first, i_last, i_invalid}
  ))
  else $error("mth_unwrap: unknown flags");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> primed_r)
  else $error("mth_unwrap: output before the first of a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_first && i_ctx.highpass |-> i_ctx.highpass_shift != '0)
  else $error("mth_unwrap: high-pass with shift 0");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_first |-> !(s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r))
  else $error("mth_unwrap: frame starts before the previous one has left");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("mth_unwrap: outputs in consecutive clocks");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hold_valid_r && state_read && write_direct))
  else $error("mth_unwrap: write back lost");
  if (VARIANT == VARIANT_D) begin : g_invalid_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_invalid)
    else $error("mth_unwrap: invalid output in D");
  end

  // decimation
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_first && !i_ctx.decimate_pairs |-> i_ctx.emit)
  else $error("mth_unwrap: frame without decimation does not emit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && frame_emit |-> ##5 o_valid)
  else $error("mth_unwrap: word of an emitting frame missing");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !frame_emit |-> ##5 !o_valid)
  else $error("mth_unwrap: word from a frame that does not emit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, 5))
  else $error("mth_unwrap: word without an output 5 clocks before");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first || o_last |-> o_valid)
  else $error("mth_unwrap: frame flag without a word");

  // a read must not overtake the write back of its own index
  if (VARIANT == VARIANT_S) begin : g_overtake_check
    logic overtake;

    always_comb begin
      overtake = (hold_valid_r && (hold_addr_r == read_index))
          || (write_direct && (write_index == read_index));
      if (s1_valid_r && !s1_invalid_r && (g_sensor_index.index_r[0] == read_index)) overtake = 1'b1;
      if (s2_valid_r && !s2_invalid_r && (g_sensor_index.index_r[1] == read_index)) overtake = 1'b1;
      if (s3_valid_r && !s3_invalid_r && (g_sensor_index.index_r[2] == read_index)) overtake = 1'b1;
      if (s4_valid_r && !s4_invalid_r && (g_sensor_index.index_r[3] == read_index)) overtake = 1'b1;
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_read |-> !overtake)
    else $error("mth_unwrap: state of index %0d read before its write back", read_index);
  end

  // triggers, checked against the ports
  logic [    EVENT_LIMIT_W-1:0] check_allowance_r;
  logic [    EVENT_LIMIT_W-1:0] check_records_r;
  logic                         check_enable_r;
  logic [    EVENT_LIMIT_W-1:0] check_limit_r;
  logic                         group_open_r;
  logic [                  2:0] check_first_r;
  logic                         check_source;
  logic                         check_last;
  logic [EVENT_THRESHOLD_W-1:0] check_threshold_r [2];
  logic                         check_trigger;
  logic [          PHASE_W-1:0] check_magnitude;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_allowance_r <= '0;
      check_records_r <= '0;
      check_enable_r <= 1'b0;
      check_limit_r <= '0;
      group_open_r <= 1'b0;
      check_first_r <= '0;
    end else begin
      check_first_r <= {check_first_r[1:0], i_valid && i_first};
      if (i_valid && i_first) begin
        check_enable_r <= i_ctx.event_enable;
        check_limit_r  <= i_ctx.event_limit;
      end
      if (check_first_r[2]) begin
        check_allowance_r <= !check_enable_r ? '0
            : (check_limit_r < i_event_room) ? check_limit_r : i_event_room;
      end
      if (o_group_end) begin
        check_records_r <= '0;
      end else if (o_event_valid) begin
        check_records_r <= check_records_r + 1'b1;
      end
      if (i_valid && i_first) begin
        group_open_r <= 1'b1;
      end else if (o_group_end) begin
        group_open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    check_threshold_r[0] <= i_threshold;
    check_threshold_r[1] <= check_threshold_r[0];
  end

  assign check_source = i_valid && !i_fade && !invalid;
  assign check_last = i_valid && i_last;
  assign check_trigger = o_event_valid || o_event_limited;
  assign check_magnitude = o_event.increment[PHASE_W-1] ? -o_event.increment : o_event.increment;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_valid_r && s3_first_r && event_enable_r
                   |-> i_event_room <= EVENT_LIMIT_W'(EVENT_LIMIT_MAX))
  else $error("mth_unwrap: event room above %0d", EVENT_LIMIT_MAX);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_event_valid |-> check_records_r < check_allowance_r)
  else $error("mth_unwrap: record beyond the allowance of %0d", check_allowance_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_event_limited |-> check_records_r == check_allowance_r)
  else $error("mth_unwrap: trigger refused within the allowance");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_event_valid && o_event_limited))
  else $error("mth_unwrap: trigger both admitted and refused");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_trigger |-> $past(check_source, 5))
  else $error("mth_unwrap: trigger of a faded, invalid or missing output");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_trigger |-> !init_r && check_enable_r)
  else $error("mth_unwrap: trigger in an initialization frame or with triggers disabled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_trigger |-> check_magnitude >= check_threshold_r[1])
  else $error("mth_unwrap: trigger below its threshold");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_group_end |-> $past(check_last, 5))
  else $error("mth_unwrap: group end without the last output of a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_group_end |-> group_open_r)
  else $error("mth_unwrap: second group end in a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_first |-> !group_open_r || o_group_end)
  else $error("mth_unwrap: frame starts before the group end of the previous one");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_trigger |-> group_open_r)
  else $error("mth_unwrap: trigger outside a frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_group_more |-> o_group_end)
  else $error("mth_unwrap: group flag without its end");

  // cover points, registered first since the simulator samples input terms late
  logic cover_pi_step_r;
  logic cover_highpass_accumulate_r;
  logic cover_layout_restart_r;
  logic cover_write_back_deferred_r;
  logic cover_invalid_output_r;
  logic cover_boxcar_emit_r;
  logic cover_silent_frame_r;
  logic cover_trigger_admitted_r;
  logic cover_trigger_limited_r;
  logic cover_rearm_r;
  logic cover_fade_disarm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_pi_step_r <= 1'b0;
      cover_highpass_accumulate_r <= 1'b0;
      cover_layout_restart_r <= 1'b0;
      cover_write_back_deferred_r <= 1'b0;
      cover_invalid_output_r <= 1'b0;
      cover_boxcar_emit_r <= 1'b0;
      cover_silent_frame_r <= 1'b0;
      cover_trigger_admitted_r <= 1'b0;
      cover_trigger_limited_r <= 1'b0;
      cover_rearm_r <= 1'b0;
      cover_fade_disarm_r <= 1'b0;
    end else begin
      cover_pi_step_r <= s3_valid_r && !init_r && (s3_delta_r == PHASE_W'(1 << (PHASE_W - 1)));
      cover_highpass_accumulate_r <= s4_valid_r && running_r && leak_enable_r;
      cover_layout_restart_r <= i_valid && i_first && primed_r && frame_init;
      cover_write_back_deferred_r <= hold_valid_r && !state_read;
      cover_invalid_output_r <= s5_valid_r && s5_invalid_r;
      cover_boxcar_emit_r <= s4_valid_r && boxcar_clear_r && !init_r && !s4_invalid_r;
      cover_silent_frame_r <= s4_valid_r && !emit_r && !init_r;
      cover_trigger_admitted_r <= admit;
      cover_trigger_limited_r <= limited;
      cover_rearm_r <= s4_valid_r && !s4_invalid_r && !init_r && !s4_fade_r && !s4_armed_r && calm;
      cover_fade_disarm_r <= s4_valid_r && !s4_invalid_r && !init_r && s4_fade_r && s4_armed_r;
    end
  end

  cover_pi_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_pi_step_r);
  cover_highpass_accumulate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_highpass_accumulate_r);
  cover_layout_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_layout_restart_r);
  cover_write_back_deferred :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_write_back_deferred_r);
  cover_invalid_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_invalid_output_r);
  cover_boxcar_emit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_boxcar_emit_r);
  cover_silent_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_silent_frame_r);
  cover_trigger_admitted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_trigger_admitted_r);
  cover_trigger_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_trigger_limited_r);
  cover_rearm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_rearm_r);
  cover_fade_disarm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_fade_disarm_r);
`endif

endmodule

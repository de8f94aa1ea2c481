module mth_unwrap
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic                            i_first,
    input  logic                            i_last,
    input  logic       [       PHASE_W-1:0] i_phase,
    input  logic       [         MAG_W-1:0] i_mag,
    input  logic                            i_fade,
    input  frame_ctx_t                      i_ctx,
    input  logic       [SENSOR_INDEX_W-1:0] i_index,
    input  logic                            i_invalid,
    output logic                            o_valid,
    output logic                            o_first,
    output logic                            o_last,
    output logic       [        WORD_W-1:0] o_word
);

  localparam int INDEXES_PER_FIBER = (VARIANT == VARIANT_D) ? MAX_BINS : SENSOR_MAX;
  localparam int INDEXES = fiber_count(VARIANT) * INDEXES_PER_FIBER;
  localparam int INDEX_W = $clog2(INDEXES);
  localparam int STATE_W = PHASE_W + ACC_W;
  localparam int SHIFT_W = 4;
  localparam int DITHER_W = (1 << SHIFT_W) - 1;
  localparam int LEAK_W = ACC_W + 1;
  localparam int EXP_POS_W = 4;
  localparam int MANT_BITS = 3;
  localparam int MAG_CODE_W = EXP_POS_W + MANT_BITS;

  typedef struct packed {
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
  logic                    primed_r;
  logic   [   EPOCH_W-1:0] layout_r;
  logic                    init_r;
  logic                    leak_enable_r;
  logic                    running_r;
  logic                    boxcar_clear_r;
  logic                    emit_r;
  logic   [   SHIFT_W-1:0] shift_r;
  logic   [  DITHER_W-1:0] frame_count_r;
  logic   [  DITHER_W-1:0] dither_r;
  logic                    frame_init;
  logic                    frame_boxcar;
  logic                    frame_emit;
  logic   [  DITHER_W-1:0] frame_count_nxt;
  logic   [   INDEX_W-1:0] read_index;
  logic                    invalid;

  // pipeline
  logic                    s1_valid_r;
  logic                    s1_first_r;
  logic                    s1_last_r;
  logic   [   PHASE_W-1:0] s1_phase_r;
  logic   [     MAG_W-1:0] s1_mag_r;
  logic                    s1_fade_r;
  logic                    s1_invalid_r;
  logic                    s2_valid_r;
  logic                    s2_first_r;
  logic                    s2_last_r;
  logic   [   PHASE_W-1:0] s2_phase_r;
  logic   [MAG_CODE_W-1:0] s2_mag_code_r;
  logic                    s2_fade_r;
  logic                    s2_invalid_r;
  logic                    s3_valid_r;
  logic                    s3_first_r;
  logic                    s3_last_r;
  logic   [   PHASE_W-1:0] s3_phase_r;
  logic   [MAG_CODE_W-1:0] s3_mag_code_r;
  logic                    s3_fade_r;
  logic                    s3_invalid_r;
  logic   [   PHASE_W-1:0] s3_delta_r;
  logic   [     ACC_W-1:0] s3_acc_r;
  logic   [    LEAK_W-1:0] s3_biased_r;
  logic                    s4_valid_r;
  logic                    s4_first_r;
  logic                    s4_last_r;
  logic   [   PHASE_W-1:0] s4_phase_r;
  logic   [MAG_CODE_W-1:0] s4_mag_code_r;
  logic                    s4_fade_r;
  logic                    s4_invalid_r;
  logic   [     ACC_W-1:0] s4_increment_r;
  logic   [     ACC_W-1:0] s4_sum_r;
  logic   [     ACC_W-1:0] s4_leak_r;
  logic                    s5_valid_r;
  logic                    s5_invalid_r;
  logic   [    WORD_W-1:0] s5_word_r;
  state_t                  s5_state_r;
  logic                    out_valid_r;
  logic                    out_first_r;
  logic                    out_last_r;

  state_t                  read_state;
  logic   [   PHASE_W-1:0] delta_nxt;
  logic   [    LEAK_W-1:0] biased_nxt;
  logic   [     ACC_W-1:0] leak;
  logic   [     ACC_W-1:0] update;
  logic   [     ACC_W-1:0] acc_nxt;
  logic   [     ACC_W-1:0] field_nxt;

  // write back
  logic   [   INDEX_W-1:0] write_index;
  logic                    state_read;
  logic                    state_write;
  logic                    write_direct;
  logic                    write_enable;
  logic   [   INDEX_W-1:0] state_addr;
  state_t                  state_wdata;
  logic   [   STATE_W-1:0] state_rdata;
  logic                    hold_valid_r;
  logic   [   INDEX_W-1:0] hold_addr_r;
  state_t                  hold_state_r;
  logic                    hold_valid_nxt;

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
    end
  end

  // output index: the running count of the frame in D, the sensor index in S
  if (VARIANT == VARIANT_D) begin : g_count_index
    logic [INDEX_W-1:0] read_count_r;
    logic [INDEX_W-1:0] write_count_r;
    logic               write_first_r;

    assign read_index  = i_first ? '0 : read_count_r;
    assign write_index = write_first_r ? '0 : write_count_r;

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

    logic unused_index;
    assign unused_index = ^i_index;
  end else begin : g_sensor_index
    logic [INDEX_W-1:0] index_r[5];

    assign read_index  = i_index;
    assign write_index = index_r[4];

    always_ff @(posedge i_clk) begin
      index_r[0] <= i_index;
      for (int stage = 1; stage < 5; stage++) begin
        index_r[stage] <= index_r[stage-1];
      end
    end
  end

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

    s2_first_r <= s1_first_r;
    s2_last_r <= s1_last_r;
    s2_phase_r <= s1_phase_r;
    s2_mag_code_r <= mag_code(s1_mag_r);
    s2_fade_r <= s1_fade_r;
    s2_invalid_r <= s1_invalid_r;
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
    s3_delta_r <= delta_nxt;
    s3_acc_r <= read_state.acc;
    s3_biased_r <= biased_nxt;
  end

  // sum and leak
  assign leak = leak_enable_r ? ACC_W'($signed(s3_biased_r) >>> shift_r) : '0;

  always_ff @(posedge i_clk) begin
    s4_first_r <= s3_first_r;
    s4_last_r <= s3_last_r;
    s4_phase_r <= s3_phase_r;
    s4_mag_code_r <= s3_mag_code_r;
    s4_fade_r <= s3_fade_r;
    s4_invalid_r <= s3_invalid_r;
    s4_increment_r <= ACC_W'($signed(s3_delta_r));
    s4_sum_r <= s3_acc_r + ACC_W'($signed(s3_delta_r));
    s4_leak_r <= leak;
  end

  // new accumulator and body word
  assign update    = s4_sum_r - s4_leak_r;
  assign acc_nxt   = (init_r || boxcar_clear_r) ? '0 : update;
  assign field_nxt = init_r ? '0 : (running_r ? update : s4_increment_r);

  always_ff @(posedge i_clk) begin
    s5_invalid_r <= s4_invalid_r;
    s5_word_r <= s4_invalid_r ? INVALID_SENSOR_WORD : {s4_mag_code_r, s4_fade_r, field_nxt};
    s5_state_r <= '{phase: s4_phase_r, acc: acc_nxt};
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

  // cover points, registered first since the simulator samples input terms late
  logic cover_pi_step_r;
  logic cover_highpass_accumulate_r;
  logic cover_layout_restart_r;
  logic cover_write_back_deferred_r;
  logic cover_invalid_output_r;
  logic cover_boxcar_emit_r;
  logic cover_silent_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_pi_step_r <= 1'b0;
      cover_highpass_accumulate_r <= 1'b0;
      cover_layout_restart_r <= 1'b0;
      cover_write_back_deferred_r <= 1'b0;
      cover_invalid_output_r <= 1'b0;
      cover_boxcar_emit_r <= 1'b0;
      cover_silent_frame_r <= 1'b0;
    end else begin
      cover_pi_step_r <= s3_valid_r && !init_r && (s3_delta_r == PHASE_W'(1 << (PHASE_W - 1)));
      cover_highpass_accumulate_r <= s4_valid_r && running_r && leak_enable_r;
      cover_layout_restart_r <= i_valid && i_first && primed_r && frame_init;
      cover_write_back_deferred_r <= hold_valid_r && !state_read;
      cover_invalid_output_r <= s5_valid_r && s5_invalid_r;
      cover_boxcar_emit_r <= s4_valid_r && boxcar_clear_r && !init_r && !s4_invalid_r;
      cover_silent_frame_r <= s4_valid_r && !emit_r && !init_r;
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
`endif

endmodule

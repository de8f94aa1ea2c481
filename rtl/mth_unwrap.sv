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
  localparam int BANKS = (VARIANT == VARIANT_D) ? 1 : 2;
  localparam int BANK_SHIFT = $clog2(BANKS);
  localparam int BANK_WORDS = INDEXES / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_WORDS);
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

  function automatic logic [BANK_ADDR_W-1:0] bank_addr(logic [INDEX_W-1:0] index);
    return BANK_ADDR_W'(index >> BANK_SHIFT);
  endfunction

  function automatic int bank_of(logic index_lsb);
    return (BANKS == 1) ? 0 : int'(index_lsb);
  endfunction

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
  logic                     primed_r;
  logic   [    EPOCH_W-1:0] layout_r;
  logic                     init_r;
  logic                     accumulate_r;
  logic                     highpass_r;
  logic   [    SHIFT_W-1:0] shift_r;
  logic   [   DITHER_W-1:0] frame_count_r;
  logic   [   DITHER_W-1:0] dither_r;
  logic                     frame_init;
  logic   [   DITHER_W-1:0] frame_count_nxt;
  logic   [    INDEX_W-1:0] read_count_r;
  logic   [    INDEX_W-1:0] read_index;

  // pipeline
  logic                     s1_valid_r;
  logic                     s1_first_r;
  logic                     s1_last_r;
  logic   [    PHASE_W-1:0] s1_phase_r;
  logic   [      MAG_W-1:0] s1_mag_r;
  logic                     s1_fade_r;
  logic                     s2_valid_r;
  logic                     s2_first_r;
  logic                     s2_last_r;
  logic   [    PHASE_W-1:0] s2_phase_r;
  logic   [ MAG_CODE_W-1:0] s2_mag_code_r;
  logic                     s2_fade_r;
  logic                     s3_valid_r;
  logic                     s3_first_r;
  logic                     s3_last_r;
  logic   [    PHASE_W-1:0] s3_phase_r;
  logic   [ MAG_CODE_W-1:0] s3_mag_code_r;
  logic                     s3_fade_r;
  logic   [    PHASE_W-1:0] s3_delta_r;
  logic   [      ACC_W-1:0] s3_acc_r;
  logic   [     LEAK_W-1:0] s3_biased_r;
  logic                     s4_valid_r;
  logic                     s4_first_r;
  logic                     s4_last_r;
  logic   [    PHASE_W-1:0] s4_phase_r;
  logic   [ MAG_CODE_W-1:0] s4_mag_code_r;
  logic                     s4_fade_r;
  logic   [      ACC_W-1:0] s4_increment_r;
  logic   [      ACC_W-1:0] s4_sum_r;
  logic   [      ACC_W-1:0] s4_leak_r;
  logic                     s5_valid_r;
  logic                     s5_first_r;
  logic                     s5_last_r;
  logic   [     WORD_W-1:0] s5_word_r;
  state_t                   s5_state_r;

  state_t                   read_state;
  logic   [    PHASE_W-1:0] delta_nxt;
  logic   [     LEAK_W-1:0] biased_nxt;
  logic   [      ACC_W-1:0] leak;
  logic   [      ACC_W-1:0] acc_nxt;
  logic   [      ACC_W-1:0] field_nxt;

  // write back
  logic   [    INDEX_W-1:0] write_count_r;
  logic   [    INDEX_W-1:0] write_index;
  logic   [      BANKS-1:0] bank_read;
  logic   [      BANKS-1:0] bank_write_direct;
  logic   [      BANKS-1:0] hold_valid_r;
  logic   [BANK_ADDR_W-1:0] hold_addr_r       [BANKS];
  state_t                   hold_state_r      [BANKS];
  logic   [      BANKS-1:0] hold_valid_nxt;
  state_t                   bank_rdata        [BANKS];
  logic   [      BANKS-1:0] read_bank_s1_r;
  logic   [      BANKS-1:0] read_bank_s2_r;

  // index and frame settings at the first output
  assign read_index = i_first ? '0 : read_count_r;
  assign frame_init = !primed_r || (i_ctx.layout_epoch != layout_r);
  assign frame_count_nxt = frame_init ? '0 : frame_count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= 1'b0;
      read_count_r <= '0;
    end else if (i_valid) begin
      read_count_r <= read_index + 1'b1;
      if (i_first) begin
        primed_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      layout_r <= i_ctx.layout_epoch;
      init_r <= frame_init;
      accumulate_r <= i_ctx.accumulate;
      highpass_r <= i_ctx.highpass;
      shift_r <= i_ctx.highpass_shift;
      frame_count_r <= frame_count_nxt;
      dither_r <= reverse_bits(frame_count_nxt) >> (DITHER_W - int'(i_ctx.highpass_shift));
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

    s2_first_r <= s1_first_r;
    s2_last_r <= s1_last_r;
    s2_phase_r <= s1_phase_r;
    s2_mag_code_r <= mag_code(s1_mag_r);
    s2_fade_r <= s1_fade_r;
  end

  // increment and dithered leak operand
  always_comb begin
    read_state = bank_rdata[0];
    for (int bank = 1; bank < BANKS; bank++) begin
      if (read_bank_s2_r[bank]) begin
        read_state = bank_rdata[bank];
      end
    end
  end

  assign delta_nxt  = s2_phase_r - read_state.phase;
  assign biased_nxt = {read_state.acc[ACC_W-1], read_state.acc} + LEAK_W'(dither_r);

  always_ff @(posedge i_clk) begin
    s3_first_r <= s2_first_r;
    s3_last_r <= s2_last_r;
    s3_phase_r <= s2_phase_r;
    s3_mag_code_r <= s2_mag_code_r;
    s3_fade_r <= s2_fade_r;
    s3_delta_r <= delta_nxt;
    s3_acc_r <= read_state.acc;
    s3_biased_r <= biased_nxt;
  end

  // sum and leak
  assign leak = highpass_r ? ACC_W'($signed(s3_biased_r) >>> shift_r) : '0;

  always_ff @(posedge i_clk) begin
    s4_first_r <= s3_first_r;
    s4_last_r <= s3_last_r;
    s4_phase_r <= s3_phase_r;
    s4_mag_code_r <= s3_mag_code_r;
    s4_fade_r <= s3_fade_r;
    s4_increment_r <= ACC_W'($signed(s3_delta_r));
    s4_sum_r <= s3_acc_r + ACC_W'($signed(s3_delta_r));
    s4_leak_r <= leak;
  end

  // new accumulator and body word
  assign acc_nxt   = init_r ? '0 : s4_sum_r - s4_leak_r;
  assign field_nxt = init_r ? '0 : (accumulate_r ? acc_nxt : s4_increment_r);

  always_ff @(posedge i_clk) begin
    s5_first_r <= s4_first_r;
    s5_last_r  <= s4_last_r;
    s5_word_r  <= {s4_mag_code_r, s4_fade_r, field_nxt};
    s5_state_r <= '{phase: s4_phase_r, acc: acc_nxt};
  end

  assign o_valid = s5_valid_r;
  assign o_first = s5_first_r;
  assign o_last = s5_last_r;
  assign o_word = s5_word_r;

  // write back, deferred one clock when the bank is being read
  assign write_index = s5_first_r ? '0 : write_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_count_r <= '0;
    end else if (s5_valid_r) begin
      write_count_r <= write_index + 1'b1;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                     enable;
    logic                     write;
    logic   [BANK_ADDR_W-1:0] addr;
    state_t                   wdata;
    logic   [    STATE_W-1:0] rdata;

    assign bank_read[bank] = i_valid && (bank_of(read_index[0]) == bank);
    assign bank_write_direct[bank] = s5_valid_r && (bank_of(write_index[0]) == bank);

    always_comb begin
      write = 1'b0;
      addr = bank_addr(read_index);
      wdata = s5_state_r;
      hold_valid_nxt[bank] = hold_valid_r[bank];
      if (bank_read[bank]) begin
        hold_valid_nxt[bank] = hold_valid_r[bank] || bank_write_direct[bank];
      end else if (hold_valid_r[bank]) begin
        write = 1'b1;
        addr = hold_addr_r[bank];
        wdata = hold_state_r[bank];
        hold_valid_nxt[bank] = bank_write_direct[bank];
      end else if (bank_write_direct[bank]) begin
        write = 1'b1;
        addr  = bank_addr(write_index);
      end
    end

    assign enable = bank_read[bank] || write;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_valid_r[bank] <= 1'b0;
      end else begin
        hold_valid_r[bank] <= hold_valid_nxt[bank];
      end
    end

    always_ff @(posedge i_clk) begin
      if (bank_write_direct[bank] && (bank_read[bank] || hold_valid_r[bank])) begin
        hold_addr_r[bank]  <= bank_addr(write_index);
        hold_state_r[bank] <= s5_state_r;
      end
    end

    mth_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(STATE_W)
    ) u_state (
        .i_clk(i_clk),
        .i_en(enable),
        .i_we(write),
        .i_addr(addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    assign bank_rdata[bank] = rdata;
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      read_bank_s1_r[bank] <= bank_read[bank];
    end
    read_bank_s2_r <= read_bank_s1_r;
  end

  // context fields used elsewhere
  logic unused_ctx;
  assign unused_ctx = ^{i_ctx.shot, i_ctx.epoch, i_ctx.bin_count, i_ctx.gauge, i_index, i_invalid,
                        i_ctx.fiber_enable, i_ctx.fade_threshold};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("mth_unwrap: unknown valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_first, i_last}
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
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_read[bank] |=> !bank_read[bank])
    else $error("mth_unwrap: bank read in consecutive clocks");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(hold_valid_r[bank] && bank_read[bank] && bank_write_direct[bank]))
    else $error("mth_unwrap: write back lost");
  end

  // cover points, registered first since the simulator samples input terms late
  logic cover_pi_step_r;
  logic cover_highpass_accumulate_r;
  logic cover_layout_restart_r;
  logic cover_write_back_deferred_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_pi_step_r <= 1'b0;
      cover_highpass_accumulate_r <= 1'b0;
      cover_layout_restart_r <= 1'b0;
      cover_write_back_deferred_r <= 1'b0;
    end else begin
      cover_pi_step_r <= s3_valid_r && !init_r && (s3_delta_r == PHASE_W'(1 << (PHASE_W - 1)));
      cover_highpass_accumulate_r <= s4_valid_r && accumulate_r && highpass_r;
      cover_layout_restart_r <= i_valid && i_first && primed_r && frame_init;
      cover_write_back_deferred_r <= |(hold_valid_r & ~bank_read);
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
`endif

endmodule

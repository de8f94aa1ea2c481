module mth_phase_d
  import mth_pkg::*;
#(
    parameter int LATENCY = 34,
    parameter int VECTOR_CLOCKS = 20
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic       [ LANE_W-1:0] i_lane,
    input  logic       [  SUM_W-1:0] i_i,
    input  logic       [  SUM_W-1:0] i_q,
    input  frame_ctx_t               i_ctx,
    input  logic       [  MAG_W-1:0] i_fade_threshold,
    output logic                     o_valid,
    output logic                     o_first,
    output logic                     o_last,
    output logic       [PHASE_W-1:0] o_phase,
    output logic       [  MAG_W-1:0] o_mag,
    output logic                     o_fade
);

  localparam int LANES = sense_lanes(VARIANT_D);
  localparam int FIBERS = fiber_count(VARIANT_D);
  localparam int POS_W = clog2_min1(LANES);
  localparam int FIBER_POS_W = clog2_min1(FIBERS);
  localparam int DEPTH_BINS = GAUGE_MAX;
  localparam int DEPTH_W = $clog2(DEPTH_BINS);
  localparam int ADDR_W = DEPTH_W + POS_W;
  localparam int SHIFT_W = 4;
  localparam int EXP_W_SUM = 5;
  localparam int ENTRY_W = 2 * NORM_W + SHIFT_W;
  localparam int QUAD_W = 32;
  localparam int MEMBER_W = $clog2(DECIMATE_BINS_MAX);
  localparam int GROUP_W = QUAD_W + MEMBER_W;
  localparam int SCALE_SHIFT = GROUP_W - QUAD_W;
  localparam logic signed [GROUP_W-1:0] GROUP_LIMIT = GROUP_W'(1) << (GROUP_W - 2);
  localparam int FLAG_W = 6 + FIBER_POS_W;
  localparam int STEP_FLAG_W = 5 + FIBER_POS_W;
  localparam int TAG_W = FLAG_W + ADDR_W;

  // bin and lane position
  logic [      BIN_W-1:0] bin_r;
  logic [      BIN_W-1:0] bin_now;
  logic [      POS_W-1:0] pos;
  logic [FIBER_POS_W-1:0] fiber;
  logic                   is_y;
  logic                   bin_end;
  logic [FIBER_POS_W-1:0] first_fiber;
  logic [FIBER_POS_W-1:0] last_fiber;
  logic [     FIBERS-1:0] fiber_enable;

  assign bin_now = i_first ? '0 : bin_r;
  assign pos = POS_W'(i_lane);
  assign fiber = FIBER_POS_W'(pos >> 1);
  assign is_y = pos[0];
  assign bin_end = pos == POS_W'(LANES - 1);
  assign fiber_enable = i_ctx.fiber_enable[FIBERS-1:0];

  assign first_fiber = FIBER_POS_W'(end_fiber(FIBER_MAX'(fiber_enable), 1'b0));
  assign last_fiber = FIBER_POS_W'(end_fiber(FIBER_MAX'(fiber_enable), 1'b1));

  // place of the bin in its group of K products
  logic [MEMBER_W-1:0] member_mask;
  logic [MEMBER_W-1:0] member_r;
  logic [MEMBER_W-1:0] member_now;
  logic [MEMBER_W-1:0] member_nxt;
  logic                first_group_r;
  logic                first_group_now;
  logic                first_group_nxt;
  logic [   BIN_W-1:0] bins_left_r;
  logic [   BIN_W-1:0] bins_left_now;
  logic [   BIN_W-1:0] bins_left_nxt;
  logic                has_product;
  logic                group_start;
  logic                group_end;
  logic                last_group;

  assign member_mask = MEMBER_W'(i_ctx.decimate_bins - 1'b1);
  assign member_now = i_first ? '0 : member_r;
  assign first_group_now = i_first || first_group_r;
  assign bins_left_now = i_first ? i_ctx.bin_count - 1'b1 : bins_left_r;
  assign has_product = bin_now >= BIN_W'(i_ctx.gauge);
  assign group_start = member_now == '0;
  assign group_end = member_now == member_mask;

  // K is a power of two, so fewer than K bins after this one is a mask test
  assign last_group = (bins_left_now & ~BIN_W'(member_mask)) == '0;

  always_comb begin
    member_nxt = member_now;
    first_group_nxt = first_group_now;
    bins_left_nxt = bins_left_now;
    if (bin_end) begin
      bins_left_nxt = bins_left_now - 1'b1;
      if (has_product) begin
        member_nxt = (member_now + 1'b1) & member_mask;
        first_group_nxt = first_group_now && !group_end;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r <= '0;
      member_r <= '0;
      first_group_r <= 1'b0;
      bins_left_r <= '0;
    end else if (i_valid) begin
      bin_r <= bin_end ? bin_now + 1'b1 : bin_now;
      member_r <= member_nxt;
      first_group_r <= first_group_nxt;
      bins_left_r <= bins_left_nxt;
    end
  end

  // a Y lane bin of an enabled fiber closes a product, the last of a group an output
  logic in_product;
  logic in_emit;
  logic in_first_output;
  logic in_last_output;

  assign in_product = is_y && fiber_enable[fiber] && has_product;
  assign in_emit = in_product && group_end;
  assign in_first_output = in_emit && first_group_now && (fiber == first_fiber);
  assign in_last_output = in_emit && last_group && (fiber == last_fiber);

  // input stage, with the address of bin c - g
  logic                     in_valid_r;
  logic signed [ SUM_W-1:0] in_re_r;
  logic signed [ SUM_W-1:0] in_im_r;
  logic        [ TAG_W-1:0] in_tag_r;
  logic        [ADDR_W-1:0] in_raddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_re_r <= i_i;
      in_im_r <= i_q;
      in_tag_r <= {
        is_y,
        in_product,
        group_start,
        in_emit,
        in_first_output,
        in_last_output,
        fiber,
        bin_now[DEPTH_W-1:0],
        pos
      };
      in_raddr_r <= {bin_now[DEPTH_W-1:0] - i_ctx.gauge[DEPTH_W-1:0], pos};
    end
  end

  // normalize
  logic                      norm_valid;
  logic signed [ NORM_W-1:0] norm_re;
  logic signed [ NORM_W-1:0] norm_im;
  logic        [SHIFT_W-1:0] norm_shift;
  logic        [SHIFT_W-1:0] norm_lift;
  logic        [  TAG_W-1:0] norm_tag;

  mth_pair_norm #(
      .IN_W(SUM_W),
      .OUT_W(NORM_W),
      .SHIFT_W(SHIFT_W),
      .TAG_W(TAG_W)
  ) u_norm (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_re(in_re_r),
      .i_im(in_im_r),
      .i_tag(in_tag_r),
      .o_valid(norm_valid),
      .o_re(norm_re),
      .o_im(norm_im),
      .o_shift(norm_shift),
      .o_lift(norm_lift),
      .o_tag(norm_tag)
  );

  // delay store: read ahead of the write, so g = 16 never meets one entry
  logic                      read_valid_r;
  logic        [ ADDR_W-1:0] read_addr_r;
  logic        [ENTRY_W-1:0] stored;
  logic signed [ NORM_W-1:0] stored_re;
  logic signed [ NORM_W-1:0] stored_im;
  logic        [SHIFT_W-1:0] stored_shift;

  mth_ram_1r1w #(
      .WORDS(DEPTH_BINS * LANES),
      .WIDTH(ENTRY_W)
  ) u_delay (
      .i_clk(i_clk),
      .i_we(norm_valid),
      .i_waddr(norm_tag[ADDR_W-1:0]),
      .i_wdata({norm_shift, norm_im, norm_re}),
      .i_re(read_valid_r),
      .i_raddr(read_addr_r),
      .o_rdata(stored)
  );

  assign {stored_shift, stored_im, stored_re} = stored;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      read_addr_r <= in_raddr_r;
    end
  end

  // conjugate products, real part first, imaginary part next
  logic                        second_r;
  logic                        imag_valid_r;
  logic                        quad_valid_r;
  logic signed [   QUAD_W-1:0] quad_re;
  logic signed [   QUAD_W-1:0] quad_im;
  logic        [EXP_W_SUM-1:0] quad_exp;
  logic        [   FLAG_W-1:0] product_flags_r;
  logic        [   FLAG_W-1:0] quad_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
      imag_valid_r <= 1'b0;
      quad_valid_r <= 1'b0;
    end else begin
      second_r <= norm_valid;
      imag_valid_r <= second_r;
      quad_valid_r <= imag_valid_r;
    end
  end

  // both factors hold for two clocks: the read data until the next read, the
  // normalized bin until the next bin
  mth_phase_product #(
      .SHIFT_W(SHIFT_W),
      .EXP_W_SUM(EXP_W_SUM),
      .QUAD_W(QUAD_W)
  ) u_product (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_real(norm_valid),
      .i_imag(second_r),
      .i_close(imag_valid_r),
      .i_first_re(stored_re),
      .i_first_im(stored_im),
      .i_first_shift(stored_shift),
      .i_second_re(norm_re),
      .i_second_im(norm_im),
      .i_second_shift(norm_shift),
      .o_re(quad_re),
      .o_im(quad_im),
      .o_exp(quad_exp)
  );

  always_ff @(posedge i_clk) begin
    if (norm_valid) begin
      product_flags_r <= norm_tag[TAG_W-1-:FLAG_W];
    end
    if (imag_valid_r) begin
      quad_flags_r <= product_flags_r;
    end
  end

  // X and Y sum z, then group sum w, on one align and add path
  logic                          quad_y;
  logic                          quad_product;
  logic        [STEP_FLAG_W-2:0] quad_group_flags;
  logic signed [     QUAD_W-1:0] hold_re_r;
  logic signed [     QUAD_W-1:0] hold_im_r;
  logic        [  EXP_W_SUM-1:0] hold_exp_r;

  assign {quad_y, quad_product, quad_group_flags} = quad_flags_r;

  always_ff @(posedge i_clk) begin
    if (quad_valid_r && !quad_y) begin
      hold_re_r  <= quad_re;
      hold_im_r  <= quad_im;
      hold_exp_r <= quad_exp;
    end
  end

  // z leaves the path 3 clocks after its Y product and comes straight back as
  // a group step, while Y products are at least 4 clocks apart, so the two
  // steps never meet
  logic                                         sum_valid_r;
  logic signed [    GROUP_W-1:0]                sum_re_r;
  logic signed [    GROUP_W-1:0]                sum_im_r;
  logic        [  EXP_W_SUM-1:0]                sum_exp_r;
  logic        [STEP_FLAG_W-1:0]                sum_flags_r;
  logic                                         sum_group;
  logic                                         sum_start;
  logic                                         sum_emit;
  logic        [FIBER_POS_W-1:0]                sum_fiber;

  logic        [     FIBERS-1:0][  GROUP_W-1:0] group_re_r;
  logic        [     FIBERS-1:0][  GROUP_W-1:0] group_im_r;
  logic        [     FIBERS-1:0][EXP_W_SUM-1:0] group_exp_r;

  logic                                         pair_step;
  logic                                         group_step;
  logic signed [    GROUP_W-1:0]                held_re;
  logic signed [    GROUP_W-1:0]                held_im;
  logic        [  EXP_W_SUM-1:0]                held_exp;
  logic signed [    GROUP_W-1:0]                new_re;
  logic signed [    GROUP_W-1:0]                new_im;
  logic        [  EXP_W_SUM-1:0]                new_exp;
  logic        [STEP_FLAG_W-1:0]                step_flags;

  assign sum_group  = sum_flags_r[STEP_FLAG_W-1];
  assign sum_start  = sum_flags_r[STEP_FLAG_W-2];
  assign sum_emit   = sum_flags_r[STEP_FLAG_W-3];
  assign sum_fiber  = sum_flags_r[FIBER_POS_W-1:0];
  assign pair_step  = quad_valid_r && quad_y && quad_product;
  assign group_step = sum_valid_r && !sum_group;

  // the held operand is X or w, and it counts as larger on equal exponents.
  // The first product of a group meets a zero w at exponent 0, so w = z.
  always_comb begin
    if (group_step) begin
      held_re = sum_start ? '0 : $signed(group_re_r[sum_fiber]);
      held_im = sum_start ? '0 : $signed(group_im_r[sum_fiber]);
      held_exp = sum_start ? '0 : group_exp_r[sum_fiber];
      new_re = sum_re_r;
      new_im = sum_im_r;
      new_exp = sum_exp_r;
      step_flags = {1'b1, sum_flags_r[STEP_FLAG_W-2:0]};
    end else begin
      held_re = GROUP_W'(hold_re_r);
      held_im = GROUP_W'(hold_im_r);
      held_exp = hold_exp_r;
      new_re = GROUP_W'(quad_re);
      new_im = GROUP_W'(quad_im);
      new_exp = quad_exp;
      step_flags = {1'b0, quad_group_flags};
    end
  end

  // align and round the smaller operand
  logic                          held_larger;
  logic        [  EXP_W_SUM-1:0] align;
  logic signed [    GROUP_W-1:0] small_re;
  logic signed [    GROUP_W-1:0] small_im;
  logic        [    GROUP_W-1:0] bias;
  logic                          align_valid_r;
  logic signed [    GROUP_W-1:0] big_re_r;
  logic signed [    GROUP_W-1:0] big_im_r;
  logic signed [    GROUP_W-1:0] small_re_r;
  logic signed [    GROUP_W-1:0] small_im_r;
  logic        [  EXP_W_SUM-1:0] align_r;
  logic        [  EXP_W_SUM-1:0] align_exp_r;
  logic        [STEP_FLAG_W-1:0] align_flags_r;

  assign held_larger = held_exp >= new_exp;
  assign align = held_larger ? held_exp - new_exp : new_exp - held_exp;
  assign small_re = held_larger ? new_re : held_re;
  assign small_im = held_larger ? new_im : held_im;
  assign bias = (align == '0) ? '0 : GROUP_W'(1) << (align - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= 1'b0;
    end else begin
      align_valid_r <= pair_step || group_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_step || group_step) begin
      big_re_r <= held_larger ? held_re : new_re;
      big_im_r <= held_larger ? held_im : new_im;
      small_re_r <= small_re + $signed(bias) - GROUP_W'(small_re[GROUP_W-1] && (align != '0));
      small_im_r <= small_im + $signed(bias) - GROUP_W'(small_im[GROUP_W-1] && (align != '0));
      align_r <= align;
      align_exp_r <= held_larger ? held_exp : new_exp;
      align_flags_r <= step_flags;
    end
  end

  // shift
  logic                          shifted_valid_r;
  logic signed [    GROUP_W-1:0] shifted_big_re_r;
  logic signed [    GROUP_W-1:0] shifted_big_im_r;
  logic signed [    GROUP_W-1:0] shifted_re_r;
  logic signed [    GROUP_W-1:0] shifted_im_r;
  logic        [  EXP_W_SUM-1:0] shifted_exp_r;
  logic        [STEP_FLAG_W-1:0] shifted_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shifted_valid_r <= 1'b0;
    end else begin
      shifted_valid_r <= align_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (align_valid_r) begin
      shifted_big_re_r <= big_re_r;
      shifted_big_im_r <= big_im_r;
      shifted_re_r <= small_re_r >>> align_r;
      shifted_im_r <= small_im_r >>> align_r;
      shifted_exp_r <= align_exp_r;
      shifted_flags_r <= align_flags_r;
    end
  end

  // add, then w to its fiber's register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= shifted_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shifted_valid_r) begin
      sum_re_r <= shifted_big_re_r + shifted_re_r;
      sum_im_r <= shifted_big_im_r + shifted_im_r;
      sum_exp_r <= shifted_exp_r;
      sum_flags_r <= shifted_flags_r;
    end
  end

  logic group_write;
  logic out_valid;

  assign group_write = sum_valid_r && sum_group;
  assign out_valid   = group_write && sum_emit;

  always_ff @(posedge i_clk) begin
    if (group_write) begin
      group_re_r[sum_fiber]  <= sum_re_r;
      group_im_r[sum_fiber]  <= sum_im_r;
      group_exp_r[sum_fiber] <= sum_exp_r;
    end
  end

  // a w beyond 32 bits loses at least 18 bits in the normalization, which
  // rounds on bit 17 and above only. It is scaled here to
  // sign(w) * floor(|w| / 16), which keeps those bits exact, so the vectoring
  // path stays at 32 bits.
  logic                        wide_re;
  logic                        wide_im;
  logic                        wide;
  logic signed [   QUAD_W-1:0] scaled_re;
  logic signed [   QUAD_W-1:0] scaled_im;
  logic                        out_valid_r;
  logic signed [   QUAD_W-1:0] out_re_r;
  logic signed [   QUAD_W-1:0] out_im_r;
  logic        [EXP_W_SUM-1:0] out_exp_r;
  logic        [          1:0] out_flags_r;

  assign wide_re = sum_re_r[GROUP_W-1:QUAD_W-1] != '0 && sum_re_r[GROUP_W-1:QUAD_W-1] != '1;
  assign wide_im = sum_im_r[GROUP_W-1:QUAD_W-1] != '0 && sum_im_r[GROUP_W-1:QUAD_W-1] != '1;
  assign wide = wide_re || wide_im;
  assign scaled_re = QUAD_W'(sum_re_r >>> SCALE_SHIFT)
                   + QUAD_W'(sum_re_r[GROUP_W-1] && (sum_re_r[SCALE_SHIFT-1:0] != '0));
  assign scaled_im = QUAD_W'(sum_im_r >>> SCALE_SHIFT)
                   + QUAD_W'(sum_im_r[GROUP_W-1] && (sum_im_r[SCALE_SHIFT-1:0] != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid) begin
      out_re_r <= wide ? scaled_re : QUAD_W'(sum_re_r);
      out_im_r <= wide ? scaled_im : QUAD_W'(sum_im_r);
      out_exp_r <= wide ? sum_exp_r + EXP_W_SUM'(SCALE_SHIFT) : sum_exp_r;
      out_flags_r <= sum_flags_r[FIBER_POS_W+:2];
    end
  end

  // phase, magnitude and fade
  logic [1:0] vector_flags;

  mth_phase_vector #(
      .FLAG_W (2),
      .LATENCY(VECTOR_CLOCKS)
  ) u_vector (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid_r),
      .i_re(out_re_r),
      .i_im(out_im_r),
      .i_exp(out_exp_r),
      .i_flags(out_flags_r),
      .i_fade_threshold(i_fade_threshold),
      .o_valid(o_valid),
      .o_flags(vector_flags),
      .o_phase(o_phase),
      .o_mag(o_mag),
      .o_fade(o_fade)
  );

  assign o_first = o_valid && vector_flags[1];
  assign o_last  = o_valid && vector_flags[0];

  logic unused_ctx;
  assign unused_ctx = ^{i_ctx.pair, i_ctx.event_enable, i_ctx.event_zone, i_ctx.event_limit,
                        i_ctx.shot, i_ctx.epoch, i_ctx.layout_epoch, i_ctx.accumulate, i_ctx.fade_threshold,
                        i_ctx.highpass, i_ctx.highpass_shift, i_ctx.emit, i_ctx.decimate_pairs,
                        i_ctx.fiber_enable[FIBER_MAX-1:FIBERS], i_lane[LANE_W-1:POS_W]};

  // normalized without lift, so the lift is always zero
  logic unused_lift;
  assign unused_lift = ^norm_lift;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("mth_phase: lane bins in two consecutive clocks");
  logic [POS_W-1:0] expect_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_pos_r <= '0;
    end else if (i_valid) begin
      expect_pos_r <= (pos == POS_W'(LANES - 1)) ? '0 : pos + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> (pos == (i_first ? POS_W'(0) : expect_pos_r)))
  else $error("mth_phase: lane bins out of order");

  // an output leaves exactly LATENCY clocks after the Y lane bin that makes it
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], i_valid && in_emit};
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1])
  else $error("mth_phase: latency differs from %0d", LATENCY);

  // |w| stays at or below 2^34 (16 products of at most 2^30), so the
  // scaled value fits 32 bits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sum_valid_r |-> ($signed(sum_re_r) <= GROUP_LIMIT) && ($signed(sum_re_r) >= -GROUP_LIMIT)
                                   && ($signed(sum_im_r) <= GROUP_LIMIT)
                                   && ($signed(sum_im_r) >= -GROUP_LIMIT))
  else $error("mth_phase: group sum beyond 2^34");

  // the shared align and add path takes one step per clock
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pair_step && group_step))
  else $error("mth_phase: X and Y sum and group sum in one clock");

  // a group continues only the open group of its fiber
  logic [FIBERS-1:0] group_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_open_r <= '0;
    end else if (group_write) begin
      group_open_r[sum_fiber] <= !sum_emit;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   group_step && !sum_start |-> group_open_r[sum_fiber])
  else $error("mth_phase: group sum without its first product");

  // K of 1, 2, 4, 8 or 16, and floor((BINS - g) / K) outputs per enabled fiber
  logic [BIN_W-1:0] bins_after_gauge;
  logic [BIN_W-1:0] expect_outputs;
  logic [BIN_W-1:0] emit_count_r;
  logic [BIN_W-1:0] emit_count_now;
  logic             frame_done;
  logic             bad_decimation_r;
  logic             bad_count_r;

  assign bins_after_gauge = i_ctx.bin_count - BIN_W'(i_ctx.gauge);
  assign expect_outputs = BIN_W'($countones(
      fiber_enable
  )) * (bins_after_gauge >> $clog2(
      i_ctx.decimate_bins
  ));
  assign emit_count_now = (i_first ? '0 : emit_count_r) + BIN_W'(in_emit);
  assign frame_done = bin_end && (bins_left_now == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_count_r <= '0;
      bad_decimation_r <= 1'b0;
      bad_count_r <= 1'b0;
    end else begin
      if (i_valid) begin
        emit_count_r <= emit_count_now;
      end
      bad_decimation_r <= i_valid && i_first
                        && (!(i_ctx.decimate_bins inside {5'd1, 5'd2, 5'd4, 5'd8, 5'd16})
                            || (bins_after_gauge < BIN_W'(i_ctx.decimate_bins)));
      bad_count_r <= i_valid && frame_done && (emit_count_now != expect_outputs);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_decimation_r)
  else $error("mth_phase: K not a power of two up to 16, or above BINS - g");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_count_r)
  else $error("mth_phase: outputs of a frame differ from floor((BINS - g) / K) per fiber");

  // o_first opens a frame's outputs and o_last closes them
  logic out_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= 1'b0;
    end else if (o_valid) begin
      out_open_r <= !o_last;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_first != out_open_r))
  else $error("mth_phase: output outside its frame's first and last");

  // cover points, registered first since the simulator samples input terms late
  logic cover_gauge_16_r;
  logic cover_gauge_1_r;
  logic cover_one_fiber_r;
  logic cover_faded_output_r;
  logic cover_group_16_r;
  logic cover_leftover_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_gauge_16_r <= 1'b0;
      cover_gauge_1_r <= 1'b0;
      cover_one_fiber_r <= 1'b0;
      cover_faded_output_r <= 1'b0;
      cover_group_16_r <= 1'b0;
      cover_leftover_r <= 1'b0;
    end else begin
      cover_group_16_r <= i_valid && i_first && (i_ctx.decimate_bins == DECIMATE_BINS_W'(DECIMATE_BINS_MAX));
      cover_leftover_r <= i_valid && in_product && !group_end && last_group && (bins_left_now == '0);
      cover_gauge_16_r <= i_valid && i_first && (i_ctx.gauge == GAUGE_W'(GAUGE_MAX));
      cover_gauge_1_r <= i_valid && i_first && (i_ctx.gauge == GAUGE_W'(1));
      cover_one_fiber_r <= i_valid && i_first && (fiber_enable != '1);
      cover_faded_output_r <= o_valid && o_fade;
    end
  end

  cover_gauge_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_gauge_16_r);
  cover_gauge_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_gauge_1_r);
  cover_one_fiber :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_one_fiber_r);
  cover_faded_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_faded_output_r);
  cover_group_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_group_16_r);
  cover_leftover :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_leftover_r);
`endif

endmodule

module mth_pair_d
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 32768
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_first,
    input  logic       [  LANE_W-1:0] i_lane,
    input  logic       [  CORR_W-1:0] i_a_i,
    input  logic       [  CORR_W-1:0] i_a_q,
    input  logic       [  CORR_W-1:0] i_b_i,
    input  logic       [  CORR_W-1:0] i_b_q,
    input  shot_t                     i_ctx,
    input  logic                      i_burst_valid,
    input  burst_t                    i_burst,
    output logic                      o_valid,
    output logic                      o_first,
    output logic                      o_last,
    output logic       [  LANE_W-1:0] o_lane,
    output logic       [   SUM_W-1:0] o_i,
    output logic       [   SUM_W-1:0] o_q,
    output frame_ctx_t                o_ctx,
    output logic                      o_header_valid,
    output header_t                   o_header,
    output logic       [  SHOT_W-1:0] o_header_shot,
    output logic                      o_shot_end,
    output logic       [  SHOT_W-1:0] o_shot_end_num,
    output logic       [EV_COUNT-1:0] o_events
);

  localparam int LANES = sense_lanes(VARIANT_D);
  localparam int FIBERS = fiber_count(VARIANT_D);
  localparam int POS_W = clog2_min1(LANES);
  localparam int ROW_SLOTS = 13;
  localparam int SLOT_W = $clog2(ROW_SLOTS);
  localparam int ROWS = (MAX_BINS * LANES + ROW_SLOTS - 1) / ROW_SLOTS;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int TAG_W = POS_W + 2;

  // front end
  logic                       shot_start;
  logic                       window_now;
  logic        [   POS_W-1:0] pos_now;
  logic        [   BIN_W-1:0] bin_now;
  logic                       in_valid;
  logic signed [  CORR_W-1:0] in_re;
  logic signed [  CORR_W-1:0] in_im;
  logic                       in_first;
  logic                       in_last;
  logic        [   POS_W-1:0] in_pos;
  logic                       busy;
  logic                       shot_end;
  logic                       window_done;
  logic                       burst_seen;
  burst_t                     burst;
  logic signed [PHASOR_W-1:0] phasor_re;
  logic signed [PHASOR_W-1:0] phasor_im;
  logic                       shot_b_r;

  mth_pair_window #(
      .LANES(LANES)
  ) u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_lane(i_lane),
      .i_a_i(i_a_i),
      .i_a_q(i_a_q),
      .i_b_i(i_b_i),
      .i_b_q(i_b_q),
      .i_code_b(i_ctx.code_b),
      .i_bin_offset(i_ctx.cfg.bin_offset),
      .i_bin_count(i_ctx.cfg.bin_count),
      .i_burst_valid(i_burst_valid),
      .i_burst(i_burst),
      .i_window_done(window_done),
      .o_shot_start(shot_start),
      .o_window_now(window_now),
      .o_pos_now(pos_now),
      .o_bin_now(bin_now),
      .o_valid(in_valid),
      .o_re(in_re),
      .o_im(in_im),
      .o_first(in_first),
      .o_last(in_last),
      .o_pos(in_pos),
      .o_busy(busy),
      .o_shot_end(shot_end),
      .o_burst_seen(burst_seen),
      .o_burst(burst),
      .o_phasor_re(phasor_re),
      .o_phasor_im(phasor_im)
  );

  // the current sample serves the S bitmap lookup only
  logic unused_now;
  assign unused_now = ^{window_now, pos_now, bin_now};

  // quantize, with the phasor of the B burst
  logic             ahead_valid;
  logic [TAG_W-1:0] ahead_tag;
  logic             quant_valid;
  logic [BFP_W-1:0] quant_sample;
  logic [TAG_W-1:0] quant_tag;

  mth_pair_quant #(
      .TAG_W(TAG_W)
  ) u_quant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .i_re(in_re),
      .i_im(in_im),
      .i_phasor_re(phasor_re),
      .i_phasor_im(phasor_im),
      .i_tag({in_first, in_last, in_pos}),
      .o_ahead_valid(ahead_valid),
      .o_ahead_tag(ahead_tag),
      .o_valid(quant_valid),
      .o_sample(quant_sample),
      .o_tag(quant_tag)
  );

  // A store: rows of 13 samples, written whole
  logic                  ahead_first;
  logic                  unused_ahead_pos;
  logic                  ahead_last;
  logic [    SLOT_W-1:0] slot_r;
  logic [ROW_ADDR_W-1:0] row_r;
  logic [    SLOT_W-1:0] slot_ahead;
  logic [ROW_ADDR_W-1:0] row_ahead;
  logic [    SLOT_W-1:0] slot_out_r;
  logic                  write_ahead;
  logic                  read_first_ahead;
  logic                  read_next_ahead;
  logic [ROW_ADDR_W-1:0] addr_ahead;
  logic [     BFP_W-1:0] stored;

  // the row and slot are counted one clock ahead, so the RAM controls leave a register
  assign {ahead_first, ahead_last} = ahead_tag[TAG_W-1-:2];
  assign unused_ahead_pos = ^ahead_tag[POS_W-1:0];
  assign slot_ahead = ahead_first ? '0 : slot_r;
  assign row_ahead = ahead_first ? '0 : row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      row_r  <= '0;
    end else if (ahead_valid) begin
      if (slot_ahead == SLOT_W'(ROW_SLOTS - 1)) begin
        slot_r <= '0;
        row_r  <= row_ahead + 1'b1;
      end else begin
        slot_r <= slot_ahead + 1'b1;
        row_r  <= row_ahead;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ahead_valid) begin
      slot_out_r <= slot_ahead;
    end
  end

  // a B shot reads row 0 at its start and the next row as it takes slot 12
  assign write_ahead = ahead_valid && !shot_b_r
                    && ((slot_ahead == SLOT_W'(ROW_SLOTS - 1)) || ahead_last);
  assign read_first_ahead = shot_start && i_ctx.code_b;
  assign read_next_ahead = ahead_valid && shot_b_r && !ahead_last
                        && (slot_ahead == SLOT_W'(ROW_SLOTS - 1));

  always_comb begin
    if (write_ahead) begin
      addr_ahead = row_ahead;
    end else if (read_first_ahead) begin
      addr_ahead = '0;
    end else begin
      addr_ahead = row_ahead + 1'b1;
    end
  end

  mth_pair_store #(
      .ROWS(ROWS),
      .ROW_SLOTS(ROW_SLOTS)
  ) u_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_write(write_ahead),
      .i_read(read_first_ahead || read_next_ahead),
      .i_addr(addr_ahead),
      .i_gather(quant_valid && !shot_b_r),
      .i_slot(slot_out_r),
      .i_sample(quant_sample),
      .o_stored(stored)
  );

  // sum
  logic             sum_valid;
  logic [TAG_W-1:0] sum_tag;
  logic             sum_first;
  logic             sum_last;
  logic [POS_W-1:0] sum_pos;
  logic             keep_r;

  mth_pair_sum #(
      .TAG_W(TAG_W)
  ) u_sum (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(quant_valid),
      .i_a(stored),
      .i_b(quant_sample),
      .i_tag(quant_tag),
      .o_valid(sum_valid),
      .o_re(o_i),
      .o_im(o_q),
      .o_tag(sum_tag)
  );

  assign {sum_first, sum_last, sum_pos} = sum_tag;
  assign o_valid = sum_valid && keep_r;
  assign o_first = o_valid && sum_first;
  assign o_last = o_valid && sum_last;
  assign o_lane = LANE_W'(sum_pos);

  assign window_done = sum_valid && sum_last;
  assign o_shot_end = shot_end;
  assign o_shot_end_num = i_ctx.shot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_b_r <= 1'b0;
    end else if (shot_start) begin
      shot_b_r <= i_ctx.code_b;
    end
  end

  // pairing rules and counts
  mth_pair_rules u_rules (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_shot_start(shot_start),
      .i_ctx(i_ctx),
      .i_burst_seen(burst_seen),
      .i_burst(burst),
      .i_sensor_count('0),
      .i_overflow(1'b0),
      .o_keep(keep_r),
      .o_header_valid(o_header_valid),
      .o_header(o_header),
      .o_header_shot(o_header_shot),
      .o_events(o_events)
  );

  // frame context of the B record
  assign o_ctx = frame_context(i_ctx, FIBER_MAX'((1 << FIBERS) - 1));

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("mth_pair_d: samples in two consecutive clocks");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_valid |-> !(busy && shot_b_r))
  else $error("mth_pair_d: burst result during a B shot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_i, o_q}))
  else $error("mth_pair_d: unknown output");
`endif

endmodule

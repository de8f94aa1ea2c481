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
    output logic                      o_shot_end,
    output logic       [  SHOT_W-1:0] o_shot_end_num,
    output logic       [EV_COUNT-1:0] o_events
);

  localparam int LANES = sense_lanes(VARIANT_D);
  localparam int FIBERS = fiber_count(VARIANT_D);
  localparam int POS_W = clog2_min1(LANES);
  localparam int LAG_W = BIN_W + 1;
  localparam int ROW_SLOTS = 13;
  localparam int SLOT_W = 4;
  localparam int ROW_W = ROW_SLOTS * BFP_W;
  localparam int ROWS = (MAX_BINS * LANES + ROW_SLOTS - 1) / ROW_SLOTS;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int TAG_W = POS_W + 2;
  localparam int EXPANDED_W = SUM_W - 1;
  localparam logic signed [PHASOR_W-1:0] PHASOR_ONE = PHASOR_W'(1 << PHASOR_FRAC);

  // shot start and lane position
  logic             shot_start;
  logic             started_r;
  logic [LAG_W-1:0] lag_r;
  logic [POS_W-1:0] pos_now;
  logic [LAG_W-1:0] lag_now;
  logic [LAG_W-1:0] lag_last_r;
  logic [LAG_W-1:0] window_start;
  logic             in_window;
  logic             window_first;
  logic             window_last;
  logic             shot_b_r;
  logic             busy_r;

  assign pos_now = POS_W'(i_lane);
  assign shot_start = i_valid && i_first && (i_lane == '0);
  assign lag_now = shot_start ? '0 : lag_r;
  assign window_start = LAG_W'(i_ctx.cfg.bin_offset);

  // the first sample of a shot is lag 0
  always_comb begin
    if (shot_start) begin
      in_window = (window_start == '0);
    end else begin
      in_window = started_r && (lag_now >= window_start) && (lag_now <= lag_last_r);
    end
  end
  assign window_first = in_window && (lag_now == window_start) && (pos_now == '0);
  // lag 0 ends no window, since a window holds whole chips
  assign window_last = in_window && !shot_start && (lag_now == lag_last_r)
                    && (pos_now == POS_W'(LANES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      lag_r <= '0;
    end else if (i_valid) begin
      started_r <= started_r || shot_start;
      if (pos_now == POS_W'(LANES - 1)) begin
        lag_r <= (lag_now == '1) ? lag_now : lag_now + 1'b1;
      end else begin
        lag_r <= lag_now;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      lag_last_r <= LAG_W'(i_ctx.cfg.bin_offset) + LAG_W'(i_ctx.cfg.bin_count) - 1'b1;
    end
  end

  // input stage
  logic                     in_valid_r;
  logic signed [CORR_W-1:0] in_re_r;
  logic signed [CORR_W-1:0] in_im_r;
  logic        [ TAG_W-1:0] in_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && in_window;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && in_window) begin
      in_re_r  <= i_ctx.code_b ? i_b_i : i_a_i;
      in_im_r  <= i_ctx.code_b ? i_b_q : i_a_q;
      in_tag_r <= {window_first, window_last, pos_now};
    end
  end

  // quantize, with the phasor of the B burst
  burst_t                     burst_r;
  logic                       burst_seen_r;
  logic signed [PHASOR_W-1:0] phasor_re_r;
  logic signed [PHASOR_W-1:0] phasor_im_r;
  logic                       ahead_valid;
  logic        [   TAG_W-1:0] ahead_tag;
  logic                       quant_valid;
  logic        [   BFP_W-1:0] quant_sample;
  logic        [   TAG_W-1:0] quant_tag;

  // the phasor is held for the shot, one in an A shot
  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      phasor_re_r <= i_ctx.code_b ? burst_r.phasor_re : PHASOR_ONE;
      phasor_im_r <= i_ctx.code_b ? burst_r.phasor_im : '0;
    end
  end

  mth_pair_quant #(
      .TAG_W(TAG_W)
  ) u_quant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_re(in_re_r),
      .i_im(in_im_r),
      .i_phasor_re(phasor_re_r),
      .i_phasor_im(phasor_im_r),
      .i_tag(in_tag_r),
      .o_ahead_valid(ahead_valid),
      .o_ahead_tag(ahead_tag),
      .o_valid(quant_valid),
      .o_sample(quant_sample),
      .o_tag(quant_tag)
  );


  // A store: rows of 13 samples, written whole
  logic                              ahead_first;
  logic                              unused_ahead_pos;
  logic                              ahead_last;
  logic [     SLOT_W-1:0]            slot_r;
  logic [ ROW_ADDR_W-1:0]            row_r;
  logic [     SLOT_W-1:0]            slot_ahead;
  logic [ ROW_ADDR_W-1:0]            row_ahead;
  logic [     SLOT_W-1:0]            slot_out_r;
  logic [  ROW_SLOTS-2:0][BFP_W-1:0] gather_r;
  logic [  ROW_SLOTS-1:0][BFP_W-1:0] row_write;
  logic [  ROW_SLOTS-1:0][BFP_W-1:0] row_read;
  logic [(1<<SLOT_W)-1:0][BFP_W-1:0] row_padded;
  logic                              write_ahead;
  logic                              read_first_ahead;
  logic                              read_next_ahead;
  logic [ ROW_ADDR_W-1:0]            addr_ahead;
  logic                              store_enable_r;
  logic                              store_write_r;
  logic [ ROW_ADDR_W-1:0]            store_addr_r;
  logic [      ROW_W-1:0]            store_rdata;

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

  always_comb begin
    for (int slot = 0; slot < ROW_SLOTS - 1; slot++) begin
      row_write[slot] = (slot_out_r == SLOT_W'(slot)) ? quant_sample : gather_r[slot];
    end
    row_write[ROW_SLOTS-1] = quant_sample;
  end

  always_ff @(posedge i_clk) begin
    if (quant_valid && !shot_b_r) begin
      gather_r <= row_write[ROW_SLOTS-2:0];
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_enable_r <= 1'b0;
      store_write_r  <= 1'b0;
    end else begin
      store_enable_r <= write_ahead || read_first_ahead || read_next_ahead;
      store_write_r  <= write_ahead;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_ahead || read_first_ahead || read_next_ahead) begin
      store_addr_r <= addr_ahead;
    end
  end

  mth_ram_sp #(
      .WORDS(ROWS),
      .WIDTH(ROW_W)
  ) u_store (
      .i_clk(i_clk),
      .i_en(store_enable_r),
      .i_we(store_write_r),
      .i_addr(store_addr_r),
      .i_wdata(row_write),
      .o_rdata(store_rdata)
  );

  assign row_read = store_rdata;

  // expand A and B
  function automatic logic signed [EXPANDED_W-1:0] expand(logic [MANT_W-1:0] mantissa,
                                                          logic [EXP_W-1:0] exponent);
    return EXPANDED_W'($signed(mantissa)) <<< exponent;
  endfunction

  logic        [     BFP_W-1:0] stored;
  logic                         expand_valid_r;
  logic signed [EXPANDED_W-1:0] a_re_r;
  logic signed [EXPANDED_W-1:0] a_im_r;
  logic signed [EXPANDED_W-1:0] b_re_r;
  logic signed [EXPANDED_W-1:0] b_im_r;
  logic        [     TAG_W-1:0] expand_tag_r;

  // pad to a power of two, so the slot select has no undefined entry
  assign row_padded = {{((1 << SLOT_W) - ROW_SLOTS) {BFP_W'(0)}}, row_read};
  assign stored = row_padded[slot_out_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expand_valid_r <= 1'b0;
    end else begin
      expand_valid_r <= quant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (quant_valid) begin
      a_re_r <= expand(stored[MANT_W-1:0], stored[BFP_W-1-:EXP_W]);
      a_im_r <= expand(stored[2*MANT_W-1:MANT_W], stored[BFP_W-1-:EXP_W]);
      b_re_r <= expand(quant_sample[MANT_W-1:0], quant_sample[BFP_W-1-:EXP_W]);
      b_im_r <= expand(quant_sample[2*MANT_W-1:MANT_W], quant_sample[BFP_W-1-:EXP_W]);
      expand_tag_r <= quant_tag;
    end
  end

  // sum
  logic                    sum_valid_r;
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;
  logic        [TAG_W-1:0] sum_tag_r;
  logic                    sum_first;
  logic                    sum_last;
  logic        [POS_W-1:0] sum_pos;
  logic                    keep_r;
  logic                    shot_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= expand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (expand_valid_r) begin
      sum_re_r  <= SUM_W'(a_re_r) + SUM_W'(b_re_r);
      sum_im_r  <= SUM_W'(a_im_r) + SUM_W'(b_im_r);
      sum_tag_r <= expand_tag_r;
    end
  end

  assign {sum_first, sum_last, sum_pos} = sum_tag_r;
  assign o_valid = sum_valid_r && keep_r;
  assign o_first = o_valid && sum_first;
  assign o_last = o_valid && sum_last;
  assign o_lane = LANE_W'(sum_pos);
  assign o_i = sum_re_r;
  assign o_q = sum_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_end_r <= 1'b0;
    end else begin
      shot_end_r <= sum_valid_r && sum_last;
    end
  end

  assign o_shot_end = shot_end_r;
  assign o_shot_end_num = i_ctx.shot;

  // busy from a shot start until its end is reported
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      shot_b_r <= 1'b0;
    end else begin
      if (shot_start) begin
        busy_r   <= 1'b1;
        shot_b_r <= i_ctx.code_b;
      end else if (shot_end_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  // burst results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_seen_r <= 1'b0;
    end else if (i_burst_valid) begin
      burst_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_burst_valid) begin
      burst_r <= i_burst;
    end
  end

  // pairing rules and counts
  mth_pair_rules u_rules (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_shot_start(shot_start),
      .i_ctx(i_ctx),
      .i_burst_seen(burst_seen_r),
      .i_burst(burst_r),
      .i_sensor_count('0),
      .i_overflow(1'b0),
      .o_keep(keep_r),
      .o_header_valid(o_header_valid),
      .o_header(o_header),
      .o_events(o_events)
  );

  // frame context of the B record
  assign o_ctx = frame_context(i_ctx, FIBER_MAX'((1 << FIBERS) - 1));

  logic unused_lane;
  assign unused_lane = ^i_lane[LANE_W-1:POS_W];

`ifndef SYNTHESIS
  // the simulator samples a combinational antecedent after the clock edge, so
  // checks that mix inputs and registers are registered first
  logic overlap_r;
  logic conflict_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overlap_r  <= 1'b0;
      conflict_r <= 1'b0;
    end else begin
      overlap_r  <= shot_start && busy_r;
      conflict_r <= write_ahead && (read_first_ahead || read_next_ahead);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_lane < LANE_W'(LANES)))
  else $error("mth_pair: lane beyond the sensing lanes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("mth_pair: samples in two consecutive clocks");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_valid |-> !(busy_r && shot_b_r))
  else $error("mth_pair: burst result during a B shot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overlap_r)
  else $error("mth_pair: shot started before the previous window ended");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !conflict_r)
  else $error("mth_pair: store read and write in one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_i, o_q}))
  else $error("mth_pair: unknown output");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shot_end |=> !o_shot_end)
  else $error("mth_pair: shot end longer than one clock");
`endif

endmodule

module mth_pair_s
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 4096
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_valid,
    input  logic                                                  i_first,
    input  logic       [          LANE_W-1:0]                     i_lane,
    input  logic       [          CORR_W-1:0]                     i_a_i,
    input  logic       [          CORR_W-1:0]                     i_a_q,
    input  logic       [          CORR_W-1:0]                     i_b_i,
    input  logic       [          CORR_W-1:0]                     i_b_q,
    input  shot_t                                                 i_ctx,
    input  logic                                                  i_burst_valid,
    input  burst_t                                                i_burst,
    input  logic       [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    output logic                                                  o_bitmap_read,
    output logic       [   BITMAP_ADDR_W-1:0]                     o_bitmap_addr,
    input  logic       [BITMAP_WORD_BINS-1:0]                     i_bitmap_data,
    output logic                                                  o_valid,
    output logic       [          LANE_W-1:0]                     o_lane,
    output logic       [           SUM_W-1:0]                     o_i,
    output logic       [           SUM_W-1:0]                     o_q,
    output frame_ctx_t                                            o_ctx,
    output logic       [     REFLECTOR_W-1:0]                     o_index,
    output logic                                                  o_walk,
    output logic       [       FIBER_MAX-1:0][        MARK_W-1:0] o_marks,
    output logic                                                  o_header_valid,
    output header_t                                               o_header,
    output logic                                                  o_shot_end,
    output logic       [          SHOT_W-1:0]                     o_shot_end_num,
    output logic       [        EV_COUNT-1:0]                     o_events
);

  localparam int LANES = sense_lanes(VARIANT_S);
  localparam int FIBERS = fiber_count(VARIANT_S);
  localparam int POS_W = clog2_min1(LANES);
  localparam int LAG_W = BIN_W + 1;

  // bitmap words are fetched a chunk of 8 bins at a time
  localparam int WORD_INDEX_W = BITMAP_ADDR_W - FIBER_W;
  localparam int WORD_BIT_W = $clog2(BITMAP_WORD_BINS);
  localparam int BIN_INDEX_W = WORD_INDEX_W + WORD_BIT_W;
  localparam int CHUNK_BINS = 8;
  localparam int CHUNK_BIT_W = $clog2(CHUNK_BINS);
  localparam int CHUNK_W = WORD_BIT_W - CHUNK_BIT_W;
  localparam int WORD_COUNT = (MAX_BINS + BITMAP_WORD_BINS - 1) / BITMAP_WORD_BINS;

  // the bitmap word is back one clock after the request register plus its latency
  localparam int LOOK_STAGES = TABLE_READ_LATENCY + 1;
  // the store decision sits where a read of the A row is back exactly in time
  localparam int PICK_STAGES = 4;
  localparam int TAKE_STAGES = 5;
  localparam int SLOT_STAGES = 3;
  localparam int ROW_STAGES = 2;

  // A store: four samples in a 96-bit row
  localparam int REFLECTORS = (MAX_BINS < REFLECTOR_MAX) ? MAX_BINS : REFLECTOR_MAX;
  localparam int ROW_SLOTS = 4;
  localparam int SLOT_W = $clog2(ROW_SLOTS);
  localparam int ROW_W = ROW_SLOTS * BFP_W;
  localparam int STORE_SAMPLES = FIBERS * REFLECTORS;
  localparam int ROWS = STORE_SAMPLES / ROW_SLOTS;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int STORED_W = SLOT_W + ROW_ADDR_W;
  localparam int EXPANDED_W = SUM_W - 1;
  localparam logic signed [PHASOR_W-1:0] PHASOR_ONE = PHASOR_W'(1 << PHASOR_FRAC);

  // shot start and lane position
  logic                   shot_start;
  logic                   started_r;
  logic [      LAG_W-1:0] lag_r;
  logic [      POS_W-1:0] pos_now;
  logic [      LAG_W-1:0] lag_now;
  logic [      LAG_W-1:0] lag_last_r;
  logic [      LAG_W-1:0] window_start;
  logic                   in_window;
  logic                   window_last;
  logic [BIN_INDEX_W-1:0] bin_now;
  logic                   shot_b_r;
  logic                   busy_r;

  assign pos_now = POS_W'(i_lane);
  assign shot_start = i_valid && i_first && (i_lane == '0);
  assign lag_now = shot_start ? '0 : lag_r;
  assign window_start = LAG_W'(i_ctx.cfg.bin_offset);
  assign bin_now = lag_now[BIN_INDEX_W-1:0] - window_start[BIN_INDEX_W-1:0];

  // the first sample of a shot is lag 0
  always_comb begin
    if (shot_start) begin
      in_window = (window_start == '0);
    end else begin
      in_window = started_r && (lag_now >= window_start) && (lag_now <= lag_last_r);
    end
  end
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
  logic                     in_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && in_window;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && in_window) begin
      in_re_r   <= i_ctx.code_b ? i_b_i : i_a_i;
      in_im_r   <= i_ctx.code_b ? i_b_q : i_a_q;
      in_last_r <= window_last;
    end
  end

  // bitmap lookup: a request at the first bin of every chunk of an enabled fiber
  logic                                  live_now;
  logic                                  fetch_now;
  logic [  LOOK_STAGES-1:0]              look_live_r;
  logic [  LOOK_STAGES-1:0]              look_fetch_r;
  logic [  LOOK_STAGES-1:0][CHUNK_W-1:0] look_chunk_r;
  logic [  LOOK_STAGES-1:0][  POS_W-1:0] look_fiber_r;
  logic [BITMAP_ADDR_W-1:0]              bitmap_addr_r;

  assign live_now  = i_valid && in_window && i_ctx.cfg.fiber_enable[pos_now];
  assign fetch_now = live_now && (bin_now[CHUNK_BIT_W-1:0] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_live_r  <= '0;
      look_fetch_r <= '0;
    end else begin
      look_live_r  <= {look_live_r[LOOK_STAGES-2:0], live_now};
      look_fetch_r <= {look_fetch_r[LOOK_STAGES-2:0], fetch_now};
    end
  end

  always_ff @(posedge i_clk) begin
    look_chunk_r <= {look_chunk_r[LOOK_STAGES-2:0], bin_now[WORD_BIT_W-1:CHUNK_BIT_W]};
    look_fiber_r <= {look_fiber_r[LOOK_STAGES-2:0], pos_now};
  end

  always_ff @(posedge i_clk) begin
    if (fetch_now) begin
      bitmap_addr_r <= {FIBER_W'(pos_now), bin_now[BIN_INDEX_W-1:WORD_BIT_W]};
    end
  end

  assign o_bitmap_read = look_fetch_r[0];
  assign o_bitmap_addr = bitmap_addr_r;

  // marks: the first bin of a chunk from the word, the rest from each fiber's own bits
  logic [CHUNK_BINS-1:0]                 chunk_bits;
  logic [CHUNK_BINS-2:0]                 pending_bits;
  logic                                  look_live;
  logic                                  look_fetch;
  logic [     POS_W-1:0]                 look_fiber;
  logic                                  mark_now;
  logic [    FIBERS-1:0][CHUNK_BINS-2:0] pending_r;

  assign look_live = look_live_r[LOOK_STAGES-1];
  assign look_fetch = look_fetch_r[LOOK_STAGES-1];
  assign look_fiber = look_fiber_r[LOOK_STAGES-1];
  assign chunk_bits = i_bitmap_data[look_chunk_r[LOOK_STAGES-1]*CHUNK_BINS+:CHUNK_BINS];
  assign pending_bits = pending_r[look_fiber];
  assign mark_now = look_live && (look_fetch ? chunk_bits[0] : pending_bits[0]);

  always_ff @(posedge i_clk) begin
    if (look_live) begin
      if (look_fetch) begin
        pending_r[look_fiber] <= chunk_bits[CHUNK_BINS-1:1];
      end else begin
        pending_r[look_fiber] <= pending_bits >> 1;
      end
    end
  end

  // marked samples wait for the store decision
  logic [PICK_STAGES-1:0]            pick_marked_r;
  logic [PICK_STAGES-1:0][POS_W-1:0] pick_fiber_r;
  logic                              pick_marked;
  logic [      POS_W-1:0]            pick_fiber;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_marked_r <= '0;
    end else begin
      pick_marked_r <= {pick_marked_r[PICK_STAGES-2:0], mark_now};
    end
  end

  always_ff @(posedge i_clk) begin
    pick_fiber_r <= {pick_fiber_r[PICK_STAGES-2:0], look_fiber};
  end

  assign pick_marked = pick_marked_r[PICK_STAGES-1];
  assign pick_fiber  = pick_fiber_r[PICK_STAGES-1];

  // mark counts and the store sequence
  logic [    FIBERS-1:0][MARK_W-1:0] count_r;
  logic [    MARK_W-1:0]             count_now;
  logic                              taken;
  logic [  STORED_W-1:0]             stored_r;
  logic [    SLOT_W-1:0]             slot_now;
  logic [ROW_ADDR_W-1:0]             row_now;
  logic                              overflow_r;

  assign count_now = count_r[pick_fiber];
  // a fiber takes reflectors 0 to 511, later marks are dropped
  assign taken = pick_marked && !count_now[REFLECTOR_W];
  assign {row_now, slot_now} = stored_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      stored_r <= '0;
    end else if (shot_start) begin
      count_r  <= '0;
      stored_r <= '0;
    end else if (taken) begin
      count_r[pick_fiber] <= count_now + 1'b1;
      stored_r <= stored_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
    end else if (shot_start && !i_ctx.code_b) begin
      overflow_r <= 1'b0;
    end else if (pick_marked && !taken && !shot_b_r) begin
      overflow_r <= 1'b1;
    end
  end

  // the decision travels with its sample
  logic [TAKE_STAGES-1:0]                  take_taken_r;
  logic [TAKE_STAGES-1:0][      POS_W-1:0] take_fiber_r;
  logic [TAKE_STAGES-1:0][REFLECTOR_W-1:0] take_index_r;
  logic [SLOT_STAGES-1:0][     SLOT_W-1:0] take_slot_r;
  logic [ ROW_STAGES-1:0][ ROW_ADDR_W-1:0] take_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_taken_r <= '0;
    end else begin
      take_taken_r <= {take_taken_r[TAKE_STAGES-2:0], taken};
    end
  end

  always_ff @(posedge i_clk) begin
    take_fiber_r <= {take_fiber_r[TAKE_STAGES-2:0], pick_fiber};
    take_index_r <= {take_index_r[TAKE_STAGES-2:0], count_now[REFLECTOR_W-1:0]};
    take_slot_r  <= {take_slot_r[SLOT_STAGES-2:0], slot_now};
    take_row_r   <= {take_row_r[ROW_STAGES-2:0], row_now};
  end

  // quantize, with the phasor of the B burst
  burst_t                     burst_r;
  logic                       burst_seen_r;
  logic signed [PHASOR_W-1:0] phasor_re_r;
  logic signed [PHASOR_W-1:0] phasor_im_r;
  logic                       ahead_valid;
  logic                       ahead_last;
  logic                       quant_valid;
  logic        [   BFP_W-1:0] quant_sample;
  logic                       quant_last;

  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      phasor_re_r <= i_ctx.code_b ? burst_r.phasor_re : PHASOR_ONE;
      phasor_im_r <= i_ctx.code_b ? burst_r.phasor_im : '0;
    end
  end

  mth_pair_quant #(
      .TAG_W(1),
      .FULL_RATE(1'b1)
  ) u_quant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_re(in_re_r),
      .i_im(in_im_r),
      .i_phasor_re(phasor_re_r),
      .i_phasor_im(phasor_im_r),
      .i_tag(in_last_r),
      .o_ahead_valid(ahead_valid),
      .o_ahead_tag(ahead_last),
      .o_valid(quant_valid),
      .o_sample(quant_sample),
      .o_tag(quant_last)
  );

  // A store: an A shot writes a row with its fourth sample or at the window end,
  // a B shot reads a row in time for its first sample
  logic                             ahead_taken;
  logic [    SLOT_W-1:0]            ahead_slot;
  logic [    SLOT_W-1:0]            slot_out;
  logic                             write_ahead;
  logic                             read_ahead;
  logic                             store_enable_r;
  logic                             store_write_r;
  logic [ROW_ADDR_W-1:0]            store_addr_r;
  logic [ ROW_SLOTS-2:0][BFP_W-1:0] gather_r;
  logic [ ROW_SLOTS-1:0][BFP_W-1:0] row_write;
  logic [ ROW_SLOTS-1:0][BFP_W-1:0] row_read;
  logic [     ROW_W-1:0]            store_rdata;

  assign ahead_taken = take_taken_r[1];
  assign ahead_slot = take_slot_r[1];
  assign slot_out = take_slot_r[2];

  // an unmarked last sample still closes a partly gathered row
  assign write_ahead = ahead_valid && !shot_b_r
                    && ((ahead_taken && (ahead_slot == SLOT_W'(ROW_SLOTS - 1)))
                     || (ahead_last && (ahead_taken || (ahead_slot != '0))));
  assign read_ahead = taken && shot_b_r && (slot_now == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_enable_r <= 1'b0;
      store_write_r  <= 1'b0;
    end else begin
      store_enable_r <= write_ahead || read_ahead;
      store_write_r  <= write_ahead;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_ahead) begin
      store_addr_r <= take_row_r[1];
    end else if (read_ahead) begin
      store_addr_r <= row_now;
    end
  end

  // an unmarked sample lands in the next free slot, which a later sample overwrites
  always_comb begin
    for (int slot = 0; slot < ROW_SLOTS - 1; slot++) begin
      row_write[slot] = (slot_out == SLOT_W'(slot)) ? quant_sample : gather_r[slot];
    end
    row_write[ROW_SLOTS-1] = quant_sample;
  end

  always_ff @(posedge i_clk) begin
    if (quant_valid && !shot_b_r) begin
      gather_r <= row_write[ROW_SLOTS-2:0];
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
  logic                         expand_last_r;
  logic signed [EXPANDED_W-1:0] a_re_r;
  logic signed [EXPANDED_W-1:0] a_im_r;
  logic signed [EXPANDED_W-1:0] b_re_r;
  logic signed [EXPANDED_W-1:0] b_im_r;

  assign stored = row_read[slot_out];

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
      expand_last_r <= quant_last;
    end
  end

  // sum
  logic                    sum_valid_r;
  logic                    sum_last_r;
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;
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
      sum_re_r   <= SUM_W'(a_re_r) + SUM_W'(b_re_r);
      sum_im_r   <= SUM_W'(a_im_r) + SUM_W'(b_im_r);
      sum_last_r <= expand_last_r;
    end
  end

  assign o_valid = sum_valid_r && take_taken_r[TAKE_STAGES-1] && keep_r;
  assign o_lane = LANE_W'(take_fiber_r[TAKE_STAGES-1]);
  assign o_index = take_index_r[TAKE_STAGES-1];
  assign o_i = sum_re_r;
  assign o_q = sum_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_end_r <= 1'b0;
    end else begin
      shot_end_r <= sum_valid_r && sum_last_r;
    end
  end

  assign o_shot_end = shot_end_r;
  assign o_shot_end_num = i_ctx.shot;
  assign o_walk = shot_end_r && keep_r;
  assign o_marks = count_r;

  // busy from a shot start until its end is reported
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      if (shot_start) begin
        busy_r <= 1'b1;
      end else if (shot_end_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  // shot context, read only from the shot start on, so it needs no reset
  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      shot_b_r <= i_ctx.code_b;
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
  mth_pair_rules #(
      .VARIANT(VARIANT_S)
  ) u_rules (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_shot_start(shot_start),
      .i_ctx(i_ctx),
      .i_burst_seen(burst_seen_r),
      .i_burst(burst_r),
      .i_sensor_count(i_sensor_count),
      .i_overflow(overflow_r),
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
  logic                overlap_r;
  logic                conflict_r;
  logic                walked_r;
  logic                bitmap_range_r;
  logic [STORED_W-1:0] a_stored_r;
  logic [STORED_W-1:0] counts_sum;
  logic                bitmap_in_range;

  // words past the bins exist only below the largest size
  if (WORD_COUNT < (1 << WORD_INDEX_W)) begin : g_word_check
    assign bitmap_in_range = bin_now[BIN_INDEX_W-1:WORD_BIT_W] < WORD_INDEX_W'(WORD_COUNT);
  end else begin : g_all_words
    assign bitmap_in_range = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overlap_r <= 1'b0;
      conflict_r <= 1'b0;
      walked_r <= 1'b0;
      bitmap_range_r <= 1'b1;
    end else begin
      overlap_r <= shot_start && busy_r;
      conflict_r <= write_ahead && read_ahead;
      bitmap_range_r <= !fetch_now || bitmap_in_range;
      if (shot_start) begin
        walked_r <= 1'b0;
      end else if (o_walk) begin
        walked_r <= 1'b1;
      end
    end
  end

  // the B meets the same marks as its A
  always_ff @(posedge i_clk) begin
    if (shot_start && i_ctx.code_b) begin
      a_stored_r <= stored_r;
    end
  end

  always_comb begin
    counts_sum = '0;
    for (int fiber = 0; fiber < FIBERS; fiber++) begin
      counts_sum = counts_sum + STORED_W'(count_r[fiber]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_lane < LANE_W'(LANES)))
  else $error("mth_pair_s: lane beyond the sensing lanes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_valid |-> !(busy_r && shot_b_r))
  else $error("mth_pair_s: burst result during a B shot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overlap_r)
  else $error("mth_pair_s: shot started before the previous window ended");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !conflict_r)
  else $error("mth_pair_s: store read and write in one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bitmap_range_r)
  else $error("mth_pair_s: bitmap word beyond the bins");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walked_r && o_valid))
  else $error("mth_pair_s: sum after the walk");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk |-> (stored_r == a_stored_r))
  else $error("mth_pair_s: B marks differ from those of its A");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r == counts_sum)
  else $error("mth_pair_s: store sequence and mark counts disagree");
  for (genvar fiber = 0; fiber < FIBERS; fiber++) begin : g_count_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     count_r[fiber] <= MARK_W'(REFLECTOR_MAX))
    else $error("mth_pair_s: mark count above the reflector limit");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[fiber] <= MARK_W'(REFLECTORS))
    else $error("mth_pair_s: mark count beyond the bins");
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_i, o_q, o_lane, o_index}
  ))
  else $error("mth_pair_s: unknown output");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shot_end |=> !o_shot_end)
  else $error("mth_pair_s: shot end longer than one clock");

  // cover points
  logic cover_overflow_r;
  logic cover_empty_walk_r;
  logic cover_full_rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_overflow_r   <= 1'b0;
      cover_empty_walk_r <= 1'b0;
      cover_full_rate_r  <= 1'b0;
    end else begin
      cover_overflow_r   <= o_header_valid && o_header.flags[5];
      cover_empty_walk_r <= o_walk && (counts_sum == '0);
      cover_full_rate_r  <= &take_taken_r && o_valid;
    end
  end

  cover_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_overflow_r);
  cover_empty_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_empty_walk_r);
  cover_full_rate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_full_rate_r);
`endif

endmodule

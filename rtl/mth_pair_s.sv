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
    output logic       [          SHOT_W-1:0]                     o_header_shot,
    output logic                                                  o_shot_end,
    output logic       [          SHOT_W-1:0]                     o_shot_end_num,
    output logic       [        EV_COUNT-1:0]                     o_events
);

  localparam int LANES = sense_lanes(VARIANT_S);
  localparam int FIBERS = fiber_count(VARIANT_S);
  localparam int POS_W = clog2_min1(LANES);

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
  localparam int STORE_SAMPLES = FIBERS * REFLECTORS;
  localparam int ROWS = STORE_SAMPLES / ROW_SLOTS;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int STORED_W = SLOT_W + ROW_ADDR_W;

  // front end
  logic                          shot_start;
  logic                          window_now;
  logic        [      POS_W-1:0] pos_now;
  logic        [      BIN_W-1:0] window_bin;
  logic        [BIN_INDEX_W-1:0] bin_now;
  logic                          in_valid;
  logic signed [     CORR_W-1:0] in_re;
  logic signed [     CORR_W-1:0] in_im;
  logic                          in_first;
  logic                          in_last;
  logic        [      POS_W-1:0] in_pos;
  logic                          busy;
  logic                          shot_end;
  logic                          window_done;
  logic                          burst_seen;
  burst_t                        burst;
  logic signed [   PHASOR_W-1:0] phasor_re;
  logic signed [   PHASOR_W-1:0] phasor_im;
  logic                          shot_b_r;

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
      .o_bin_now(window_bin),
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

  // the take pipeline carries the fiber, and a window bin fits BIN_INDEX_W bits
  logic unused_window;
  assign unused_window = ^{in_first, in_pos, window_bin[BIN_W-1:BIN_INDEX_W]};
  assign bin_now = window_bin[BIN_INDEX_W-1:0];

  // bitmap lookup: a request at the first bin of every chunk of an enabled fiber
  logic                                  live_now;
  logic                                  fetch_now;
  logic [  LOOK_STAGES-1:0]              look_live_r;
  logic [  LOOK_STAGES-1:0]              look_fetch_r;
  logic [  LOOK_STAGES-1:0][CHUNK_W-1:0] look_chunk_r;
  logic [  LOOK_STAGES-1:0][  POS_W-1:0] look_fiber_r;
  logic [BITMAP_ADDR_W-1:0]              bitmap_addr_r;

  assign live_now  = window_now && i_ctx.cfg.fiber_enable[pos_now];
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
  logic             ahead_valid;
  logic             ahead_last;
  logic             quant_valid;
  logic [BFP_W-1:0] quant_sample;
  logic             quant_last;

  mth_pair_quant #(
      .TAG_W(1),
      .FULL_RATE(1'b1)
  ) u_quant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .i_re(in_re),
      .i_im(in_im),
      .i_phasor_re(phasor_re),
      .i_phasor_im(phasor_im),
      .i_tag(in_last),
      .o_ahead_valid(ahead_valid),
      .o_ahead_tag(ahead_last),
      .o_valid(quant_valid),
      .o_sample(quant_sample),
      .o_tag(quant_last)
  );

  // A store: an A shot writes a row with its fourth sample or at the window end,
  // a B shot reads a row in time for its first sample
  logic                  ahead_taken;
  logic [    SLOT_W-1:0] ahead_slot;
  logic [    SLOT_W-1:0] slot_out;
  logic                  write_ahead;
  logic                  read_ahead;
  logic [ROW_ADDR_W-1:0] addr_ahead;
  logic [     BFP_W-1:0] stored;

  assign ahead_taken = take_taken_r[1];
  assign ahead_slot = take_slot_r[1];
  assign slot_out = take_slot_r[2];

  // an unmarked last sample still closes a partly gathered row
  assign write_ahead = ahead_valid && !shot_b_r
                    && ((ahead_taken && (ahead_slot == SLOT_W'(ROW_SLOTS - 1)))
                     || (ahead_last && (ahead_taken || (ahead_slot != '0))));
  assign read_ahead = taken && shot_b_r && (slot_now == '0);
  assign addr_ahead = write_ahead ? take_row_r[1] : row_now;

  // an unmarked sample lands in the next free slot, which a later sample overwrites
  mth_pair_store #(
      .ROWS(ROWS),
      .ROW_SLOTS(ROW_SLOTS)
  ) u_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_write(write_ahead),
      .i_read(read_ahead),
      .i_addr(addr_ahead),
      .i_gather(quant_valid && !shot_b_r),
      .i_slot(slot_out),
      .i_sample(quant_sample),
      .o_stored(stored)
  );

  // sum
  logic sum_valid;
  logic sum_last;
  logic keep_r;

  mth_pair_sum #(
      .TAG_W(1)
  ) u_sum (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(quant_valid),
      .i_a(stored),
      .i_b(quant_sample),
      .i_tag(quant_last),
      .o_valid(sum_valid),
      .o_re(o_i),
      .o_im(o_q),
      .o_tag(sum_last)
  );

  assign o_valid = sum_valid && take_taken_r[TAKE_STAGES-1] && keep_r;
  assign o_lane = LANE_W'(take_fiber_r[TAKE_STAGES-1]);
  assign o_index = take_index_r[TAKE_STAGES-1];

  assign window_done = sum_valid && sum_last;
  assign o_shot_end = shot_end;
  assign o_shot_end_num = i_ctx.shot;
  assign o_walk = shot_end && keep_r;
  assign o_marks = count_r;

  // shot context, read only from the shot start on, so it needs no reset
  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      shot_b_r <= i_ctx.code_b;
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
      .i_burst_seen(burst_seen),
      .i_burst(burst),
      .i_sensor_count(i_sensor_count),
      .i_overflow(overflow_r),
      .o_keep(keep_r),
      .o_header_valid(o_header_valid),
      .o_header(o_header),
      .o_header_shot(o_header_shot),
      .o_events(o_events)
  );

  // frame context of the B record
  assign o_ctx = frame_context(i_ctx, FIBER_MAX'((1 << FIBERS) - 1));

`ifndef SYNTHESIS
  // the simulator samples a combinational antecedent after the clock edge, so
  // checks that mix inputs and registers are registered first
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
      walked_r <= 1'b0;
      bitmap_range_r <= 1'b1;
    end else begin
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_valid |-> !(busy && shot_b_r))
  else $error("mth_pair_s: burst result during a B shot");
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

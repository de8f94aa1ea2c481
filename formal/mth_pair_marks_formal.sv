module mth_pair_marks_formal
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 4,
    parameter int BIN_OFFSET_MAX = 1,
    // any window and any bitmap word, for the mark limit alone
    parameter bit LIMIT = 1'b0
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_valid,
    input logic                                              i_first,
    input logic   [          LANE_W-1:0]                     i_lane,
    input logic   [          CORR_W-1:0]                     i_a_i,
    input logic   [          CORR_W-1:0]                     i_a_q,
    input logic   [          CORR_W-1:0]                     i_b_i,
    input logic   [          CORR_W-1:0]                     i_b_q,
    input shot_t                                             i_ctx,
    input logic                                              i_burst_valid,
    input burst_t                                            i_burst,
    input logic   [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    input logic   [       FIBER_MAX-1:0][      MAX_BINS-1:0] i_bitmap_next,
    input logic   [BITMAP_WORD_BINS-1:0]                     i_bitmap_junk
);

  // sums and header stay unread, so the datapath drops out of the proof
  // the rules' keep decision, which a pair that does not end its output
  // period takes without a header
  logic i_keep;
  logic                                          o_bitmap_read;
  logic       [   BITMAP_ADDR_W-1:0]             o_bitmap_addr;
  logic       [BITMAP_WORD_BINS-1:0]             i_bitmap_data;
  logic                                          o_valid;
  logic                                          o_first;
  logic                                          o_last;
  logic       [          LANE_W-1:0]             o_lane;
  logic       [           SUM_W-1:0]             o_i;
  logic       [           SUM_W-1:0]             o_q;
  frame_ctx_t                                    o_ctx;
  logic       [     REFLECTOR_W-1:0]             o_index;
  logic                                          o_walk;
  logic       [       FIBER_MAX-1:0][MARK_W-1:0] o_marks;
  logic                                          o_header_valid;
  header_t                                       o_header;
  logic                                          o_shot_end;
  logic       [          SHOT_W-1:0]             o_shot_end_num;
  logic       [        EV_COUNT-1:0]             o_events;

  mth_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  if (LIMIT) begin : g_any
    assign i_bitmap_data = i_bitmap_junk;

    logic unused_bitmap;
    assign unused_bitmap = ^i_bitmap_next;
  end else begin : g_model
    // small windows, and one configuration per epoch
    logic shot_start;
    logic seen_r;
    cfg_t cfg_r;

    assign shot_start = u_props.shot_start;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seen_r <= 1'b0;
      end else if (shot_start) begin
        seen_r <= 1'b1;
      end
    end

    logic same_epoch_r;

    always_ff @(posedge i_clk) begin
      if (shot_start) begin
        cfg_r <= i_ctx.cfg;
        same_epoch_r <= seen_r && (i_ctx.cfg.epoch == cfg_r.epoch);
      end
    end

    assume property (@(posedge i_clk) !shot_start || ((i_ctx.cfg.bin_count != '0)
                     && (32'(i_ctx.cfg.bin_count) <= MAX_BINS)
                     && (32'(i_ctx.cfg.bin_offset) <= BIN_OFFSET_MAX)));
    assume property (@(posedge i_clk) !shot_start || !seen_r || (i_ctx.cfg.epoch != cfg_r.epoch)
                     || (i_ctx.cfg == cfg_r));

    // bitmap of mth_regs: new content only with a new epoch, a word three clocks after its request
    logic [FIBER_MAX-1:0][MAX_BINS-1:0] bitmap_r;
    logic [FIBER_MAX-1:0][MAX_BINS-1:0] bitmap_now;
    logic                               bitmap_load;

    assign bitmap_load = shot_start && (!seen_r || (i_ctx.cfg.epoch != cfg_r.epoch));

    always_ff @(posedge i_clk) begin
      if (bitmap_load) begin
        bitmap_r <= i_bitmap_next;
      end
    end

    // the properties track the requests
    always_comb begin
      i_bitmap_data = i_bitmap_junk;
      if (u_props.answer) begin
        i_bitmap_data[MAX_BINS-1:0] = bitmap_r[u_props.answer_fiber];
      end
    end

    // window samples in flight, stage j holding the sample of j + 1 clocks ago
    localparam int STAGES = 14;
    localparam int LOOK_STAGES = 4;
    localparam int PICK_STAGES = 4;
    localparam int TAKE_STAGES = 5;
    localparam int BIN_INDEX_W = 8;
    localparam int CHUNK_PENDING = 7;

    logic                                    window_now;
    logic                                    last_now;
    logic [BIN_INDEX_W-1:0]                  bin_now;
    logic                                    live_now;
    logic                                    mark_now;
    logic [     STAGES-1:0]                  flight_valid_r;
    logic [     STAGES-1:0]                  flight_last_r;
    logic [     STAGES-1:0]                  flight_live_r;
    logic [     STAGES-1:0]                  flight_mark_r;
    logic [     STAGES-1:0][    FIBER_W-1:0] flight_fiber_r;
    logic [     STAGES-1:0][BIN_INDEX_W-1:0] flight_bin_r;

    assign window_now = i_valid && (shot_start ? (i_ctx.cfg.bin_offset == '0)
        : (u_props.started_r && (u_props.lag_now >= 17'(i_ctx.cfg.bin_offset))
           && (u_props.lag_now <= u_props.lag_last)));
    assign last_now = window_now && !shot_start && (u_props.lane_r == 3'd7)
                   && (u_props.lag_now == u_props.lag_last);
    assign bin_now = BIN_INDEX_W'(u_props.lag_now - 17'(i_ctx.cfg.bin_offset));
    assign live_now = window_now && i_ctx.cfg.fiber_enable[i_lane[FIBER_W-1:0]];
    assign bitmap_now = bitmap_load ? i_bitmap_next : bitmap_r;
    assign mark_now = live_now && bitmap_now[i_lane[FIBER_W-1:0]][bin_now[$clog2(MAX_BINS)-1:0]];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flight_valid_r <= '0;
        flight_last_r  <= '0;
        flight_live_r  <= '0;
        flight_mark_r  <= '0;
      end else begin
        flight_valid_r <= {flight_valid_r[STAGES-2:0], window_now};
        flight_last_r  <= {flight_last_r[STAGES-2:0], last_now};
        flight_live_r  <= {flight_live_r[STAGES-2:0], live_now};
        flight_mark_r  <= {flight_mark_r[STAGES-2:0], mark_now};
      end
    end

    // every sample, in window or not, so that the lanes of the stages can be counted
    logic [STAGES-1:0] flight_any_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flight_any_r <= '0;
      end else begin
        flight_any_r <= {flight_any_r[STAGES-2:0], i_valid};
      end
    end

    always_ff @(posedge i_clk) begin
      flight_fiber_r <= {flight_fiber_r[STAGES-2:0], i_lane[FIBER_W-1:0]};
      flight_bin_r   <= {flight_bin_r[STAGES-2:0], bin_now};
    end

    // the unit's own stages against them
    logic [STAGES-2:0] unit_valid;
    logic [STAGES-2:0] unit_last;

    assign unit_valid = {
      u_pair.g_s.u_pair_s.u_sum.sum_valid_r,
      u_pair.g_s.u_pair_s.u_sum.expand_valid_r,
      u_pair.g_s.u_pair_s.u_quant.out_valid_r,
      u_pair.g_s.u_pair_s.u_quant.scale_valid_r,
      u_pair.g_s.u_pair_s.u_quant.exp_valid_r,
      u_pair.g_s.u_pair_s.u_quant.abs_valid_r,
      u_pair.g_s.u_pair_s.u_quant.rotated_valid_r,
      u_pair.g_s.u_pair_s.u_quant.g_full.product_valid_r,
      u_pair.g_s.u_pair_s.u_quant.g_full.factor_valid_r,
      u_pair.g_s.u_pair_s.u_quant.u_norm.valid_out_r,
      u_pair.g_s.u_pair_s.u_quant.u_norm.valid_shift_r,
      u_pair.g_s.u_pair_s.u_quant.u_norm.valid_abs_r,
      u_pair.g_s.u_pair_s.u_window.in_valid_r
    };
    assign unit_last = {
      u_pair.g_s.u_pair_s.u_sum.sum_tag_r,
      u_pair.g_s.u_pair_s.u_sum.expand_tag_r,
      u_pair.g_s.u_pair_s.u_quant.out_tag_r[0],
      u_pair.g_s.u_pair_s.u_quant.scale_tag_r[0],
      u_pair.g_s.u_pair_s.u_quant.exp_tag_r[0],
      u_pair.g_s.u_pair_s.u_quant.abs_tag_r[0],
      u_pair.g_s.u_pair_s.u_quant.rotated_tag_r[0],
      u_pair.g_s.u_pair_s.u_quant.g_full.product_tag_r[0],
      u_pair.g_s.u_pair_s.u_quant.g_full.factor_tag_r[0],
      u_pair.g_s.u_pair_s.u_quant.u_norm.tag_out_r[0],
      u_pair.g_s.u_pair_s.u_quant.u_norm.tag_shift_r[0],
      u_pair.g_s.u_pair_s.u_quant.u_norm.tag_abs_r[0],
      u_pair.g_s.u_pair_s.u_window.in_last_r
    };

    logic stages_right;

    always_comb begin
      stages_right = (unit_valid == flight_valid_r[STAGES-2:0])
                  && (u_pair.g_s.u_pair_s.u_window.shot_end_r == flight_last_r[STAGES-1])
                  && (u_props.end_due_r == flight_last_r);
      for (int stage = 0; stage < STAGES - 1; stage++) begin
        if (flight_valid_r[stage] && (unit_last[stage] != flight_last_r[stage])) begin
          stages_right = 1'b0;
        end
      end
      for (int stage = 0; stage < LOOK_STAGES; stage++) begin
        if ((u_pair.g_s.u_pair_s.look_live_r[stage] != flight_live_r[stage])
            || (flight_live_r[stage] && (u_pair.g_s.u_pair_s.look_fiber_r[stage]
                                         != flight_fiber_r[stage]))
            || (u_pair.g_s.u_pair_s.look_fetch_r[stage]
                != (flight_live_r[stage] && (flight_bin_r[stage][2:0] == '0)))) begin
          stages_right = 1'b0;
        end
      end
      for (int stage = 0; stage < PICK_STAGES; stage++) begin
        if ((u_pair.g_s.u_pair_s.pick_marked_r[stage] != flight_mark_r[LOOK_STAGES+stage])
            || (flight_mark_r[LOOK_STAGES+stage] && (u_pair.g_s.u_pair_s.pick_fiber_r[stage]
                                                      != flight_fiber_r[LOOK_STAGES+stage]))) begin
          stages_right = 1'b0;
        end
      end
      for (int stage = 0; stage < TAKE_STAGES; stage++) begin
        if ((u_pair.g_s.u_pair_s.take_taken_r[stage]
             != flight_mark_r[LOOK_STAGES+PICK_STAGES+stage])
            || (flight_mark_r[LOOK_STAGES+PICK_STAGES+stage]
                && ((u_pair.g_s.u_pair_s.take_fiber_r[stage]
                     != flight_fiber_r[LOOK_STAGES+PICK_STAGES+stage])
                    || (MARK_W'(u_pair.g_s.u_pair_s.take_index_r[stage]) + 1'b1
                        != u_pair.g_s.u_pair_s.count_r[flight_fiber_r[LOOK_STAGES+PICK_STAGES+stage]])))) begin
          stages_right = 1'b0;
        end
      end
    end

    // bins of each fiber: entered, looked up and decided in this shot
    logic [FIBER_MAX-1:0][BIN_INDEX_W-1:0] entered_r;
    logic [FIBER_MAX-1:0][BIN_INDEX_W-1:0] looked_r;
    logic [FIBER_MAX-1:0][BIN_INDEX_W-1:0] decided_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || shot_start) begin
        entered_r <= '0;
        looked_r  <= '0;
        decided_r <= '0;
        if (i_rst_n && live_now) begin
          entered_r[i_lane[FIBER_W-1:0]] <= BIN_INDEX_W'(1);
        end
      end else begin
        if (live_now) begin
          entered_r[i_lane[FIBER_W-1:0]] <= entered_r[i_lane[FIBER_W-1:0]] + 1'b1;
        end
        if (flight_live_r[LOOK_STAGES-1]) begin
          looked_r[flight_fiber_r[LOOK_STAGES-1]] <= looked_r[flight_fiber_r[LOOK_STAGES-1]] + 1'b1;
        end
        if (flight_live_r[LOOK_STAGES+PICK_STAGES-1]) begin
          decided_r[flight_fiber_r[LOOK_STAGES+PICK_STAGES-1]] <=
              decided_r[flight_fiber_r[LOOK_STAGES+PICK_STAGES-1]] + 1'b1;
        end
      end
    end

    // marks of fiber f among its first n bins
    function automatic logic [MARK_W-1:0] prefix_marks(logic [FIBER_W-1:0] fiber,
                                                       logic [BIN_INDEX_W-1:0] bin_limit);
      logic [MARK_W-1:0] marks;
      marks = '0;
      for (int bin = 0; bin < MAX_BINS; bin++) begin
        if ((BIN_INDEX_W'(bin) < bin_limit) && bitmap_r[fiber][bin]) begin
          marks = marks + 1'b1;
        end
      end
      return marks;
    endfunction

    logic [  FIBER_MAX-1:0] fibers_right;
    logic [BIN_INDEX_W-1:0] window_bins;
    logic [BIN_INDEX_W-1:0] window_passed;
    logic [           17:0] window_arrived;
    logic [BIN_INDEX_W-1:0] ahead_look;
    logic [BIN_INDEX_W-1:0] ahead_pick;
    logic [     MARK_W-1:0] ahead_take;
    logic [     MARK_W-1:0] full_marks;
    logic                   pending_right;
    logic                   shadow_right;

    assign window_bins = BIN_INDEX_W'(u_props.ctx_r.cfg.bin_count);

    always_comb begin
      for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
        // window bins whose sample has arrived, from the stream position
        window_arrived = '0;
        if (u_props.started_r) begin
          window_arrived = 18'(u_props.lag_r) + 18'(FIBER_W'(fiber) < u_props.lane_r);
        end
        if (window_arrived <= 18'(u_props.ctx_r.cfg.bin_offset)) begin
          window_passed = '0;
        end else if (window_arrived - 18'(u_props.ctx_r.cfg.bin_offset) >= 18'(window_bins)) begin
          window_passed = window_bins;
        end else begin
          window_passed = BIN_INDEX_W'(window_arrived - 18'(u_props.ctx_r.cfg.bin_offset));
        end
        if (!u_props.ctx_r.cfg.fiber_enable[fiber]) begin
          window_passed = '0;
        end

        // samples of the fiber still ahead of each step
        ahead_look = '0;
        ahead_pick = '0;
        ahead_take = '0;
        for (int stage = 0; stage < LOOK_STAGES + PICK_STAGES; stage++) begin
          if (flight_live_r[stage] && (flight_fiber_r[stage] == FIBER_W'(fiber))) begin
            ahead_pick = ahead_pick + 1'b1;
            if (stage < LOOK_STAGES) begin
              ahead_look = ahead_look + 1'b1;
            end
          end
        end
        for (int stage = LOOK_STAGES + PICK_STAGES; stage < STAGES - 1; stage++) begin
          if (flight_mark_r[stage] && (flight_fiber_r[stage] == FIBER_W'(fiber))) begin
            ahead_take = ahead_take + 1'b1;
          end
        end

        pending_right = 1'b1;
        for (int bit_index = 0; bit_index < CHUNK_PENDING; bit_index++) begin
          if ((looked_r[fiber] != '0) && (looked_r[fiber] + BIN_INDEX_W'(bit_index) < window_bins)
              && (u_pair.g_s.u_pair_s.pending_r[fiber][bit_index]
                  != bitmap_r[fiber][looked_r[fiber]+BIN_INDEX_W'(bit_index)])) begin
            pending_right = 1'b0;
          end
        end

        full_marks = u_props.ctx_r.cfg.fiber_enable[fiber] ?
            prefix_marks(FIBER_W'(fiber), window_bins) : '0;

        shadow_right = ahead_pick <= BIN_INDEX_W'(1);
        for (int stage = 0; stage < LOOK_STAGES + PICK_STAGES; stage++) begin
          if (flight_live_r[stage] && (flight_fiber_r[stage] == FIBER_W'(fiber))
              && ((flight_bin_r[stage] != decided_r[fiber]) || (flight_bin_r[stage] >= window_bins)
                  || (flight_mark_r[stage]
                      != bitmap_r[fiber][flight_bin_r[stage][$clog2(
                  MAX_BINS
              )-1:0]]))) begin
            shadow_right = 1'b0;
          end
        end

        fibers_right[fiber] = shadow_right && (entered_r[fiber] == window_passed)
            && (decided_r[fiber] <= entered_r[fiber])
            && (entered_r[fiber] == decided_r[fiber] + ahead_pick)
            && (looked_r[fiber] == decided_r[fiber] + ahead_pick - ahead_look)
            && (u_pair.g_s.u_pair_s.count_r[fiber] == prefix_marks(
            FIBER_W'(fiber), decided_r[fiber])) && (!u_props.busy_r || pending_right) &&
            (!(u_props.busy_r && u_props.shot_b_r && u_pair.g_s.u_pair_s.keep_r) ||
             (u_props.sums_r[fiber] + ahead_take == u_pair.g_s.u_pair_s.count_r[fiber])) &&
            (!(u_props.busy_r && u_props.shot_b_r && u_props.after_a_r && same_epoch_r) ||
             (u_props.a_marks_r[fiber] == full_marks));
      end
    end

    // samples that came after the window's last one
    logic [4:0] after_last;

    always_comb begin
      after_last = '0;
      for (int stage = STAGES - 1; stage >= 0; stage--) begin
        if (flight_any_r[stage] && ((flight_last_r >> (stage + 1)) != '0)) begin
          after_last = after_last + 1'b1;
        end
      end
    end

    // the walk's mark counts are the marked window bins of each enabled fiber
    logic counted_right;

    always_comb begin
      counted_right = 1'b1;
      for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
        if (o_marks[fiber] != (u_props.ctx_r.cfg.fiber_enable[fiber] ? prefix_marks(
                FIBER_W'(fiber), window_bins
            ) : '0)) begin
          counted_right = 1'b0;
        end
      end
    end

    marks_counted :
    assert property (@(posedge i_clk) !i_rst_n || !o_walk || counted_right);

    // the shot, the pairing rules and the configuration of the pair
    lemma_shot :
    assert property (@(posedge i_clk) !i_rst_n
                     || ((u_pair.g_s.u_pair_s.u_window.started_r == u_props.started_r)
                         && (u_pair.g_s.u_pair_s.u_window.busy_r == u_props.busy_r)
                         && (!u_props.started_r
                             || (u_pair.g_s.u_pair_s.shot_b_r == u_props.shot_b_r))
                         && (u_props.started_r == seen_r)
                         && (u_props.started_r || !u_props.busy_r)));
    lemma_record :
    assert property (@(posedge i_clk) !i_rst_n || !seen_r || (cfg_r == u_props.ctx_r.cfg));
    lemma_lag :
    assert property (@(posedge i_clk) !i_rst_n || !u_props.started_r || shot_start
                     || ((u_pair.g_s.u_pair_s.u_window.lag_r == u_props.lag_r)
                         && (u_pair.g_s.u_pair_s.u_window.lag_last_r == u_props.lag_last)
                         && (!u_props.busy_r || (17'(u_props.lag_r) <= u_props.lag_last)
                             || ((flight_last_r != '0) && (20'(u_props.lag_r) * 20'd8
                                 + 20'(u_props.lane_r) == (20'(u_props.lag_last) + 20'd1) * 20'd8
                                 + 20'(after_last))))));
    lemma_drained :
    assert property (@(posedge i_clk) !i_rst_n || u_props.busy_r || ((flight_valid_r == '0)
                     && (flight_last_r == '0)
                     && (!u_props.started_r || shot_start || (17'(u_props.lag_r) > u_props.lag_last))));
    logic last_right;

    always_comb begin
      last_right = ((flight_last_r & (flight_last_r - 1'b1)) == '0)
          && ((flight_live_r & ~flight_valid_r) == '0) && ((flight_mark_r & ~flight_live_r) == '0)
          && ((flight_last_r == '0) || (u_props.started_r && (17'(u_props.lag_r)
              >= 17'(u_props.ctx_r.cfg.bin_offset) + 17'(u_props.ctx_r.cfg.bin_count))));
      for (int stage = 0; stage < STAGES; stage++) begin
        if (flight_last_r[stage] && !flight_valid_r[stage]) begin
          last_right = 1'b0;
        end
        if (flight_last_r[stage] && ((flight_valid_r & ((STAGES'(1) << stage) - 1'b1)) != '0)) begin
          last_right = 1'b0;
        end
      end
    end

    lemma_last :
    assert property (@(posedge i_clk) !i_rst_n || last_right);
    lemma_config :
    assert property (@(posedge i_clk) !i_rst_n || !seen_r || ((cfg_r.bin_count != '0)
                     && (cfg_r.bin_count <= BIN_W'(MAX_BINS))
                     && (cfg_r.bin_offset <= BIN_W'(BIN_OFFSET_MAX))));
    lemma_keep :
    assert property (@(posedge i_clk) !i_rst_n
                     || ((u_pair.g_s.u_pair_s.u_rules.held_r
                          == (u_props.started_r && !u_props.shot_b_r))
                         && (!u_pair.g_s.u_pair_s.u_rules.held_r
                             || (u_pair.g_s.u_pair_s.u_rules.held_epoch_r == cfg_r.epoch))
                         && (!u_props.busy_r || (u_pair.g_s.u_pair_s.keep_r
                             == (u_props.shot_b_r && (u_props.kept_r || i_keep))))
                         && (!(u_props.busy_r && u_pair.g_s.u_pair_s.keep_r)
                             || (u_props.after_a_r && same_epoch_r))
                         && !(u_props.busy_r && u_props.walked_r)
                         && (!u_props.kept_r || u_props.shot_b_r)
                         && (!u_props.busy_r || (u_props.shot_b_r && u_pair.g_s.u_pair_s.keep_r)
                             || (u_props.sums_r == '0))));

    logic               lanes_right;
    logic [FIBER_W-1:0] lane_back;

    always_comb begin
      lanes_right = ((flight_valid_r & ~flight_any_r) == '0);
      lane_back   = u_props.lane_r;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (flight_any_r[stage]) begin
          lane_back = lane_back - 1'b1;
          if (flight_fiber_r[stage] != lane_back) begin
            lanes_right = 1'b0;
          end
        end
      end
    end

    lemma_lanes :
    assert property (@(posedge i_clk) !i_rst_n || lanes_right);

    // bitmap requests and their answers
    logic asked_right;

    always_comb begin
      asked_right = !u_pair.g_s.u_pair_s.look_fetch_r[0]
                  || (o_bitmap_addr == {u_pair.g_s.u_pair_s.look_fiber_r[0], 7'd0});
      for (int stage = 0; stage < TABLE_READ_LATENCY; stage++) begin
        if ((u_props.asked_r[stage] != u_pair.g_s.u_pair_s.look_fetch_r[stage+1])
            || (u_props.asked_r[stage] && (u_props.asked_addr_r[stage]
                                           != {u_pair.g_s.u_pair_s.look_fiber_r[stage+1], 7'd0}))) begin
          asked_right = 1'b0;
        end
      end
      for (int stage = 0; stage < LOOK_STAGES; stage++) begin
        if (u_pair.g_s.u_pair_s.look_fetch_r[stage] && (u_pair.g_s.u_pair_s.look_chunk_r[stage] != '0)) begin
          asked_right = 1'b0;
        end
      end
    end

    lemma_asked :
    assert property (@(posedge i_clk) !i_rst_n || asked_right);
    lemma_stages :
    assert property (@(posedge i_clk) !i_rst_n || stages_right);
    lemma_fibers :
    assert property (@(posedge i_clk) !i_rst_n || (fibers_right == '1));

    // chunks and marks that the properties took from the bitmap port
    logic                   port_right;
    logic [BIN_INDEX_W-1:0] chunks_looked;
    logic [BIN_INDEX_W-1:0] bins_looked;

    always_comb begin
      port_right = 1'b1;
      for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
        chunks_looked = (looked_r[fiber] + BIN_INDEX_W'(7)) >> 3;
        bins_looked   = (chunks_looked << 3 < window_bins) ? chunks_looked << 3 : window_bins;
        if ((32'(u_props.chunks_r[fiber]) != 32'(chunks_looked))
            || (32'(u_props.seen_r[fiber]) != 32'(prefix_marks(
                FIBER_W'(fiber), bins_looked
            )))) begin
          port_right = 1'b0;
        end
      end
    end

    lemma_port :
    assert property (@(posedge i_clk) !i_rst_n || port_right);
  end

  mth_pair #(
      .VARIANT (VARIANT_S),
      .MAX_BINS(MAX_BINS)
  ) u_pair (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_lane(i_lane),
      .i_a_i(i_a_i),
      .i_a_q(i_a_q),
      .i_b_i(i_b_i),
      .i_b_q(i_b_q),
      .i_ctx(i_ctx),
      .i_burst_valid(i_burst_valid),
      .i_burst(i_burst),
      .i_sensor_count(i_sensor_count),
      .o_bitmap_read(o_bitmap_read),
      .o_bitmap_addr(o_bitmap_addr),
      .i_bitmap_data(i_bitmap_data),
      .o_valid(o_valid),
      .o_first(o_first),
      .o_last(o_last),
      .o_lane(o_lane),
      .o_i(o_i),
      .o_q(o_q),
      .o_ctx(o_ctx),
      .o_index(o_index),
      .o_walk(o_walk),
      .o_marks(o_marks),
      .o_header_valid(o_header_valid),
      .o_header(o_header),
      .o_shot_end(o_shot_end),
      .o_shot_end_num(o_shot_end_num),
      .o_events(o_events)
  );

  assign i_keep = u_pair.g_s.u_pair_s.keep_r;

  mth_pair_marks_props #(.MAX_BINS(MAX_BINS)) u_props (.*);

endmodule

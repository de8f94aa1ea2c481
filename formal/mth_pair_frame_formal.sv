module mth_pair_frame_formal
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 8,
    parameter int BIN_OFFSET_MAX = 2
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_valid,
    input logic                i_first,
    input logic   [LANE_W-1:0] i_lane,
    input logic   [CORR_W-1:0] i_a_i,
    input logic   [CORR_W-1:0] i_a_q,
    input logic   [CORR_W-1:0] i_b_i,
    input logic   [CORR_W-1:0] i_b_q,
    input shot_t               i_ctx,
    input logic                i_burst_valid,
    input burst_t              i_burst
);

  // the rules' keep decision, which a pair that does not end its output
  // period takes without a header
  logic i_keep;
  logic                      o_valid;
  logic                      o_first;
  logic                      o_last;
  logic       [  LANE_W-1:0] o_lane;
  logic       [   SUM_W-1:0] o_i;
  logic       [   SUM_W-1:0] o_q;
  frame_ctx_t                o_ctx;
  logic                      o_header_valid;
  header_t                   o_header;
  logic                      o_shot_end;
  logic       [  SHOT_W-1:0] o_shot_end_num;
  logic       [EV_COUNT-1:0] o_events;

  mth_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // windows of the proof's size
  function automatic logic window_small(cfg_t cfg);
    return (cfg.bin_count != '0) && (32'(cfg.bin_count) <= MAX_BINS)
        && (32'(cfg.bin_offset) <= BIN_OFFSET_MAX);
  endfunction

  assume property (@(posedge i_clk) !u_props.shot_start || window_small(i_ctx.cfg));

  // unit invariants, proved with the frame properties to make them inductive
  lemma_busy :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((u_props.started_r == u_pair.g_d.u_pair_d.u_window.started_r)
                       && (u_props.lag_r == u_pair.g_d.u_pair_d.u_window.lag_r)
                       && (u_props.busy_r == u_pair.g_d.u_pair_d.u_window.busy_r)
                       && (u_props.shot_b_r == u_pair.g_d.u_pair_d.shot_b_r)
                       && (!u_props.busy_r || u_pair.g_d.u_pair_d.u_window.started_r)));
  lemma_config :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.started_r || window_small(
      u_props.ctx_r.cfg
  ));
  lemma_keep :
  assert property (@(posedge i_clk) !i_rst_n
                   || (u_pair.g_d.u_pair_d.u_rules.keep_r == (u_props.kept_r || i_keep)));

  lemma_window :
  assert property (@(posedge i_clk) !i_rst_n
                   || !u_pair.g_d.u_pair_d.u_window.started_r || u_pair.g_d.u_pair_d.shot_start
                   || ((32'(u_pair.g_d.u_pair_d.u_window.lag_last_r)
                        == 32'(i_ctx.cfg.bin_offset) + 32'(i_ctx.cfg.bin_count) - 1)
                       && (u_props.busy_r
                           || (u_pair.g_d.u_pair_d.u_window.lag_r > u_pair.g_d.u_pair_d.u_window.lag_last_r))));

  // position of the next sample against the window
  logic [23:0] next_position;
  logic [23:0] first_position;
  logic [23:0] last_position;

  assign next_position  = (24'(u_pair.g_d.u_pair_d.u_window.lag_r) << 2) + 24'(u_props.lane_r);
  assign first_position = 24'(i_ctx.cfg.bin_offset) << 2;
  assign last_position  = (24'(u_pair.g_d.u_pair_d.u_window.lag_last_r) << 2) + 24'd3;

  lemma_first_passed :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.busy_r || !u_props.first_seen_r
                   || (next_position > first_position));
  lemma_last_passed :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.busy_r || !u_props.last_seen_r
                   || (next_position > last_position));
  // no window sample in flight once the shot has ended or shown its last bin
  logic pipe_busy;

  assign pipe_busy = u_pair.g_d.u_pair_d.u_window.in_valid_r || u_pair.g_d.u_pair_d.u_quant.u_norm.valid_abs_r
                   || u_pair.g_d.u_pair_d.u_quant.u_norm.valid_shift_r
                   || u_pair.g_d.u_pair_d.u_quant.u_norm.valid_out_r
                   || u_pair.g_d.u_pair_d.u_quant.g_shared.second_r || u_pair.g_d.u_pair_d.u_quant.g_shared.imag_valid_r
                   || u_pair.g_d.u_pair_d.u_quant.rotated_valid_r
                   || u_pair.g_d.u_pair_d.u_quant.abs_valid_r || u_pair.g_d.u_pair_d.u_quant.exp_valid_r
                   || u_pair.g_d.u_pair_d.u_quant.scale_valid_r
                   || u_pair.g_d.u_pair_d.u_quant.out_valid_r || u_pair.g_d.u_pair_d.u_sum.expand_valid_r
                   || u_pair.g_d.u_pair_d.u_sum.sum_valid_r;

  lemma_pipe :
  assert property (@(posedge i_clk) !i_rst_n || (u_props.busy_r && !u_props.last_seen_r)
                   || !pipe_busy);

  // window samples in flight, stage 0 at the input and stage 12 at the output
  localparam int STAGES = 13;
  localparam int TAG_W = 4;

  logic [STAGES-1:0]            stage_valid;
  logic [STAGES-1:0][TAG_W-1:0] stage_tag;
  logic [STAGES-1:0]            stage_first;
  logic [STAGES-1:0]            stage_last;
  logic [STAGES-1:0]            first_at_or_before;

  assign stage_valid = {
    u_pair.g_d.u_pair_d.u_sum.sum_valid_r,
    u_pair.g_d.u_pair_d.u_sum.expand_valid_r,
    u_pair.g_d.u_pair_d.u_quant.out_valid_r,
    u_pair.g_d.u_pair_d.u_quant.scale_valid_r,
    u_pair.g_d.u_pair_d.u_quant.exp_valid_r,
    u_pair.g_d.u_pair_d.u_quant.abs_valid_r,
    u_pair.g_d.u_pair_d.u_quant.rotated_valid_r,
    u_pair.g_d.u_pair_d.u_quant.g_shared.imag_valid_r,
    u_pair.g_d.u_pair_d.u_quant.g_shared.second_r,
    u_pair.g_d.u_pair_d.u_quant.u_norm.valid_out_r,
    u_pair.g_d.u_pair_d.u_quant.u_norm.valid_shift_r,
    u_pair.g_d.u_pair_d.u_quant.u_norm.valid_abs_r,
    u_pair.g_d.u_pair_d.u_window.in_valid_r
  };
  assign stage_tag = {
    u_pair.g_d.u_pair_d.u_sum.sum_tag_r,
    u_pair.g_d.u_pair_d.u_sum.expand_tag_r,
    u_pair.g_d.u_pair_d.u_quant.out_tag_r,
    u_pair.g_d.u_pair_d.u_quant.scale_tag_r,
    u_pair.g_d.u_pair_d.u_quant.exp_tag_r,
    TAG_W'(u_pair.g_d.u_pair_d.u_quant.abs_tag_r),
    TAG_W'(u_pair.g_d.u_pair_d.u_quant.rotated_tag_r),
    TAG_W'(u_pair.g_d.u_pair_d.u_quant.g_shared.product_tag_r),
    TAG_W'(u_pair.g_d.u_pair_d.u_quant.g_shared.product_tag_r),
    u_pair.g_d.u_pair_d.u_quant.u_norm.tag_out_r,
    u_pair.g_d.u_pair_d.u_quant.u_norm.tag_shift_r,
    u_pair.g_d.u_pair_d.u_quant.u_norm.tag_abs_r,
    {u_pair.g_d.u_pair_d.u_window.in_first_r, u_pair.g_d.u_pair_d.u_window.in_last_r, u_pair.g_d.u_pair_d.u_window.in_pos_r}
  };

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_first[stage] = stage_valid[stage] && stage_tag[stage][TAG_W-1];
      stage_last[stage] = stage_valid[stage] && stage_tag[stage][TAG_W-2];
      seen = seen || stage_first[stage];
      first_at_or_before[stage] = seen;
    end
  end

  lemma_tag_first :
  assert property (@(posedge i_clk) !i_rst_n || (((stage_first & (stage_first - 1'b1)) == '0)
                   && ((stage_first == '0)
                       || (!u_props.first_seen_r && u_props.busy_r && (next_position > first_position)))));
  lemma_tag_last :
  assert property (@(posedge i_clk) !i_rst_n || (((stage_last & (stage_last - 1'b1)) == '0)
                   && ((stage_last == '0)
                       || (!u_props.last_seen_r && u_props.busy_r && (next_position > last_position)))));
  lemma_tag_order :
  assert property (@(posedge i_clk) !i_rst_n || ((stage_last & first_at_or_before) == '0));
  lemma_first_out :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.busy_r || !u_props.kept_r
                   || (next_position <= first_position) || (stage_first != '0)
                   || u_props.first_seen_r);
  lemma_last_out :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.busy_r || !u_props.kept_r
                   || (next_position <= last_position) || (stage_last != '0)
                   || u_props.last_seen_r);

  mth_pair #(
      .VARIANT (VARIANT_D),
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
      .o_valid(o_valid),
      .o_first(o_first),
      .o_last(o_last),
      .o_lane(o_lane),
      .o_i(o_i),
      .o_q(o_q),
      .o_ctx(o_ctx),
      .o_header_valid(o_header_valid),
      .o_header(o_header),
      .o_shot_end(o_shot_end),
      .o_shot_end_num(o_shot_end_num),
      .o_events(o_events)
  );

  assign i_keep = u_pair.g_d.u_pair_d.keep_r;

  mth_pair_frame_props u_props (.*);

endmodule

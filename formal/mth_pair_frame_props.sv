module mth_pair_frame_props
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 8,
    parameter int BIN_OFFSET_MAX = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_valid,
    input logic                    i_first,
    input logic       [LANE_W-1:0] i_lane,
    input shot_t                   i_ctx,
    input logic                    i_burst_valid,
    input logic                    o_valid,
    input logic                    o_first,
    input logic                    o_last,
    input frame_ctx_t              o_ctx,
    input logic                    o_header_valid,
    input logic                    o_shot_end
);

  localparam int LANES = sense_lanes(VARIANT_D);
  localparam int POS_W = clog2_min1(LANES);

  logic shot_start;

  assign shot_start = i_valid && i_first && (i_lane == '0);

  // stream order seen from the correlator
  logic             valid_r;
  logic             valid_prev_r;
  logic [POS_W-1:0] lane_r;
  logic             lag_zero_r;
  logic             busy_r;
  logic             shot_b_r;

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n;
    if (!i_rst_n) begin
      valid_prev_r <= 1'b0;
      lane_r <= '0;
      lag_zero_r <= 1'b0;
      busy_r <= 1'b0;
      shot_b_r <= 1'b0;
    end else begin
      valid_prev_r <= i_valid;
      if (i_valid) begin
        lane_r <= lane_r + 1'b1;
        if (shot_start) begin
          lag_zero_r <= 1'b1;
        end else if (lane_r == POS_W'(LANES - 1)) begin
          lag_zero_r <= 1'b0;
        end
      end
      if (shot_start) begin
        busy_r   <= 1'b1;
        shot_b_r <= i_ctx.code_b;
      end else if (o_shot_end) begin
        busy_r <= 1'b0;
      end
    end
  end

  // frame of the current shot
  logic kept_r;
  logic first_seen_r;
  logic last_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= 1'b0;
      first_seen_r <= 1'b0;
      last_seen_r <= 1'b0;
    end else if (shot_start) begin
      kept_r <= 1'b0;
      first_seen_r <= 1'b0;
      last_seen_r <= 1'b0;
    end else begin
      if (o_header_valid) begin
        kept_r <= 1'b1;
      end
      if (o_first) begin
        first_seen_r <= 1'b1;
      end
      if (o_last) begin
        last_seen_r <= 1'b1;
      end
    end
  end

  shot_t ctx_prev_r;

  always_ff @(posedge i_clk) begin
    ctx_prev_r <= i_ctx;
  end

  logic stream_legal;
  logic window_small;

  assign stream_legal = !i_valid
                      || (!valid_prev_r && (i_lane == LANE_W'(lane_r))
                          && (i_first == (shot_start || lag_zero_r)) && !(shot_start && busy_r));
  assign window_small = (i_ctx.cfg.bin_count != '0) && (32'(i_ctx.cfg.bin_count) <= MAX_BINS)
                      && (32'(i_ctx.cfg.bin_offset) <= BIN_OFFSET_MAX);

`ifdef FORMAL
  // environment, one expression each for the proof
  env_stream :
  assume property (@(posedge i_clk) !i_rst_n || stream_legal);
  env_record :
  assume property (@(posedge i_clk) !valid_r || shot_start || (i_ctx == ctx_prev_r));
  env_window :
  assume property (@(posedge i_clk) window_small);
  env_burst :
  assume property (@(posedge i_clk) !i_rst_n || !i_burst_valid || !(busy_r && shot_b_r));

  // bins only for a shot with a header, one first and one last each
  frame_valid :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || kept_r);
  frame_first :
  assert property (@(posedge i_clk) !i_rst_n || !o_first || (kept_r && !first_seen_r));
  frame_last :
  assert property (@(posedge i_clk) !i_rst_n || !o_last || (kept_r && first_seen_r && !last_seen_r));
  frame_shot :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || (o_ctx.shot == i_ctx.shot));
  frame_complete :
  assert property (@(posedge i_clk) !i_rst_n || !o_shot_end || !kept_r || (first_seen_r && last_seen_r));

  cover_frame :
  cover property (@(posedge i_clk) i_rst_n && o_last);
`else
  // environment of the pair testbench
  assume property (@(posedge i_clk) disable iff (!i_rst_n) stream_legal)
  else $error("mth_pair_frame_props: correlator stream out of order");
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_valid |-> !(busy_r && shot_b_r))
  else $error("mth_pair_frame_props: burst result during a B shot");

  // bins only for a shot with a header, one first and one last each
  frame_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> kept_r)
  else $error("mth_pair_frame_props: bin of a shot without a header");
  frame_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first |-> kept_r && !first_seen_r)
  else $error("mth_pair_frame_props: second first bin in one shot");
  frame_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_last |-> kept_r && first_seen_r && !last_seen_r)
  else $error("mth_pair_frame_props: last bin out of place");
  frame_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_ctx.shot == i_ctx.shot))
  else $error("mth_pair_frame_props: bin under another shot record");
  frame_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_shot_end && kept_r |-> first_seen_r && last_seen_r)
  else $error("mth_pair_frame_props: kept shot ended without its first and last bin");
`endif

endmodule

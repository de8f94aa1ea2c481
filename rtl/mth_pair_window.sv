module mth_pair_window
  import mth_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic                                i_first,
    input  logic        [           LANE_W-1:0] i_lane,
    input  logic        [           CORR_W-1:0] i_a_i,
    input  logic        [           CORR_W-1:0] i_a_q,
    input  logic        [           CORR_W-1:0] i_b_i,
    input  logic        [           CORR_W-1:0] i_b_q,
    input  logic                                i_code_b,
    input  logic        [            BIN_W-1:0] i_bin_offset,
    input  logic        [            BIN_W-1:0] i_bin_count,
    input  logic                                i_burst_valid,
    input  burst_t                              i_burst,
    input  logic                                i_window_done,
    output logic                                o_shot_start,
    output logic                                o_window_now,
    output logic        [clog2_min1(LANES)-1:0] o_pos_now,
    output logic        [            BIN_W-1:0] o_bin_now,
    output logic                                o_valid,
    output logic signed [           CORR_W-1:0] o_re,
    output logic signed [           CORR_W-1:0] o_im,
    output logic                                o_first,
    output logic                                o_last,
    output logic        [clog2_min1(LANES)-1:0] o_pos,
    output logic                                o_busy,
    output logic                                o_shot_end,
    output logic                                o_burst_seen,
    output burst_t                              o_burst,
    output logic signed [         PHASOR_W-1:0] o_phasor_re,
    output logic signed [         PHASOR_W-1:0] o_phasor_im
);

  localparam int POS_W = clog2_min1(LANES);
  localparam int LAG_W = BIN_W + 1;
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
  logic             busy_r;

  assign pos_now = POS_W'(i_lane);
  assign shot_start = i_valid && i_first && (i_lane == '0);
  assign lag_now = shot_start ? '0 : lag_r;
  assign window_start = LAG_W'(i_bin_offset);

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
      lag_last_r <= LAG_W'(i_bin_offset) + LAG_W'(i_bin_count) - 1'b1;
    end
  end

  assign o_shot_start = shot_start;
  assign o_window_now = i_valid && in_window;
  assign o_pos_now = pos_now;
  assign o_bin_now = BIN_W'(lag_now - window_start);

  // input stage, with the correlation of the shot's own code
  logic                     in_valid_r;
  logic signed [CORR_W-1:0] in_re_r;
  logic signed [CORR_W-1:0] in_im_r;
  logic                     in_first_r;
  logic                     in_last_r;
  logic        [ POS_W-1:0] in_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && in_window;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && in_window) begin
      in_re_r    <= i_code_b ? i_b_i : i_a_i;
      in_im_r    <= i_code_b ? i_b_q : i_a_q;
      in_first_r <= window_first;
      in_last_r  <= window_last;
      in_pos_r   <= pos_now;
    end
  end

  assign o_valid = in_valid_r;
  assign o_re = in_re_r;
  assign o_im = in_im_r;
  assign o_first = in_first_r;
  assign o_last = in_last_r;
  assign o_pos = in_pos_r;

  // shot end, the clock after the window's last sample has left the sum
  logic shot_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_end_r <= 1'b0;
    end else begin
      shot_end_r <= i_window_done;
    end
  end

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

  assign o_busy = busy_r;
  assign o_shot_end = shot_end_r;

  // burst results
  burst_t                     burst_r;
  logic                       burst_seen_r;
  logic signed [PHASOR_W-1:0] phasor_re_r;
  logic signed [PHASOR_W-1:0] phasor_im_r;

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

  // the phasor is held for the shot, one in an A shot
  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      phasor_re_r <= i_code_b ? burst_r.phasor_re : PHASOR_ONE;
      phasor_im_r <= i_code_b ? burst_r.phasor_im : '0;
    end
  end

  assign o_burst_seen = burst_seen_r;
  assign o_burst = burst_r;
  assign o_phasor_re = phasor_re_r;
  assign o_phasor_im = phasor_im_r;

`ifndef SYNTHESIS
  // the simulator samples a combinational antecedent after the clock edge, so
  // checks that mix inputs and registers are registered first
  logic overlap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overlap_r <= 1'b0;
    end else begin
      overlap_r <= shot_start && busy_r;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_lane < LANE_W'(LANES)))
  else $error("mth_pair_window: lane beyond the sensing lanes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overlap_r)
  else $error("mth_pair_window: shot started before the previous window ended");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shot_end_r |=> !shot_end_r)
  else $error("mth_pair_window: shot end longer than one clock");
`endif

endmodule

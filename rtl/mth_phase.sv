module mth_phase
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768
) (
    input logic i_clk,
    input logic i_rst_n,

    // bin stream
    input logic                    i_valid,
    input logic                    i_first,
    input logic                    i_last,
    input logic       [LANE_W-1:0] i_lane,
    input logic       [ SUM_W-1:0] i_i,
    input logic       [ SUM_W-1:0] i_q,
    input frame_ctx_t              i_ctx,
    input logic                    i_shot_end,
    input logic       [SHOT_W-1:0] i_shot_end_num,

    // S reflector sums and walk
    input  logic    [  REFLECTOR_W-1:0]                     i_index,
    input  logic                                            i_walk,
    input  logic    [    FIBER_MAX-1:0][        MARK_W-1:0] i_marks,
    input  logic    [    FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    output logic                                            o_sensor_read,
    output logic    [SENSOR_ADDR_W-1:0]                     o_sensor_addr,
    input  sensor_t                                         i_sensor_data,

    // outputs
    output logic                            o_valid,
    output logic                            o_first,
    output logic                            o_last,
    output logic       [       PHASE_W-1:0] o_phase,
    output logic       [         MAG_W-1:0] o_mag,
    output logic                            o_fade,
    output frame_ctx_t                      o_ctx,
    output logic       [SENSOR_INDEX_W-1:0] o_index,
    output logic                            o_invalid,
    output logic                            o_shot_done,
    output logic       [        SHOT_W-1:0] o_shot_done_num
);

  // a shot is done once its last output has passed the whole pipeline
  localparam int DONE_DELAY = 31;
  localparam int DONE_W = $clog2(DONE_DELAY + 1);

  if (VARIANT == VARIANT_D) begin : g_d
    mth_phase_d u_phase_d (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_first(i_first),
        .i_lane(i_lane),
        .i_i(i_i),
        .i_q(i_q),
        .i_ctx(i_ctx),
        .o_valid(o_valid),
        .o_first(o_first),
        .o_last(o_last),
        .o_phase(o_phase),
        .o_mag(o_mag),
        .o_fade(o_fade)
    );

    logic unused_last;
    assign unused_last = i_last;
  end else begin : g_s
    // reflector pairs are not built yet, so S emits nothing
    assign o_valid = 1'b0;
    assign o_first = 1'b0;
    assign o_last  = 1'b0;
    assign o_phase = '0;
    assign o_mag   = '0;
    assign o_fade  = 1'b0;

    logic unused_inputs;
    assign unused_inputs = ^{i_valid, i_first, i_last, i_lane, i_i, i_q};
  end

  assign o_ctx = i_ctx;

  // the S walk is not built yet
  assign o_sensor_read = 1'b0;
  assign o_sensor_addr = '0;
  assign o_index = '0;
  assign o_invalid = 1'b0;

  logic unused_walk;
  assign unused_walk = ^{i_index, i_walk, i_marks, i_sensor_count, i_sensor_data};

  // shot done
  logic              done_pending_r;
  logic [DONE_W-1:0] done_count_r;
  logic [SHOT_W-1:0] done_num_r;
  logic              done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pending_r <= 1'b0;
      done_count_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_shot_end) begin
        done_pending_r <= 1'b1;
        done_count_r   <= DONE_W'(DONE_DELAY - 2);
      end else if (done_pending_r) begin
        if (done_count_r == '0) begin
          done_pending_r <= 1'b0;
          done_r <= 1'b1;
        end else begin
          done_count_r <= done_count_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_shot_end) begin
      done_num_r <= i_shot_end_num;
    end
  end

  assign o_shot_done = done_r;
  assign o_shot_done_num = done_num_r;

  logic unused_bins;
  assign unused_bins = MAX_BINS[0];

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shot_end |-> !done_pending_r)
  else $error("mth_phase: shot end while the previous one is pending");
`endif

endmodule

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

  // pipeline clocks, stage by stage; the submodules assert their share
  localparam int NORM_CLOCKS = 3;
  localparam int CORDIC_STAGES = 14;
  localparam int VECTOR_CLOCKS = NORM_CLOCKS + 1 + CORDIC_STAGES + 2;
  localparam int PRODUCT_CLOCKS = 3;
  localparam int ALIGN_CLOCKS = 3;
  localparam int GROUP_CLOCKS = 4;
  localparam int D_CLOCKS = 1 + NORM_CLOCKS + PRODUCT_CLOCKS + ALIGN_CLOCKS + GROUP_CLOCKS + VECTOR_CLOCKS;
  localparam int STORE_CLOCKS = 3;
  localparam int S_CLOCKS = TABLE_READ_LATENCY + 1 + STORE_CLOCKS + PRODUCT_CLOCKS + VECTOR_CLOCKS;

  // a shot is done one clock after its last output could have left
  localparam int DONE_DELAY = ((VARIANT == VARIANT_D) ? D_CLOCKS : S_CLOCKS) + 1;
  localparam int DONE_W = $clog2(DONE_DELAY + 1);

  logic walk_busy;

  if (VARIANT == VARIANT_D) begin : g_d
    localparam int CTX_W = $bits(frame_ctx_t);

    // context of the frames in flight, the head being the frame on the output
    logic             frame_start;
    logic             frame_end;
    logic             ctx_ready;
    logic             ctx_valid;
    frame_ctx_t       ctx_head;
    logic       [1:0] ctx_count;

    assign frame_start = i_valid && i_first;
    assign frame_end   = o_valid && o_last;

    mth_fifo #(
        .WIDTH(CTX_W),
        .DEPTH(2)
    ) u_ctx (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(frame_start),
        .o_ready(ctx_ready),
        .i_data (i_ctx),
        .o_valid(ctx_valid),
        .i_ready(frame_end),
        .o_data (ctx_head),
        .o_count(ctx_count)
    );

    mth_phase_d #(
        .LATENCY(D_CLOCKS),
        .VECTOR_CLOCKS(VECTOR_CLOCKS)
    ) u_phase_d (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_first(i_first),
        .i_lane(i_lane),
        .i_i(i_i),
        .i_q(i_q),
        .i_ctx(i_ctx),
        .i_fade_threshold(ctx_head.fade_threshold),
        .o_valid(o_valid),
        .o_first(o_first),
        .o_last(o_last),
        .o_phase(o_phase),
        .o_mag(o_mag),
        .o_fade(o_fade)
    );

    assign o_ctx = ctx_head;
    assign o_sensor_read = 1'b0;
    assign o_sensor_addr = '0;
    assign o_index = '0;
    assign o_invalid = 1'b0;
    assign walk_busy = 1'b0;

    logic unused_s;
    assign unused_s = ^{ctx_count, i_last, i_index, i_walk, i_marks, i_sensor_count, i_sensor_data};

`ifndef SYNTHESIS
    // two frames at most are in flight, since shot ends are DONE_DELAY apart;
    // terms are registered first since the simulator samples input terms late
    logic ctx_overrun_r;
    logic ctx_missing_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctx_overrun_r <= 1'b0;
        ctx_missing_r <= 1'b0;
      end else begin
        ctx_overrun_r <= frame_start && !ctx_ready;
        ctx_missing_r <= o_valid && !ctx_valid;
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !ctx_overrun_r)
    else $error("mth_phase: a third frame while two are in flight");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !ctx_missing_r)
    else $error("mth_phase: output without a frame context");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     frame_start |-> (i_ctx.fiber_enable[1:0] != '0)
                                     && (i_ctx.bin_count >= BIN_W'(i_ctx.gauge) + BIN_W'(i_ctx.decimate_bins)))
    else $error("mth_phase: frame without outputs");
`endif
  end else begin : g_s
    mth_phase_s #(
        .LATENCY(S_CLOCKS),
        .VECTOR_CLOCKS(VECTOR_CLOCKS)
    ) u_phase_s (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_lane(i_lane),
        .i_index(i_index),
        .i_i(i_i),
        .i_q(i_q),
        .i_walk(i_walk),
        .i_ctx(i_ctx),
        .i_marks(i_marks),
        .i_sensor_count(i_sensor_count),
        .o_sensor_read(o_sensor_read),
        .o_sensor_addr(o_sensor_addr),
        .i_sensor_data(i_sensor_data),
        .o_valid(o_valid),
        .o_first(o_first),
        .o_last(o_last),
        .o_phase(o_phase),
        .o_mag(o_mag),
        .o_fade(o_fade),
        .o_ctx(o_ctx),
        .o_index(o_index),
        .o_invalid(o_invalid),
        .o_walk_busy(walk_busy)
    );

    logic unused_frame;
    assign unused_frame = ^{i_first, i_last};
  end

  // shot done, held back while the walk still requests sensors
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
      end else if (done_pending_r && !walk_busy) begin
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

  // the walk and its pipeline end within WALK_CLOCKS of the shot end that starts it
  int walk_clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_clocks_r <= 0;
    end else if (i_shot_end && i_walk) begin
      walk_clocks_r <= 1;
    end else if (done_r) begin
      walk_clocks_r <= 0;
    end else if (walk_clocks_r != 0) begin
      walk_clocks_r <= walk_clocks_r + 1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_clocks_r <= WALK_CLOCKS)
  else $error("mth_phase: walk longer than %0d clocks", WALK_CLOCKS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk |-> i_shot_end)
  else $error("mth_phase: walk without its shot end");
`endif

endmodule

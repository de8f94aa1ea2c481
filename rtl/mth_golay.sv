module mth_golay
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_CODE_LOG2 = CODE_LOG2_MAX
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic               i_first,
    input  logic  [LANE_W-1:0] i_lane,
    input  logic  [CHIP_W-1:0] i_i,
    input  logic  [CHIP_W-1:0] i_q,
    input  shot_t              i_ctx,
    output logic               o_valid,
    output logic               o_first,
    output logic  [LANE_W-1:0] o_lane,
    output logic  [CORR_W-1:0] o_a_i,
    output logic  [CORR_W-1:0] o_a_q,
    output logic  [CORR_W-1:0] o_b_i,
    output logic  [CORR_W-1:0] o_b_q,
    output shot_t              o_ctx
);

  localparam int LANES = sense_lanes(VARIANT);
  localparam int STAGES = MAX_CODE_LOG2;
  localparam int FULL_W = CHIP_W + STAGES;
  localparam int COUNT_W = CHIP_INDEX_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int LATENCY = golay_latency(VARIANT, STAGES);
  localparam int TAG_W = 1 + LANE_W;

  // chip count since chip 0, lag 0 on chip N-1
  logic [CODE_LOG2_W-1:0] code_log2_r;
  logic [CODE_LOG2_W-1:0] code_log2;
  logic [    COUNT_W-1:0] last_chip_r;
  logic [    COUNT_W-1:0] count_r;
  logic [    COUNT_W-1:0] count_nxt;
  logic                   lag_zero;
  logic                   waiting_r;

  assign code_log2 = i_first ? i_ctx.cfg.code_log2 : code_log2_r;

  always_comb begin
    count_nxt = count_r;
    if (i_first) begin
      count_nxt = '0;
    end else if ((i_lane == '0) && (count_r != COUNT_MAX)) begin
      count_nxt = count_r + 1'b1;
    end
  end

  assign lag_zero = !i_first && (count_nxt == last_chip_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_log2_r <= CODE_LOG2_W'(CODE_LOG2_MIN);
      last_chip_r <= COUNT_W'((1 << CODE_LOG2_MIN) - 1);
      count_r <= COUNT_MAX;
      waiting_r <= 1'b0;
    end else if (i_valid) begin
      count_r <= count_nxt;
      if (i_first) begin
        code_log2_r <= code_log2;
        last_chip_r <= (COUNT_W'(1) << code_log2) - 1'b1;
        waiting_r   <= 1'b1;
      end else if (lag_zero) begin
        waiting_r <= 1'b0;
      end
    end
  end

  // lattice
  logic                     chain_valid[STAGES+1];
  logic                     chain_first[STAGES+1];
  logic        [ TAG_W-1:0] chain_tag  [STAGES+1];
  logic signed [FULL_W-1:0] chain_p_i  [STAGES+1];
  logic signed [FULL_W-1:0] chain_p_q  [STAGES+1];
  logic signed [FULL_W-1:0] chain_q_i  [STAGES+1];
  logic signed [FULL_W-1:0] chain_q_q  [STAGES+1];

  assign chain_valid[0] = i_valid;
  assign chain_first[0] = i_first;
  assign chain_tag[0]   = {lag_zero, i_lane};
  assign chain_p_i[0]   = FULL_W'($signed(i_i));
  assign chain_p_q[0]   = FULL_W'($signed(i_q));
  assign chain_q_i[0]   = FULL_W'($signed(i_i));
  assign chain_q_q[0]   = FULL_W'($signed(i_q));

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int WIDTH = CHIP_W + stage;
    localparam int DELAY = LANES * (1 << stage);

    logic signed [WIDTH:0] p_i;
    logic signed [WIDTH:0] p_q;
    logic signed [WIDTH:0] q_i;
    logic signed [WIDTH:0] q_q;

    mth_golay_stage #(
        .STAGE (stage),
        .WIDTH (WIDTH),
        .DELAY (DELAY),
        .IN_RAM(golay_stage_in_ram(VARIANT, stage)),
        .TAG_W (TAG_W)
    ) u_stage (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(chain_valid[stage]),
        .i_first(chain_first[stage]),
        .i_code_log2((stage == 0) ? code_log2 : code_log2_r),
        .i_tag(chain_tag[stage]),
        .i_p_i(chain_p_i[stage][WIDTH-1:0]),
        .i_p_q(chain_p_q[stage][WIDTH-1:0]),
        .i_q_i(chain_q_i[stage][WIDTH-1:0]),
        .i_q_q(chain_q_q[stage][WIDTH-1:0]),
        .o_valid(chain_valid[stage+1]),
        .o_first(chain_first[stage+1]),
        .o_tag(chain_tag[stage+1]),
        .o_p_i(p_i),
        .o_p_q(p_q),
        .o_q_i(q_i),
        .o_q_q(q_q)
    );

    assign chain_p_i[stage+1] = FULL_W'(p_i);
    assign chain_p_q[stage+1] = FULL_W'(p_q);
    assign chain_q_i[stage+1] = FULL_W'(q_i);
    assign chain_q_q[stage+1] = FULL_W'(q_q);
  end

  // record follows lag 0 of lane 0
  logic  [LATENCY-2:0] take_r;
  logic                take;
  shot_t               ctx_r;

  assign take = i_valid && lag_zero && (i_lane == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= (LATENCY - 1)'({take_r, take});
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r[LATENCY-2]) begin
      ctx_r <= i_ctx;
    end
  end

  logic              out_lag_zero;
  logic [LANE_W-1:0] out_lane;

  assign {out_lag_zero, out_lane} = chain_tag[STAGES];
  assign o_valid = chain_valid[STAGES];
  assign o_first = chain_valid[STAGES] && out_lag_zero;
  assign o_lane = out_lane;
  assign o_a_i = CORR_W'(chain_p_i[STAGES]);
  assign o_a_q = CORR_W'(chain_p_q[STAGES]);
  assign o_b_i = CORR_W'(chain_q_i[STAGES]);
  assign o_b_q = CORR_W'(chain_q_q[STAGES]);
  assign o_ctx = ctx_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid)
  else $error("mth_golay: first without valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_valid && i_first) |-> ((i_ctx.cfg.code_log2 >= CODE_LOG2_W'(CODE_LOG2_MIN))
                                             && (i_ctx.cfg.code_log2 <= CODE_LOG2_W'(MAX_CODE_LOG2))))
  else $error("mth_golay: code length out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_valid && i_first && (i_lane == '0)) |-> !waiting_r)
  else $error("mth_golay: chip 0 of a shot before lag 0 of the previous one");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_lane < LANE_W'(LANES)))
  else $error("mth_golay: lane out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first |-> o_valid)
  else $error("mth_golay: first without valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_first}))
  else $error("mth_golay: unknown control");
`endif

endmodule

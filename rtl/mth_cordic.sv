module mth_cordic #(
    parameter int XY_W = 24,
    parameter int Z_W = 18,
    parameter int STAGES = 16,
    parameter bit VECTOR = 1'b0,
    parameter bit HALF_TURN = 1'b1,
    parameter int TAG_W = 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [ XY_W-1:0] i_x,
    input  logic signed [ XY_W-1:0] i_y,
    input  logic signed [  Z_W-1:0] i_z,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_valid,
    output logic signed [ XY_W-1:0] o_x,
    output logic signed [ XY_W-1:0] o_y,
    output logic signed [  Z_W-1:0] o_z,
    output logic        [TAG_W-1:0] o_tag
);

  logic [STAGES:0]            stage_valid;
  logic [STAGES:0][ XY_W-1:0] stage_x;
  logic [STAGES:0][ XY_W-1:0] stage_y;
  logic [STAGES:0][  Z_W-1:0] stage_z;
  logic [STAGES:0][TAG_W-1:0] stage_tag;

  // half-turn pre-rotation into the range the stages converge over
  if (HALF_TURN) begin : g_half_turn
    localparam logic signed [Z_W-1:0] HALF_TURN_ANGLE = {1'b1, {(Z_W - 1) {1'b0}}};

    logic                    flip;
    logic                    valid_r;
    logic signed [ XY_W-1:0] x_r;
    logic signed [ XY_W-1:0] y_r;
    logic signed [  Z_W-1:0] z_r;
    logic        [TAG_W-1:0] tag_r;

    always_comb begin
      if (VECTOR) begin
        flip = i_x[XY_W-1];
      end else begin
        flip = i_z[Z_W-1] ^ i_z[Z_W-2];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= i_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        x_r   <= flip ? -i_x : i_x;
        y_r   <= flip ? -i_y : i_y;
        z_r   <= flip ? i_z + HALF_TURN_ANGLE : i_z;
        tag_r <= i_tag;
      end
    end

    assign stage_valid[0] = valid_r;
    assign stage_x[0] = x_r;
    assign stage_y[0] = y_r;
    assign stage_z[0] = z_r;
    assign stage_tag[0] = tag_r;
  end else begin : g_direct
    assign stage_valid[0] = i_valid;
    assign stage_x[0] = i_x;
    assign stage_y[0] = i_y;
    assign stage_z[0] = i_z;
    assign stage_tag[0] = i_tag;
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    mth_cordic_stage #(
        .XY_W(XY_W),
        .Z_W(Z_W),
        .SHIFT(stage),
        .VECTOR(VECTOR),
        .TAG_W(TAG_W)
    ) u_stage (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage_valid[stage]),
        .i_x(stage_x[stage]),
        .i_y(stage_y[stage]),
        .i_z(stage_z[stage]),
        .i_tag(stage_tag[stage]),
        .o_valid(stage_valid[stage+1]),
        .o_x(stage_x[stage+1]),
        .o_y(stage_y[stage+1]),
        .o_z(stage_z[stage+1]),
        .o_tag(stage_tag[stage+1])
    );
  end

  assign o_valid = stage_valid[STAGES];
  assign o_x = stage_x[STAGES];
  assign o_y = stage_y[STAGES];
  assign o_z = stage_z[STAGES];
  assign o_tag = stage_tag[STAGES];

endmodule

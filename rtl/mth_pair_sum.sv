module mth_pair_sum
  import mth_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic        [BFP_W-1:0] i_a,
    input  logic        [BFP_W-1:0] i_b,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_valid,
    output logic signed [SUM_W-1:0] o_re,
    output logic signed [SUM_W-1:0] o_im,
    output logic        [TAG_W-1:0] o_tag
);

  localparam int EXPANDED_W = SUM_W - 1;

  // expand A and B
  function automatic logic signed [EXPANDED_W-1:0] expand(logic [MANT_W-1:0] mantissa,
                                                          logic [EXP_W-1:0] exponent);
    return EXPANDED_W'($signed(mantissa)) <<< exponent;
  endfunction

  logic                         expand_valid_r;
  logic signed [EXPANDED_W-1:0] a_re_r;
  logic signed [EXPANDED_W-1:0] a_im_r;
  logic signed [EXPANDED_W-1:0] b_re_r;
  logic signed [EXPANDED_W-1:0] b_im_r;
  logic        [     TAG_W-1:0] expand_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expand_valid_r <= 1'b0;
    end else begin
      expand_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_re_r <= expand(i_a[MANT_W-1:0], i_a[BFP_W-1-:EXP_W]);
      a_im_r <= expand(i_a[2*MANT_W-1:MANT_W], i_a[BFP_W-1-:EXP_W]);
      b_re_r <= expand(i_b[MANT_W-1:0], i_b[BFP_W-1-:EXP_W]);
      b_im_r <= expand(i_b[2*MANT_W-1:MANT_W], i_b[BFP_W-1-:EXP_W]);
      expand_tag_r <= i_tag;
    end
  end

  // sum, exact in SUM_W bits
  logic                    sum_valid_r;
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;
  logic        [TAG_W-1:0] sum_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= expand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (expand_valid_r) begin
      sum_re_r  <= SUM_W'(a_re_r) + SUM_W'(b_re_r);
      sum_im_r  <= SUM_W'(a_im_r) + SUM_W'(b_im_r);
      sum_tag_r <= expand_tag_r;
    end
  end

  assign o_valid = sum_valid_r;
  assign o_re = sum_re_r;
  assign o_im = sum_im_r;
  assign o_tag = sum_tag_r;

endmodule

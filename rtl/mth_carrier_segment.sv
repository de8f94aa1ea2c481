module mth_carrier_segment
  import mth_pkg::*;
#(
    parameter int WINDOW_W = 8,
    parameter int SEGMENT_LOG2 = 5,
    parameter int SEG_W = CHIP_W + SEGMENT_LOG2 + 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_ref_valid,
    input  logic                          i_ref_first,
    input  logic                          i_ref_mid,
    input  logic        [     CHIP_W-1:0] i_ref_i,
    input  logic        [     CHIP_W-1:0] i_ref_q,
    input  logic        [   WINDOW_W-1:0] i_window,
    input  logic        [ CHIP_INDEX_W:0] i_chips,
    input  logic                          i_code_b,
    input  logic        [CODE_LOG2_W-1:0] i_code_log2,
    output logic                          o_valid,
    output logic signed [      SEG_W-1:0] o_sum_i,
    output logic signed [      SEG_W-1:0] o_sum_q,
    output logic signed [      SEG_W-1:0] o_pilot_i,
    output logic signed [      SEG_W-1:0] o_pilot_q,
    output logic signed [      SEG_W-1:0] o_mid_i,
    output logic signed [      SEG_W-1:0] o_mid_q
);

  localparam int DUMP_W = 10;
  localparam logic [DUMP_W-1:0] DUMP_MAX = '1;

  // chip stream
  logic                           on_time;
  logic        [      DUMP_W-1:0] dump_r;
  logic        [      DUMP_W-1:0] dump_index;
  logic        [      DUMP_W-1:0] dump_chip;
  logic                           in_valid_r;
  logic                           in_mid_r;
  logic                           in_burst_r;
  logic        [CHIP_INDEX_W-1:0] in_chip_r;
  logic        [      CHIP_W-1:0] in_i_r;
  logic        [      CHIP_W-1:0] in_q_r;
  logic                           code_now;
  logic                           code_next;
  logic                           wipe_valid_r;
  logic                           wipe_mid_r;
  logic                           wipe_transition_r;
  logic                           wipe_after_r;
  logic                           code_previous;
  logic                           wipe_segment_start_r;
  logic                           wipe_segment_end_r;
  logic signed [       SEG_W-1:0] wipe_i_r;
  logic signed [       SEG_W-1:0] wipe_q_r;

  // segment sums
  logic signed [       SEG_W-1:0] sum_i_r;
  logic signed [       SEG_W-1:0] sum_q_r;
  logic signed [       SEG_W-1:0] pilot_i_r;
  logic signed [       SEG_W-1:0] pilot_q_r;
  logic signed [       SEG_W-1:0] mid_i_r;
  logic signed [       SEG_W-1:0] mid_q_r;
  logic signed [       SEG_W-1:0] mid_i_nxt;
  logic signed [       SEG_W-1:0] mid_q_nxt;
  logic signed [       SEG_W-1:0] hold_sum_i_r;
  logic signed [       SEG_W-1:0] hold_sum_q_r;
  logic signed [       SEG_W-1:0] hold_pilot_i_r;
  logic signed [       SEG_W-1:0] hold_pilot_q_r;
  logic signed [       SEG_W-1:0] hold_mid_i_r;
  logic signed [       SEG_W-1:0] hold_mid_q_r;
  logic                           segment_valid_r;

  // on-time dump count from chip 0
  assign on_time = i_ref_valid && !i_ref_mid;
  assign dump_index = i_ref_first ? '0 : (dump_r == DUMP_MAX ? dump_r : dump_r + 1'b1);
  assign dump_chip = (on_time ? dump_index : dump_r) - DUMP_W'(i_window);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dump_r <= DUMP_MAX;
      in_valid_r <= 1'b0;
    end else begin
      if (on_time) begin
        dump_r <= dump_index;
      end
      in_valid_r <= i_ref_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ref_valid) begin
      in_mid_r <= i_ref_mid;
      in_burst_r <= (on_time ? dump_index : dump_r) >= DUMP_W'(i_window)
          && (on_time ? dump_index : dump_r) != DUMP_MAX
          && dump_chip < DUMP_W'(i_chips);
      in_chip_r <= CHIP_INDEX_W'(dump_chip);
      in_i_r <= i_ref_i;
      in_q_r <= i_ref_q;
    end
  end

  // code wipe
  assign code_now = golay_bit(i_code_b, i_code_log2, in_chip_r);
  assign code_next = golay_bit(i_code_b, i_code_log2, in_chip_r + 1'b1);
  assign code_previous = golay_bit(i_code_b, i_code_log2, in_chip_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wipe_valid_r <= 1'b0;
    end else begin
      wipe_valid_r <= in_valid_r && in_burst_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      wipe_mid_r <= in_mid_r;
      wipe_transition_r <= (CHIP_INDEX_W + 1)'(in_chip_r) != i_chips - 1'b1 && code_now != code_next;
      wipe_after_r <= in_chip_r != '0 && code_now != code_previous;
      wipe_segment_start_r <= in_chip_r[SEGMENT_LOG2-1:0] == '0;
      wipe_segment_end_r <= in_mid_r && (&in_chip_r[SEGMENT_LOG2-1:0]);
      wipe_i_r <= code_now ? -SEG_W'($signed(in_i_r)) : SEG_W'($signed(in_i_r));
      wipe_q_r <= code_now ? -SEG_W'($signed(in_q_r)) : SEG_W'($signed(in_q_r));
    end
  end

  // segment sums: all on-time chips, on-time chips on either side of a sign
  // change, and mid-chip samples at a sign change
  always_comb begin
    mid_i_nxt = wipe_segment_start_r ? '0 : mid_i_r;
    mid_q_nxt = wipe_segment_start_r ? '0 : mid_q_r;
    if (wipe_transition_r) begin
      mid_i_nxt = mid_i_nxt + wipe_i_r;
      mid_q_nxt = mid_q_nxt + wipe_q_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wipe_valid_r && !wipe_mid_r) begin
      sum_i_r <= (wipe_segment_start_r ? '0 : sum_i_r) + wipe_i_r;
      sum_q_r <= (wipe_segment_start_r ? '0 : sum_q_r) + wipe_q_r;
      pilot_i_r <= (wipe_segment_start_r ? '0 : pilot_i_r) + (wipe_transition_r ? wipe_i_r : '0)
          + (wipe_after_r ? wipe_i_r : '0);
      pilot_q_r <= (wipe_segment_start_r ? '0 : pilot_q_r) + (wipe_transition_r ? wipe_q_r : '0)
          + (wipe_after_r ? wipe_q_r : '0);
    end
    if (wipe_valid_r && wipe_mid_r) begin
      mid_i_r <= mid_i_nxt;
      mid_q_r <= mid_q_nxt;
    end
    if (wipe_valid_r && wipe_segment_end_r) begin
      hold_sum_i_r   <= sum_i_r;
      hold_sum_q_r   <= sum_q_r;
      hold_pilot_i_r <= pilot_i_r;
      hold_pilot_q_r <= pilot_q_r;
      hold_mid_i_r   <= mid_i_nxt;
      hold_mid_q_r   <= mid_q_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_valid_r <= 1'b0;
    end else begin
      segment_valid_r <= wipe_valid_r && wipe_segment_end_r;
    end
  end

  assign o_valid   = segment_valid_r;
  assign o_sum_i   = hold_sum_i_r;
  assign o_sum_q   = hold_sum_q_r;
  assign o_pilot_i = hold_pilot_i_r;
  assign o_pilot_q = hold_pilot_q_r;
  assign o_mid_i   = hold_mid_i_r;
  assign o_mid_q   = hold_mid_q_r;

`ifndef SYNTHESIS
  a_segment_end_on_mid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) segment_valid_r |-> $past(wipe_mid_r));

  a_segment_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) segment_valid_r |=> !segment_valid_r);
`endif

endmodule

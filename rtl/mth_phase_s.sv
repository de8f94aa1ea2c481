module mth_phase_s
  import mth_pkg::*;
#(
    parameter int LATENCY = 30,
    parameter int VECTOR_CLOCKS = 20
) (
    input logic i_clk,
    input logic i_rst_n,

    // reflector sums
    input logic                   i_valid,
    input logic [     LANE_W-1:0] i_lane,
    input logic [REFLECTOR_W-1:0] i_index,
    input logic [      SUM_W-1:0] i_i,
    input logic [      SUM_W-1:0] i_q,

    // walk
    input  logic                                               i_walk,
    input  frame_ctx_t                                         i_ctx,
    input  logic       [    FIBER_MAX-1:0][        MARK_W-1:0] i_marks,
    input  logic       [    FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    output logic                                               o_sensor_read,
    output logic       [SENSOR_ADDR_W-1:0]                     o_sensor_addr,
    input  sensor_t                                            i_sensor_data,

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
    output logic                            o_walk_busy
);

  localparam int SENSOR_W = SENSOR_INDEX_W - FIBER_W;
  localparam int STORE_WORDS = FIBER_MAX * REFLECTOR_MAX;
  localparam int STORE_ADDR_W = $clog2(STORE_WORDS);
  localparam int SHIFT_W = 4;
  localparam int EXP_W_SUM = 5;
  localparam int ENTRY_W = 2 * NORM_W + SHIFT_W;
  localparam int QUAD_W = 32;
  localparam int SLOT_STAGES = 6;

  function automatic logic [FIBER_MAX-1:0] fibers_above(logic [FIBER_MAX-1:0] mask,
                                                        logic [FIBER_W-1:0] fiber);
    logic [FIBER_MAX-1:0] above;
    for (int index = 0; index < FIBER_MAX; index++) begin
      above[index] = mask[index] && (FIBER_W'(index) > fiber);
    end
    return above;
  endfunction

  // reflector store writes
  logic                           norm_valid;
  logic signed [      NORM_W-1:0] norm_re;
  logic signed [      NORM_W-1:0] norm_im;
  logic        [     SHIFT_W-1:0] norm_shift;
  logic        [     SHIFT_W-1:0] norm_lift;
  logic        [STORE_ADDR_W-1:0] norm_addr;

  mth_pair_norm #(
      .IN_W(SUM_W),
      .OUT_W(NORM_W),
      .SHIFT_W(SHIFT_W),
      .TAG_W(STORE_ADDR_W)
  ) u_norm (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re(i_i),
      .i_im(i_q),
      .i_tag({i_lane[FIBER_W-1:0], i_index}),
      .o_valid(norm_valid),
      .o_re(norm_re),
      .o_im(norm_im),
      .o_shift(norm_shift),
      .o_lift(norm_lift),
      .o_tag(norm_addr)
  );

  // walk start
  logic       [FIBER_MAX-1:0]             start_mask;
  logic       [FIBER_MAX-1:0]             fiber_mask_r;
  logic       [FIBER_MAX-1:0][MARK_W-1:0] marks_r;
  frame_ctx_t                             ctx_r;

  always_comb begin
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      start_mask[fiber] = i_ctx.fiber_enable[fiber] && (i_sensor_count[fiber] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fiber_mask_r <= '0;
    end else if (i_walk) begin
      fiber_mask_r <= start_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk) begin
      marks_r <= i_marks;
      ctx_r   <= i_ctx;
    end
  end

  // sensor requests, one every second clock
  logic                      walk_active_r;
  logic                      walk_second_r;
  logic                      walk_closing_r;
  logic [       FIBER_W-1:0] walk_fiber_r;
  logic [      SENSOR_W-1:0] walk_sensor_r;
  logic                      request;
  logic [SENSOR_COUNT_W-1:0] request_count;
  logic                      request_fiber_end;
  logic [     FIBER_MAX-1:0] request_next_fibers;
  logic                      request_walk_end;

  assign request = walk_active_r && !walk_second_r;
  assign request_count = i_sensor_count[walk_fiber_r];
  assign request_fiber_end = (SENSOR_COUNT_W'(walk_sensor_r) + 1'b1) >= request_count;
  assign request_next_fibers = fibers_above(fiber_mask_r, walk_fiber_r);
  assign request_walk_end = request_fiber_end && (request_next_fibers == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r  <= 1'b0;
      walk_second_r  <= 1'b0;
      walk_closing_r <= 1'b0;
      walk_fiber_r   <= '0;
      walk_sensor_r  <= '0;
    end else if (i_walk) begin
      walk_active_r  <= start_mask != '0;
      walk_second_r  <= 1'b0;
      walk_closing_r <= 1'b0;
      walk_fiber_r   <= end_fiber(start_mask, 1'b0);
      walk_sensor_r  <= '0;
    end else if (walk_active_r) begin
      walk_second_r <= !walk_second_r;
      if (request) begin
        walk_closing_r <= request_walk_end;
        if (request_fiber_end) begin
          walk_fiber_r  <= end_fiber(request_next_fibers, 1'b0);
          walk_sensor_r <= '0;
        end else begin
          walk_sensor_r <= walk_sensor_r + 1'b1;
        end
      end else if (walk_closing_r) begin
        walk_active_r <= 1'b0;
      end
    end
  end

  assign o_sensor_read = request;
  assign o_sensor_addr = {walk_fiber_r, walk_sensor_r};
  assign o_walk_busy   = walk_active_r;

  // requests in flight to the sensor table
  logic [TABLE_READ_LATENCY-1:0]              table_valid_r;
  logic [TABLE_READ_LATENCY-1:0][FIBER_W-1:0] table_fiber_r;
  logic [TABLE_READ_LATENCY-1:0]              table_fiber_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_valid_r <= '0;
    end else begin
      table_valid_r <= {table_valid_r[TABLE_READ_LATENCY-2:0], request};
    end
  end

  always_ff @(posedge i_clk) begin
    table_fiber_r <= {table_fiber_r[TABLE_READ_LATENCY-2:0], walk_fiber_r};
    table_fiber_end_r <= {table_fiber_end_r[TABLE_READ_LATENCY-2:0], request_fiber_end};
  end

  // table entry, checked against the mark count of its fiber
  logic                   table_valid;
  logic [    FIBER_W-1:0] table_fiber;
  logic [     MARK_W-1:0] table_marks;
  logic                   table_ok;
  logic                   entry_valid_r;
  logic                   entry_ok_r;
  logic                   entry_fiber_end_r;
  logic [    FIBER_W-1:0] entry_fiber_r;
  logic [REFLECTOR_W-1:0] entry_first_r;
  logic [REFLECTOR_W-1:0] entry_second_r;

  assign table_valid = table_valid_r[TABLE_READ_LATENCY-1];
  assign table_fiber = table_fiber_r[TABLE_READ_LATENCY-1];
  assign table_marks = marks_r[table_fiber];
  assign table_ok = (MARK_W'(i_sensor_data.first) < table_marks)
                 && (MARK_W'(i_sensor_data.second) < table_marks);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
    end else begin
      entry_valid_r <= table_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_valid) begin
      entry_ok_r <= table_ok;
      entry_fiber_end_r <= table_fiber_end_r[TABLE_READ_LATENCY-1];
      entry_fiber_r <= table_fiber;
      entry_first_r <= i_sensor_data.first;
      entry_second_r <= i_sensor_data.second;
    end
  end

  // slots of two clocks, from the first store read to the vectoring path
  logic [SLOT_STAGES:0] slot_valid;
  logic [SLOT_STAGES:0] slot_ok;
  logic [SLOT_STAGES:0] slot_fiber_end;
  logic [SLOT_STAGES:1] slot_valid_r;
  logic [SLOT_STAGES:1] slot_ok_r;
  logic [SLOT_STAGES:1] slot_fiber_end_r;

  assign slot_valid = {slot_valid_r, entry_valid_r};
  assign slot_ok = {slot_ok_r, entry_ok_r};
  assign slot_fiber_end = {slot_fiber_end_r, entry_fiber_end_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= slot_valid[SLOT_STAGES-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    slot_ok_r <= slot_ok[SLOT_STAGES-1:0];
    slot_fiber_end_r <= slot_fiber_end[SLOT_STAGES-1:0];
  end

  // reflector store: FIRST in the first clock of a slot, SECOND in the next
  logic                    read_first;
  logic                    read_second;
  logic                    store_en;
  logic [STORE_ADDR_W-1:0] store_addr;
  logic [     ENTRY_W-1:0] stored;

  assign read_first = slot_valid[0] && slot_ok[0];
  assign read_second = slot_valid[1] && slot_ok[1];
  assign store_en = norm_valid || read_first || read_second;

  always_comb begin
    if (norm_valid) begin
      store_addr = norm_addr;
    end else if (read_second) begin
      store_addr = {entry_fiber_r, entry_second_r};
    end else begin
      store_addr = {entry_fiber_r, entry_first_r};
    end
  end

  mth_ram_sp #(
      .WORDS(STORE_WORDS),
      .WIDTH(ENTRY_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_en   (store_en),
      .i_we   (norm_valid),
      .i_addr (store_addr),
      .i_wdata({norm_shift, norm_im, norm_re}),
      .o_rdata(stored)
  );

  logic signed [ NORM_W-1:0] stored_re;
  logic signed [ NORM_W-1:0] stored_im;
  logic        [SHIFT_W-1:0] stored_shift;

  assign {stored_shift, stored_im, stored_re} = stored;

  // conjugate product, real part first, imaginary part next
  logic signed [   NORM_W-1:0] first_re_r;
  logic signed [   NORM_W-1:0] first_im_r;
  logic        [  SHIFT_W-1:0] first_shift_r;
  logic signed [   NORM_W-1:0] second_re_r;
  logic signed [   NORM_W-1:0] second_im_r;
  logic signed [   NORM_W-1:0] second_re;
  logic signed [   NORM_W-1:0] second_im;
  logic                        multiply_real;
  logic                        multiply_imag;
  logic signed [   QUAD_W-1:0] quad_re;
  logic signed [   QUAD_W-1:0] quad_im;
  logic        [EXP_W_SUM-1:0] quad_exp;
  logic                        quad_valid;
  logic        [          1:0] quad_flags;

  assign multiply_real = slot_valid[3];
  assign multiply_imag = slot_valid[4];

  always_ff @(posedge i_clk) begin
    if (slot_valid[2]) begin
      first_re_r <= stored_re;
      first_im_r <= stored_im;
      first_shift_r <= stored_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (multiply_real) begin
      second_re_r <= stored_re;
      second_im_r <= stored_im;
    end
  end

  // SECOND comes straight from the store output first, then from its copy
  assign second_re = multiply_imag ? second_re_r : stored_re;
  assign second_im = multiply_imag ? second_im_r : stored_im;

  mth_phase_product #(
      .SHIFT_W(SHIFT_W),
      .EXP_W_SUM(EXP_W_SUM),
      .QUAD_W(QUAD_W)
  ) u_product (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_real(multiply_real),
      .i_imag(multiply_imag),
      .i_close(slot_valid[5]),
      .i_first_re(first_re_r),
      .i_first_im(first_im_r),
      .i_first_shift(first_shift_r),
      .i_second_re(second_re),
      .i_second_im(second_im),
      .i_second_shift(stored_shift),
      .o_re(quad_re),
      .o_im(quad_im),
      .o_exp(quad_exp)
  );

  assign quad_valid = slot_valid[SLOT_STAGES];
  assign quad_flags = {!slot_ok[SLOT_STAGES], slot_fiber_end[SLOT_STAGES]};

  // phase, magnitude and fade on the vectoring path of D
  logic               vector_valid;
  logic [        1:0] vector_flags;
  logic               vector_invalid;
  logic               vector_fiber_end;
  logic [PHASE_W-1:0] vector_phase;
  logic [  MAG_W-1:0] vector_mag;
  logic               vector_fade;

  mth_phase_vector #(
      .FLAG_W (2),
      .LATENCY(VECTOR_CLOCKS)
  ) u_vector (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(quad_valid),
      .i_re(quad_re),
      .i_im(quad_im),
      .i_exp(quad_exp),
      .i_flags(quad_flags),
      .i_fade_threshold(ctx_r.fade_threshold),
      .o_valid(vector_valid),
      .o_flags(vector_flags),
      .o_phase(vector_phase),
      .o_mag(vector_mag),
      .o_fade(vector_fade)
  );

  assign {vector_invalid, vector_fiber_end} = vector_flags;

  // sensor index of the output, counted again on the output side
  logic                 out_first_r;
  logic [  FIBER_W-1:0] out_fiber_r;
  logic [ SENSOR_W-1:0] out_sensor_r;
  logic [FIBER_MAX-1:0] out_next_fibers;

  assign out_next_fibers = fibers_above(fiber_mask_r, out_fiber_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_first_r  <= 1'b0;
      out_fiber_r  <= '0;
      out_sensor_r <= '0;
    end else if (i_walk) begin
      out_first_r  <= 1'b1;
      out_fiber_r  <= end_fiber(start_mask, 1'b0);
      out_sensor_r <= '0;
    end else if (vector_valid) begin
      out_first_r <= 1'b0;
      if (vector_fiber_end) begin
        out_fiber_r  <= end_fiber(out_next_fibers, 1'b0);
        out_sensor_r <= '0;
      end else begin
        out_sensor_r <= out_sensor_r + 1'b1;
      end
    end
  end

  assign o_valid   = vector_valid;
  assign o_first   = vector_valid && out_first_r;
  assign o_last    = vector_valid && vector_fiber_end && (out_next_fibers == '0);
  assign o_phase   = vector_invalid ? '0 : vector_phase;
  assign o_mag     = vector_invalid ? '0 : vector_mag;
  assign o_fade    = vector_invalid || vector_fade;
  assign o_ctx     = ctx_r;
  assign o_index   = {out_fiber_r, out_sensor_r};
  assign o_invalid = vector_valid && vector_invalid;

  logic unused_inputs;
  assign unused_inputs = ^{i_lane[LANE_W-1:FIBER_W], norm_lift};

`ifndef SYNTHESIS
  // terms are registered first since the simulator samples input terms late
  logic                                     sum_in_walk_r;
  logic                                     write_meets_read_r;
  logic                                     walk_in_walk_r;
  logic                                     slot_overlap_r;
  logic [FIBER_MAX-1:0]                     count_changed_r;
  logic [FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] count_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_in_walk_r <= 1'b0;
      write_meets_read_r <= 1'b0;
      walk_in_walk_r <= 1'b0;
      slot_overlap_r <= 1'b0;
      count_changed_r <= '0;
    end else begin
      sum_in_walk_r <= i_valid && (walk_active_r || i_walk);
      write_meets_read_r <= norm_valid && (read_first || read_second);
      walk_in_walk_r <= i_walk && walk_active_r;
      slot_overlap_r <= slot_valid[0] && slot_valid[1];
      for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
        count_changed_r[fiber] <= walk_active_r && fiber_mask_r[fiber]
                                  && (i_sensor_count[fiber] != count_before_r[fiber]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    count_before_r <= i_sensor_count;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sum_in_walk_r)
  else $error("mth_phase_s: reflector sum during a walk");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_meets_read_r)
  else $error("mth_phase_s: store write meets a walk read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_in_walk_r)
  else $error("mth_phase_s: walk while the previous one requests sensors");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_overlap_r)
  else $error("mth_phase_s: sensor slots overlap on the store");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_changed_r == '0)
  else $error("mth_phase_s: sensor count changed during its walk");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_lane < LANE_W'(FIBER_MAX))
  else $error("mth_phase_s: reflector sum of no fiber");

  for (genvar fiber = 0; fiber < FIBER_MAX; fiber++) begin : g_fiber_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_walk |-> i_marks[fiber] <= MARK_W'(REFLECTOR_MAX))
    else $error("mth_phase_s: mark count of fiber %0d beyond the reflectors", fiber);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_sensor_count[fiber] <= SENSOR_COUNT_W'(SENSOR_MAX))
    else $error("mth_phase_s: sensor count of fiber %0d beyond the table", fiber);
  end

  // an output leaves exactly LATENCY clocks after its table request
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], request};
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1])
  else $error("mth_phase_s: latency differs from %0d", LATENCY);

  // cover points, registered first since the simulator samples input terms late
  logic cover_invalid_r;
  logic cover_fiber_change_r;
  logic cover_every_clock_r;
  logic cover_empty_walk_r;
  logic write_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_before_r <= 1'b0;
      cover_invalid_r <= 1'b0;
      cover_fiber_change_r <= 1'b0;
      cover_every_clock_r <= 1'b0;
      cover_empty_walk_r <= 1'b0;
    end else begin
      write_before_r <= norm_valid;
      cover_invalid_r <= o_invalid;
      cover_fiber_change_r <= o_valid && vector_fiber_end && !o_last;
      cover_every_clock_r <= norm_valid && write_before_r;
      cover_empty_walk_r <= i_walk && (start_mask == '0);
    end
  end

  cover_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_invalid_r);
  cover_fiber_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_fiber_change_r);
  cover_every_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_every_clock_r);
  cover_empty_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_empty_walk_r);
`endif

endmodule

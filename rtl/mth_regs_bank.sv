module mth_regs_bank
  import mth_pkg::*;
  import mth_regs_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768,
    parameter int MAX_CODE_LOG2 = CODE_LOG2_MAX,
    parameter int CAUSE_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // host writes
    input logic                   i_write_go,
    input logic                   i_write_error,
    input logic [WORD_ADDR_W-1:0] i_waddr,
    input logic [ CSR_DATA_W-1:0] i_wdata,
    input logic                   i_staging_write,
    input logic                   i_tail_write,
    input logic                   i_check_input_write,
    input logic                   i_enable_rise,

    // check inputs outside the bank
    input logic [  TICKS_W-1:0]                     i_grid_period,
    input logic [         15:0]                     i_slot_pages,
    input logic [FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,

    // launches and drain
    input logic              i_pair_boundary,
    input logic              i_running,
    input logic              i_launch,
    input logic [SHOT_W-1:0] i_launch_shot,
    input logic              i_shot_done,
    input logic [SHOT_W-1:0] i_shot_done_num,

    // banks and commit state
    output cfg_t                 o_staged,
    output cfg_t                 o_active,
    output logic                 o_pending,
    output logic                 o_error,
    output logic [  CAUSE_W-1:0] o_cause,
    output logic [FIBER_MAX-1:0] o_replaced_fibers,
    output logic                 o_commit_wait,
    output logic                 o_apply
);

  localparam int CHECK_CLOCKS = 3;

  cfg_t                 staged_r;
  cfg_t                 active_r;
  logic                 pending_r;
  logic [FIBER_MAX-1:0] replaced_fibers_r;
  logic                 error_r;
  logic [  CAUSE_W-1:0] cause_r;
  logic [          1:0] check_wait_r;
  logic                 apply_wait_r;
  logic                 draining_r;
  logic                 drain_idle_r;
  logic [   SHOT_W-1:0] drain_shot_r;
  logic                 launched_r;
  logic [   SHOT_W-1:0] launched_shot_r;
  logic                 done_r;
  logic [   SHOT_W-1:0] done_shot_r;
  logic                 commit_request;
  logic                 staging_write;
  logic                 waddr_tail;

  assign staging_write = i_staging_write;
  assign waddr_tail = i_tail_write;
  assign commit_request = (i_waddr == ADDR_COMMIT) && i_wdata[0] && !pending_r;

  // commit checks
  logic               check_fail_r;
  logic [CAUSE_W-1:0] check_cause_r;

  mth_regs_check #(
      .VARIANT(VARIANT),
      .MAX_BINS(MAX_BINS),
      .MAX_CODE_LOG2(MAX_CODE_LOG2)
  ) u_check (
      .i_clk(i_clk),
      .i_staged(staged_r),
      .i_grid_period(i_grid_period),
      .i_slot_pages(i_slot_pages),
      .i_sensor_count(i_sensor_count),
      .o_fail(check_fail_r),
      .o_cause(check_cause_r)
  );

  // apply and drain
  logic              apply;
  logic              drain_end;
  logic [SHOT_W-1:0] done_ahead;
  logic              layout_changed;
  logic              launched_any;
  logic [SHOT_W-1:0] launched_last;
  logic              done_any;
  logic [SHOT_W-1:0] done_last;

  assign apply = apply_wait_r && (!i_running || i_pair_boundary);
  // the done of the drain shot or of any later one ends the drain
  assign done_ahead = i_shot_done_num - drain_shot_r;
  assign drain_end = draining_r && (drain_idle_r || (i_shot_done && !done_ahead[SHOT_W-1]));
  // with M above 1 the accumulator of an output holds the boxcar in increment
  // mode, so a change of ACCUMULATE must re-initialize
  assign layout_changed = (staged_r.bin_count != active_r.bin_count)
      || (staged_r.bin_offset != active_r.bin_offset) || (staged_r.gauge != active_r.gauge)
      || (staged_r.fiber_enable != active_r.fiber_enable)
      || (staged_r.decimate_pairs != active_r.decimate_pairs)
      || (staged_r.decimate_bins != active_r.decimate_bins)
      || ((staged_r.accumulate != active_r.accumulate)
          && (staged_r.decimate_pairs > DECIMATE_PAIRS_W'(1)));
  assign launched_any = launched_r || i_launch;
  assign launched_last = i_launch ? i_launch_shot : launched_shot_r;
  assign done_any = done_r || i_shot_done;
  assign done_last = i_shot_done ? i_shot_done_num : done_shot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launched_r <= 1'b0;
      done_r <= 1'b0;
      draining_r <= 1'b0;
      apply_wait_r <= 1'b0;
      active_r <= bank_reset(VARIANT);
    end else begin
      launched_r <= launched_any;
      done_r <= done_any;
      if (apply) begin
        active_r <= staged_r;
        active_r.epoch <= active_r.epoch + 1'b1;
        active_r.layout_epoch <= active_r.layout_epoch + EPOCH_W'(layout_changed || i_enable_rise);
        apply_wait_r <= 1'b0;
        draining_r <= 1'b1;
      end else begin
        if (i_enable_rise) begin
          active_r.layout_epoch <= active_r.layout_epoch + 1'b1;
        end
        if (drain_end) begin
          draining_r <= 1'b0;
        end
        if (i_write_go && commit_request && !check_fail_r) begin
          apply_wait_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      launched_shot_r <= i_launch_shot;
    end
    if (i_shot_done) begin
      done_shot_r <= i_shot_done_num;
    end
    if (apply) begin
      drain_shot_r <= launched_last;
      drain_idle_r <= !launched_any || (done_any && (done_last == launched_last));
    end
  end

  // staging writes and commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      replaced_fibers_r <= '0;
      error_r <= 1'b0;
      cause_r <= '0;
      staged_r <= bank_reset(VARIANT);
      check_wait_r <= 2'(CHECK_CLOCKS);
    end else begin
      if (check_wait_r != '0) begin
        check_wait_r <= check_wait_r - 1'b1;
      end
      if (drain_end) begin
        pending_r <= 1'b0;
      end
      if (i_write_go && !i_write_error) begin
        if (i_check_input_write) begin
          check_wait_r <= 2'(CHECK_CLOCKS);
        end
        if (waddr_tail) begin
          staged_r <= bank_tail_write(staged_r, 2'(i_waddr - ADDR_STAGING_TAIL), i_wdata);
        end else if (staging_write) begin
          staged_r <= bank_write(staged_r, 4'(i_waddr - ADDR_STAGING), i_wdata);
        end
        if (commit_request) begin
          pending_r <= !check_fail_r;
          replaced_fibers_r <= active_r.fiber_enable;
          error_r <= check_fail_r;
          if (check_fail_r) begin
            cause_r <= check_cause_r;
          end
        end
      end
    end
  end

  // a commit waits for the check pipeline to see the latest staging write
  assign o_commit_wait = commit_request && (check_wait_r != '0);
  assign o_staged = staged_r;
  assign o_active = active_r;
  assign o_pending = pending_r;
  assign o_error = error_r;
  assign o_cause = cause_r;
  assign o_replaced_fibers = replaced_fibers_r;
  assign o_apply = apply;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_wait_r |-> pending_r)
  else $error("mth_regs_bank: apply waiting without pending");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) draining_r |-> pending_r)
  else $error("mth_regs_bank: drain without pending");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      active_r
  ) |-> $past(
      apply
  ) || $past(
      i_enable_rise
  ) || !$past(
      i_rst_n
  ))
  else $error("mth_regs_bank: active bank changed outside an apply");

  // the active bank only ever takes a bank that passed checks 13 and 14
  localparam bit HAS_TABLES = VARIANT == VARIANT_S;

  logic active_pairs_ok;
  logic active_bins_ok;
  logic active_group_fits;
  logic active_decimation_ok;
  logic decimation_changed;

  assign active_pairs_ok = (active_r.decimate_pairs != '0)
      && (active_r.decimate_pairs <= DECIMATE_PAIRS_W'(DECIMATE_PAIRS_MAX));
  assign active_bins_ok = $onehot(active_r.decimate_bins);
  assign active_group_fits = HAS_TABLES ? (active_r.decimate_bins == DECIMATE_BINS_W'(1))
      : (active_r.bin_count >= BIN_W'(active_r.gauge) + BIN_W'(active_r.decimate_bins));
  assign active_decimation_ok = active_pairs_ok && active_bins_ok && active_group_fits;
  assign decimation_changed = (staged_r.decimate_pairs != active_r.decimate_pairs)
      || (staged_r.decimate_bins != active_r.decimate_bins);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_decimation_ok)
  else $error("mth_regs_bank: active bank holds a decimation that no commit accepts");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply && decimation_changed |=>
      active_r.layout_epoch == $past(
      active_r.layout_epoch
  ) + 1'b1)
  else $error("mth_regs_bank: decimation changed without a new layout epoch");

  // cover points, registered first since the simulator samples input terms late
  logic cover_commit_at_boundary_r;
  logic cover_commit_while_stopped_r;
  logic cover_commit_refused_r;
  logic cover_commit_meets_boundary_r;
  logic cover_drain_by_shot_done_r;
  logic cover_staging_write_refused_r;
  logic cover_enable_meets_apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_commit_at_boundary_r <= 1'b0;
      cover_commit_while_stopped_r <= 1'b0;
      cover_commit_refused_r <= 1'b0;
      cover_commit_meets_boundary_r <= 1'b0;
      cover_drain_by_shot_done_r <= 1'b0;
      cover_staging_write_refused_r <= 1'b0;
      cover_enable_meets_apply_r <= 1'b0;
    end else begin
      cover_commit_at_boundary_r <= apply && i_running && i_pair_boundary;
      cover_commit_while_stopped_r <= apply && !i_running;
      cover_commit_refused_r <= i_write_go && commit_request && check_fail_r;
      cover_commit_meets_boundary_r <= i_write_go && commit_request && !check_fail_r && i_running && i_pair_boundary;
      cover_drain_by_shot_done_r <= drain_end && !drain_idle_r;
      cover_staging_write_refused_r <= i_write_go && staging_write && pending_r;
      cover_enable_meets_apply_r <= i_enable_rise && apply;
    end
  end

  cover_commit_at_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_at_boundary_r);
  cover_commit_while_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_while_stopped_r);
  cover_commit_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_refused_r);
  cover_commit_meets_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_commit_meets_boundary_r);
  cover_drain_by_shot_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drain_by_shot_done_r);
  cover_staging_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_staging_write_refused_r);
  cover_enable_meets_apply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_enable_meets_apply_r);
`endif

endmodule

module mth_dma_frame
  import mth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame stream, taken from the header of an accepted frame
    input logic                 i_start,
    input logic                 i_header_valid,
    input header_t              i_header,
    input logic    [SHOT_W-1:0] i_header_shot,
    input logic                 i_valid,
    input logic                 i_first,
    input logic                 i_last,
    input logic    [WORD_W-1:0] i_word,

    // verdict of the laser correction, held from one pair to the next
    input logic                  i_trailer_valid,
    input logic     [SHOT_W-1:0] i_trailer_shot,
    input trailer_t              i_trailer,

    output logic o_idle,
    output logic o_overflow,

    // frame bursts
    output logic o_burst_ready,
    output logic o_raised_all,
    input  logic i_raise,

    // beats towards the W channel
    output logic                  o_beat_valid,
    output logic [MEM_DATA_W-1:0] o_beat,
    output logic                  o_beat_last,
    input  logic                  i_beat_ready
);

  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int FIFO_BEATS = 128;
  localparam int FIFO_ADDR_W = $clog2(FIFO_BEATS);
  localparam int FIFO_PTR_W = FIFO_ADDR_W + 1;
  localparam int PREFETCH_DEPTH = 3;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  typedef enum logic [2:0] {
    INTAKE_IDLE,
    INTAKE_HEADER,
    INTAKE_BODY,
    INTAKE_PAD,
    INTAKE_DISCARD,
    INTAKE_TRAILER,
    INTAKE_SPAN
  } intake_e;

  // frame intake
  intake_e                                             intake_r;
  intake_e                                             intake_nxt;
  logic     [        HEADER_BEATS-1:0][MEM_DATA_W-1:0] header_r;
  logic     [$clog2(HEADER_BEATS)-1:0]                 header_beat_r;
  logic                                                body_empty_r;
  logic     [              WORD_W-1:0]                 word_low_r;
  logic                                                word_half_r;
  logic     [              SHOT_W-1:0]                 frame_shot_r;
  logic                                                verdict_match_r;
  trailer_t                                            verdict_r;
  logic                                                two_trailers_r;
  logic     [        SPAN_PAIRS_W-1:0]                 span_pairs_r;
  trailer_t                                            trailer_first;
  span_t                                               trailer_span;
  logic                                                beat_request;
  logic     [          MEM_DATA_W-1:0]                 beat;
  logic                                                beat_write;
  logic                                                overflow;
  logic                                                burst_filled;

  // verdict sums of the span
  logic                                                header_close;
  logic                                                pending_close;
  logic                                                span_close;
  logic                                                pending_r;
  logic     [              SHOT_W-1:0]                 pending_shot_r;
  logic                                                span_closed_r;
  logic                                                span_degraded_r;
  logic                                                span_degraded_nxt;
  logic                                                span_lock_lost_r;
  logic                                                span_lock_lost_nxt;
  logic     [        LASER_SKIP_W-1:0]                 span_skipped_a_r;
  logic     [        LASER_SKIP_W-1:0]                 span_skipped_a_nxt;
  logic     [        LASER_SKIP_W-1:0]                 span_skipped_b_r;
  logic     [        LASER_SKIP_W-1:0]                 span_skipped_b_nxt;
  logic     [        SPAN_COUNT_W-1:0]                 span_applied_pairs_r;
  logic     [        SPAN_COUNT_W-1:0]                 span_applied_pairs_nxt;
  logic     [        SPAN_COUNT_W-1:0]                 span_degraded_pairs_r;
  logic     [        SPAN_COUNT_W-1:0]                 span_degraded_pairs_nxt;

  // fifo pointers, all counted in beats
  logic     [          FIFO_PTR_W-1:0]                 write_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 write_ptr_nxt;
  logic     [          FIFO_PTR_W-1:0]                 issue_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 issue_ptr_nxt;
  logic     [          FIFO_PTR_W-1:0]                 read_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 unissued;
  logic     [          FIFO_PTR_W-1:0]                 used;
  logic                                                fifo_full;

  // fifo store and prefetch
  logic                                                read_due;
  logic                                                read_go;
  logic     [                     1:0]                 read_pending_r;
  logic     [         FIFO_ADDR_W-1:0]                 ram_addr;
  logic     [          MEM_DATA_W-1:0]                 ram_rdata;
  logic                                                prefetch_ready;
  logic                                                prefetch_valid;
  logic     [          MEM_DATA_W-1:0]                 prefetch_data;
  logic     [    PREFETCH_COUNT_W-1:0]                 prefetch_count;
  logic                                                beat_take;
  logic     [              BEAT_W-1:0]                 beat_count_r;

  // beat source
  always_comb begin
    beat_request = 1'b0;
    beat = '0;
    case (intake_r)
      INTAKE_HEADER: begin
        beat_request = 1'b1;
        beat = header_r[0];
      end
      INTAKE_BODY: begin
        beat_request = i_valid && word_half_r;
        beat = {i_word, word_low_r};
      end
      INTAKE_TRAILER: begin
        beat_request = verdict_match_r;
        if (word_half_r) begin
          beat = {trailer_first, word_low_r};
        end else if (two_trailers_r) begin
          beat = {trailer_span, trailer_first};
        end else begin
          beat = {{WORD_W{1'b0}}, trailer_first};
        end
      end
      INTAKE_SPAN: begin
        beat_request = 1'b1;
        beat = {{WORD_W{1'b0}}, trailer_span};
      end
      // zero beats give way to the W channel, because after a stall the fifo
      // can still hold most of four bursts when the body ends
      INTAKE_PAD: begin
        beat_request = !read_due;
      end
      default: begin
      end
    endcase
  end

  assign used = write_ptr_r - read_ptr_r;
  assign fifo_full = (used == FIFO_PTR_W'(FIFO_BEATS));
  assign beat_write = beat_request && !fifo_full;
  assign overflow = beat_request && fifo_full;
  assign burst_filled = (write_ptr_r[BEAT_W-1:0] == BEAT_W'(BURST_BEATS - 1));

  // intake sequence
  always_comb begin
    intake_nxt = intake_r;
    case (intake_r)
      INTAKE_IDLE: begin
        if (i_start) begin
          intake_nxt = INTAKE_HEADER;
        end
      end
      INTAKE_HEADER: begin
        if (overflow) begin
          intake_nxt = body_empty_r ? INTAKE_IDLE : INTAKE_DISCARD;
        end else if (header_beat_r == '1) begin
          intake_nxt = body_empty_r ? INTAKE_TRAILER : INTAKE_BODY;
        end
      end
      INTAKE_BODY: begin
        if (i_valid && i_last) begin
          intake_nxt = overflow ? INTAKE_IDLE : INTAKE_TRAILER;
        end else if (overflow) begin
          intake_nxt = INTAKE_DISCARD;
        end
      end
      // an odd body puts the second trailer word in a beat of its own
      INTAKE_TRAILER: begin
        if (overflow) begin
          intake_nxt = INTAKE_IDLE;
        end else if (beat_write && two_trailers_r && word_half_r) begin
          intake_nxt = INTAKE_SPAN;
        end else if (beat_write && burst_filled) begin
          intake_nxt = INTAKE_IDLE;
        end else if (beat_write) begin
          intake_nxt = INTAKE_PAD;
        end
      end
      INTAKE_SPAN: begin
        if (overflow || (beat_write && burst_filled)) begin
          intake_nxt = INTAKE_IDLE;
        end else if (beat_write) begin
          intake_nxt = INTAKE_PAD;
        end
      end
      INTAKE_PAD: begin
        if (overflow || (beat_write && burst_filled)) begin
          intake_nxt = INTAKE_IDLE;
        end
      end
      INTAKE_DISCARD: begin
        if (i_valid && i_last) begin
          intake_nxt = INTAKE_IDLE;
        end
      end
      default: begin
        intake_nxt = INTAKE_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_r <= INTAKE_IDLE;
      header_beat_r <= '0;
      word_half_r <= 1'b0;
    end else begin
      intake_r <= intake_nxt;
      if (i_start) begin
        header_beat_r <= '0;
      end else if (intake_r == INTAKE_HEADER) begin
        header_beat_r <= header_beat_r + 1'b1;
      end
      // an odd body leaves its last word in the low half, for the trailer
      if (intake_nxt != INTAKE_BODY && intake_nxt != INTAKE_TRAILER) begin
        word_half_r <= 1'b0;
      end else if (intake_r == INTAKE_BODY && i_valid) begin
        word_half_r <= !word_half_r;
      end
    end
  end

  // header beats leave from the low end
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      header_r <= {
        i_header.phasor_im,
        i_header.phasor_re,
        i_header.phase_b,
        i_header.phase_a,
        i_header.layout_epoch,
        i_header.epoch,
        i_header.held_delay,
        i_header.freq,
        i_header.launch_time.seconds,
        i_header.launch_time.ticks,
        i_header.flags,
        i_header.outputs,
        i_header.pair
      };
      body_empty_r <= (i_header.outputs == '0);
      frame_shot_r <= i_header_shot;
      two_trailers_r <= i_header.flags[FLAG_TWO_TRAILERS];
      span_pairs_r <= i_header.span_pairs;
    end else if (intake_r == INTAKE_HEADER) begin
      header_r <= header_r >> MEM_DATA_W;
    end
    if (intake_r == INTAKE_BODY && i_valid && !word_half_r) begin
      word_low_r <= i_word;
    end
  end

  // the shot and the verdict are registered together to keep a match with
  // its own word. The held verdict is matched rather than a new one awaited,
  // because with few bins the verdict can come ahead of the header.
  always_ff @(posedge i_clk) begin
    verdict_match_r <= (i_trailer_shot == frame_shot_r);
    verdict_r <= i_trailer;
  end

  // Every header closes the span at the verdict of its own B, whether its
  // frame is taken or not. The sums of a closed span stay in place for the
  // trailer and restart with the next verdict, which the grid keeps at least
  // a period behind, so one set of sums serves both.
  assign header_close = i_header_valid && (i_trailer_shot == i_header_shot);
  assign pending_close = pending_r && i_trailer_valid && (i_trailer_shot == pending_shot_r);
  assign span_close = header_close || pending_close;

  function automatic logic [LASER_SKIP_W-1:0] skip_sum(logic [LASER_SKIP_W-1:0] sum,
                                                       logic [LASER_SKIP_W-1:0] skipped);
    logic [LASER_SKIP_W:0] total;
    total = {1'b0, sum} + {1'b0, skipped};
    return total[LASER_SKIP_W] ? '1 : total[LASER_SKIP_W-1:0];
  endfunction

  function automatic logic [SPAN_COUNT_W-1:0] count_step(logic [SPAN_COUNT_W-1:0] count,
                                                         logic step);
    return (step && (count != '1)) ? count + 1'b1 : count;
  endfunction

  always_comb begin
    span_degraded_nxt = span_degraded_r;
    span_lock_lost_nxt = span_lock_lost_r;
    span_skipped_a_nxt = span_skipped_a_r;
    span_skipped_b_nxt = span_skipped_b_r;
    span_applied_pairs_nxt = span_applied_pairs_r;
    span_degraded_pairs_nxt = span_degraded_pairs_r;
    if (i_trailer_valid) begin
      span_degraded_nxt = (span_degraded_r && !span_closed_r) || i_trailer.degraded;
      span_lock_lost_nxt = (span_lock_lost_r && !span_closed_r) || i_trailer.lock_lost;
      span_skipped_a_nxt = skip_sum(span_closed_r ? '0 : span_skipped_a_r, i_trailer.skipped_a);
      span_skipped_b_nxt = skip_sum(span_closed_r ? '0 : span_skipped_b_r, i_trailer.skipped_b);
      span_applied_pairs_nxt =
          count_step(span_closed_r ? '0 : span_applied_pairs_r, i_trailer.applied);
      span_degraded_pairs_nxt =
          count_step(span_closed_r ? '0 : span_degraded_pairs_r, i_trailer.degraded);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      span_closed_r <= 1'b0;
      span_degraded_r <= 1'b0;
      span_lock_lost_r <= 1'b0;
      span_skipped_a_r <= '0;
      span_skipped_b_r <= '0;
      span_applied_pairs_r <= '0;
      span_degraded_pairs_r <= '0;
    end else begin
      if (i_header_valid) begin
        pending_r <= !header_close;
      end else if (pending_close) begin
        pending_r <= 1'b0;
      end
      if (span_close) begin
        span_closed_r <= 1'b1;
      end else if (i_trailer_valid) begin
        span_closed_r <= 1'b0;
      end
      span_degraded_r <= span_degraded_nxt;
      span_lock_lost_r <= span_lock_lost_nxt;
      span_skipped_a_r <= span_skipped_a_nxt;
      span_skipped_b_r <= span_skipped_b_nxt;
      span_applied_pairs_r <= span_applied_pairs_nxt;
      span_degraded_pairs_r <= span_degraded_pairs_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_header_valid) begin
      pending_shot_r <= i_header_shot;
    end
  end

  // trailer words
  always_comb begin
    trailer_first = verdict_r;
    if (two_trailers_r) begin
      trailer_first.reserved  = '0;
      trailer_first.skipped_b = span_skipped_b_r;
      trailer_first.skipped_a = span_skipped_a_r;
      trailer_first.lock_lost = span_lock_lost_r;
      trailer_first.degraded  = span_degraded_r;
    end
  end

  assign trailer_span.degraded_pairs = span_degraded_pairs_r;
  assign trailer_span.applied_pairs = span_applied_pairs_r;
  assign trailer_span.pairs = span_pairs_r;

  // a frame burst is raised once its data are all in the fifo
  assign unissued = write_ptr_r - issue_ptr_r;
  assign issue_ptr_nxt = i_raise ? issue_ptr_r + FIFO_PTR_W'(BURST_BEATS) : issue_ptr_r;

  // a drop in mid-frame rewinds to the first burst not yet raised
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    if (overflow) begin
      write_ptr_nxt = issue_ptr_nxt;
    end else if (beat_write) begin
      write_ptr_nxt = write_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      issue_ptr_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      issue_ptr_r <= issue_ptr_nxt;
    end
  end

  // fifo store on one port: a beat write takes the port, reads use the other
  // clocks, and only a padding beat waits for a clock without a read
  assign read_due = (read_ptr_r != issue_ptr_r)
                    && ((32'(prefetch_count) - 32'(beat_take) + 32'(read_pending_r[0])
                         + 32'(read_pending_r[1])) < PREFETCH_DEPTH);
  assign read_go = !beat_write && read_due;
  assign ram_addr = beat_write ? write_ptr_r[FIFO_ADDR_W-1:0] : read_ptr_r[FIFO_ADDR_W-1:0];

  mth_ram_sp #(
      .WORDS(FIFO_BEATS),
      .WIDTH(MEM_DATA_W)
  ) u_fifo_ram (
      .i_clk  (i_clk),
      .i_en   (beat_write || read_go),
      .i_we   (beat_write),
      .i_addr (ram_addr),
      .i_wdata(beat),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r <= '0;
      read_pending_r <= '0;
    end else begin
      if (read_go) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      read_pending_r <= {read_pending_r[0], read_go};
    end
  end

  // prefetch, counting the beat that leaves in this clock, so that three
  // beats keep the channel at one beat per clock
  mth_fifo #(
      .WIDTH(MEM_DATA_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pending_r[1]),
      .o_ready(prefetch_ready),
      .i_data (ram_rdata),
      .o_valid(prefetch_valid),
      .i_ready(i_beat_ready),
      .o_data (prefetch_data),
      .o_count(prefetch_count)
  );

  assign beat_take = prefetch_valid && i_beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
    end else if (beat_take) begin
      beat_count_r <= beat_count_r + 1'b1;
    end
  end

  assign o_idle = (intake_r == INTAKE_IDLE);
  assign o_overflow = overflow;
  assign o_burst_ready = (unissued >= FIFO_PTR_W'(BURST_BEATS));
  assign o_raised_all = (unissued == '0);
  assign o_beat_valid = prefetch_valid;
  assign o_beat = prefetch_data;
  assign o_beat_last = (beat_count_r == '1);

`ifndef SYNTHESIS
  logic [FIFO_PTR_W-1:0] raised_end_r;
  logic                  expect_first;
  logic                  in_body;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_first <= 1'b0;
      in_body <= 1'b0;
    end else if (i_header_valid) begin
      expect_first <= (i_header.outputs != '0);
      in_body <= (i_header.outputs != '0);
    end else if (i_valid) begin
      expect_first <= 1'b0;
      in_body <= !i_last;
    end
  end

  // end of the last raised burst, counted from the raises alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raised_end_r <= '0;
    end else if (i_raise) begin
      raised_end_r <= raised_end_r + FIFO_PTR_W'(BURST_BEATS);
    end
  end

  // reset
  assert property (@(posedge i_clk) i_rst_n && !$past(i_rst_n) |-> !prefetch_valid)
  else $error("mth_dma_frame: beat possible in the clock after reset");

  // fifo, with the raised bursts between the read and write pointers
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= FIFO_PTR_W'(FIFO_BEATS))
  else $error("mth_dma_frame: fifo fill outside 0 to 128 beats");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   FIFO_PTR_W'(issue_ptr_r - read_ptr_r) <= used)
  else $error("mth_dma_frame: fifo pointers out of order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   FIFO_PTR_W'(raised_end_r - read_ptr_r) <= used)
  else $error("mth_dma_frame: raised burst outside the fifo");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_raise |-> o_burst_ready)
  else $error("mth_dma_frame: burst raised before its data are in the fifo");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      overflow && i_rst_n
  ) |-> (write_ptr_r == raised_end_r))
  else $error("mth_dma_frame: rewind short of or past the end of the last raised burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r[1] |-> prefetch_ready)
  else $error("mth_dma_frame: prefetch overrun");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (used == '0))
  else $error("mth_dma_frame: frame starts with beats left in the fifo");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle && i_header_valid)
  else $error("mth_dma_frame: frame start without a header or in a frame");

  // frame stream
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_header_valid |-> !in_body && !(i_valid && !i_last))
  else $error("mth_dma_frame: header in the middle of a frame body");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_body)
  else $error("mth_dma_frame: body word outside a frame body");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (intake_r != INTAKE_HEADER))
  else $error("mth_dma_frame: body word before the header is written");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_first == expect_first))
  else $error("mth_dma_frame: first flag out of place");

  // trailer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (intake_r == INTAKE_TRAILER) && !body_empty_r |-> verdict_match_r)
  else $error("mth_dma_frame: verdict of the B shot not held by its last body word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (intake_r == INTAKE_SPAN) |-> two_trailers_r && !word_half_r)
  else $error("mth_dma_frame: second trailer beat outside a frame of two trailer words");

  // verdict sums
  assert property (@(posedge i_clk) i_rst_n && $past(
      i_rst_n
  ) && !i_trailer_valid |-> $stable(
      i_trailer_shot
  ) && $stable(
      i_trailer
  ))
  else $error("mth_dma_frame: verdict changed without its pulse");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_trailer_valid && pending_r |-> (i_trailer_shot == pending_shot_r))
  else $error("mth_dma_frame: verdict of a later shot before the span closed");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_header_valid |-> !pending_r)
  else $error("mth_dma_frame: header while the previous span waits for its verdict");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (intake_r == INTAKE_TRAILER) && two_trailers_r && verdict_match_r
                   |-> span_closed_r && !pending_r)
  else $error("mth_dma_frame: trailer words of a span not yet closed");

  // cover points, registered first since the simulator samples input terms late
  logic cover_overflow_mid_frame_r;
  logic cover_trailer_waits_r;
  logic cover_trailer_high_r;
  logic cover_span_beat_r;
  logic cover_close_at_header_r;
  logic cover_close_at_verdict_r;
  logic cover_close_refused_r;
  logic cover_skip_saturated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_overflow_mid_frame_r <= 1'b0;
      cover_trailer_waits_r <= 1'b0;
      cover_trailer_high_r <= 1'b0;
      cover_span_beat_r <= 1'b0;
      cover_close_at_header_r <= 1'b0;
      cover_close_at_verdict_r <= 1'b0;
      cover_close_refused_r <= 1'b0;
      cover_skip_saturated_r <= 1'b0;
    end else begin
      cover_overflow_mid_frame_r <= overflow && (intake_r == INTAKE_BODY);
      cover_trailer_waits_r <= (intake_r == INTAKE_TRAILER) && !verdict_match_r;
      cover_trailer_high_r <= (intake_r == INTAKE_TRAILER) && beat_write && word_half_r;
      cover_span_beat_r <= (intake_r == INTAKE_SPAN) && beat_write;
      cover_close_at_header_r <= header_close && i_start && i_header.flags[FLAG_TWO_TRAILERS];
      cover_close_at_verdict_r <= pending_close;
      cover_close_refused_r <= i_header_valid && !i_start && i_header.flags[FLAG_TWO_TRAILERS];
      cover_skip_saturated_r <= i_trailer_valid && !span_closed_r && (span_skipped_a_nxt == '1);
    end
  end

  cover_overflow_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_overflow_mid_frame_r);
  cover_trailer_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_trailer_waits_r);
  cover_trailer_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_trailer_high_r);
  cover_span_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_span_beat_r);
  cover_close_at_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_close_at_header_r);
  cover_close_at_verdict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_close_at_verdict_r);
  cover_close_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_close_refused_r);
  cover_skip_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_skip_saturated_r);
`endif

endmodule

module mth_dma
  import mth_pkg::*;
#(
    parameter int RING_SLOTS_MAX = 65536
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // ring registers
    input  logic [          MEM_ADDR_W-1:0] i_ring_base,
    input  logic [$clog2(RING_SLOTS_MAX):0] i_ring_slots,
    input  logic [                    15:0] i_slot_pages,
    input  logic [$clog2(RING_SLOTS_MAX):0] i_consumer,
    output logic [$clog2(RING_SLOTS_MAX):0] o_producer,
    output logic                            o_idle,

    // frame stream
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

    // event ring registers
    input  logic [   MEM_ADDR_W-1:0] i_event_base,
    input  logic [EVENT_INDEX_W-1:0] i_event_records,
    input  logic [EVENT_INDEX_W-1:0] i_event_consumer,
    output logic [EVENT_INDEX_W-1:0] o_event_producer,

    // event records
    input  logic                       i_event_valid,
    input  event_t                     i_event,
    input  logic                       i_group_end,
    input  logic                       i_group_more,
    input  logic   [       SHOT_W-1:0] i_group_pair,
    output logic   [EVENT_LIMIT_W-1:0] o_event_room,

    // write master
    output logic                  o_mem_awvalid,
    input  logic                  i_mem_awready,
    output logic [  MEM_ID_W-1:0] o_mem_awid,
    output logic [MEM_ADDR_W-1:0] o_mem_awaddr,
    output logic [           7:0] o_mem_awlen,
    output logic [           2:0] o_mem_awsize,
    output logic [           1:0] o_mem_awburst,
    output logic                  o_mem_awlock,
    output logic [           3:0] o_mem_awcache,
    output logic [           2:0] o_mem_awprot,
    output logic [           3:0] o_mem_awqos,
    output logic                  o_mem_wvalid,
    input  logic                  i_mem_wready,
    output logic [MEM_DATA_W-1:0] o_mem_wdata,
    output logic [MEM_STRB_W-1:0] o_mem_wstrb,
    output logic                  o_mem_wlast,
    input  logic                  i_mem_bvalid,
    output logic                  o_mem_bready,
    input  logic [  MEM_ID_W-1:0] i_mem_bid,
    input  logic [           1:0] i_mem_bresp,

    output logic [EV_COUNT-1:0] o_events
);

  localparam int SLOT_W = $clog2(RING_SLOTS_MAX);
  localparam int INDEX_W = SLOT_W + 1;
  localparam int PAGE_SHIFT = 12;
  localparam int PAGE_W = MEM_ADDR_W - PAGE_SHIFT;
  localparam int BURST_SHIFT = $clog2(BURST_BYTES);
  localparam int BURST_ADDR_W = MEM_ADDR_W - BURST_SHIFT;
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int FIFO_BEATS = 128;
  localparam int FIFO_ADDR_W = $clog2(FIFO_BEATS);
  localparam int FIFO_PTR_W = FIFO_ADDR_W + 1;
  localparam int PREFETCH_DEPTH = 3;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int OUTSTANDING_MAX = 8;
  localparam int OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int KIND_DEPTH = OUTSTANDING_MAX;
  localparam int KIND_INDEX_W = $clog2(KIND_DEPTH);
  localparam int KIND_PTR_W = KIND_INDEX_W + 1;
  localparam int EVENT_LEN_W = $clog2(EVENT_BURST_BEATS);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  typedef enum logic [2:0] {
    INTAKE_IDLE,
    INTAKE_HEADER,
    INTAKE_BODY,
    INTAKE_PAD,
    INTAKE_DISCARD,
    INTAKE_TRAILER,
    INTAKE_SPAN
  } intake_e;

  // ring position
  logic     [             INDEX_W-1:0]                 producer_r;
  logic     [              SLOT_W-1:0]                 slot_r;
  logic     [              PAGE_W-1:0]                 slot_page_r;
  logic                                                enable_r;
  logic                                                restart_r;
  logic     [               INDEX_W:0]                 fill;
  logic                                                ring_full;
  logic                                                publish;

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
  logic                                                accept;
  logic                                                refuse;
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

  // frame in flight
  logic                                                frame_active_r;
  logic                                                frame_error_r;
  logic                                                frame_dropped_r;
  logic                                                frame_done;

  // fifo pointers, all counted in beats
  logic     [          FIFO_PTR_W-1:0]                 write_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 write_ptr_nxt;
  logic     [          FIFO_PTR_W-1:0]                 issue_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 issue_ptr_nxt;
  logic     [          FIFO_PTR_W-1:0]                 read_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 unissued;
  logic     [          FIFO_PTR_W-1:0]                 used;
  logic                                                fifo_full;

  // write channels, shared by frame and event bursts
  logic                                                awvalid_r;
  logic                                                aw_event_r;
  logic     [          MEM_ADDR_W-1:0]                 aw_addr_r;
  logic     [                     7:0]                 aw_len_r;
  logic     [        BURST_ADDR_W-1:0]                 burst_addr_r;
  logic                                                frame_want;
  logic                                                raise_free;
  logic                                                issue;
  logic                                                event_issue;
  logic                                                raise;
  logic                                                prefer_event_r;
  logic                                                aw_done;
  logic                                                frame_aw_done;
  logic     [       OUTSTANDING_W-1:0]                 outstanding_r;
  logic     [       OUTSTANDING_W-1:0]                 frame_outstanding_r;
  logic                                                bready_r;
  logic                                                b_done;
  logic                                                frame_b_done;
  logic                                                b_error;

  // kind of every raised burst, read in order by the W and B sides
  logic     [          KIND_DEPTH-1:0]                 kind_event_r;
  logic     [          KIND_PTR_W-1:0]                 kind_write_r;
  logic     [          KIND_PTR_W-1:0]                 kind_write_nxt;
  logic     [          KIND_PTR_W-1:0]                 kind_w_r;
  logic     [          KIND_PTR_W-1:0]                 kind_w_nxt;
  logic     [          KIND_PTR_W-1:0]                 kind_b_r;
  logic     [          KIND_PTR_W-1:0]                 kind_b_nxt;
  logic                                                w_head_valid_r;
  logic                                                w_head_event_r;
  logic                                                b_head_valid_r;
  logic                                                b_head_event_r;
  logic                                                w_any_done;
  logic                                                w_burst_done;

  // event path
  logic                                                event_request;
  logic     [          MEM_ADDR_W-1:0]                 event_addr;
  logic     [         EVENT_LEN_W-1:0]                 event_len;
  logic                                                event_beat_valid;
  logic     [          MEM_DATA_W-1:0]                 event_beat;
  logic                                                event_beat_last;
  logic                                                event_beat_ready;
  logic                                                event_idle;
  logic                                                event_published;
  logic                                                event_failed;
  logic                                                read_due;
  logic                                                read_go;
  logic     [                     1:0]                 read_pending_r;
  logic     [         FIFO_ADDR_W-1:0]                 ram_addr;
  logic     [          MEM_DATA_W-1:0]                 ram_rdata;
  logic                                                prefetch_ready;
  logic                                                prefetch_valid;
  logic     [          MEM_DATA_W-1:0]                 prefetch_data;
  logic     [    PREFETCH_COUNT_W-1:0]                 prefetch_count;
  logic     [              BEAT_W-1:0]                 w_beat_r;
  logic                                                w_done;
  logic     [            EV_COUNT-1:0]                 events_r;

  // a slot is free while (P - C) mod 2S is below S
  assign fill = {1'b0, producer_r} - {1'b0, i_consumer};
  assign ring_full = fill[INDEX_W] ? ($signed(
      fill
  ) >= -$signed(
      {1'b0, i_ring_slots}
  )) : (fill >= {1'b0, i_ring_slots});

  // frame start
  assign accept = i_header_valid && (intake_r == INTAKE_IDLE) && !frame_active_r && !restart_r
                  && !ring_full;
  assign refuse = i_header_valid && !accept;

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
        if (accept) begin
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
      if (accept) begin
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
    if (accept) begin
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

  // Frame bursts are raised once their data are all in the fifo. The two
  // kinds take turns when both are ready.
  assign unissued = write_ptr_r - issue_ptr_r;
  assign frame_want = (unissued >= FIFO_PTR_W'(BURST_BEATS));
  assign raise_free = !awvalid_r && (outstanding_r < OUTSTANDING_W'(OUTSTANDING_MAX));
  assign issue = raise_free && frame_want && (!event_request || !prefer_event_r);
  assign event_issue = raise_free && event_request && (!frame_want || prefer_event_r);
  assign raise = issue || event_issue;
  assign aw_done = awvalid_r && i_mem_awready;
  assign frame_aw_done = aw_done && !aw_event_r;
  assign b_done = i_mem_bvalid && bready_r;
  assign frame_b_done = b_done && !b_head_event_r;
  assign b_error = (i_mem_bresp != RESP_OKAY);
  assign issue_ptr_nxt = issue ? issue_ptr_r + FIFO_PTR_W'(BURST_BEATS) : issue_ptr_r;

  // a drop in mid-frame rewinds to the first burst not yet issued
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
      awvalid_r <= 1'b0;
      aw_event_r <= 1'b0;
      prefer_event_r <= 1'b0;
      outstanding_r <= '0;
      frame_outstanding_r <= '0;
      bready_r <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      issue_ptr_r <= issue_ptr_nxt;
      if (raise) begin
        awvalid_r  <= 1'b1;
        aw_event_r <= event_issue;
      end else if (aw_done) begin
        awvalid_r <= 1'b0;
      end
      if (issue) begin
        prefer_event_r <= 1'b1;
      end else if (event_issue) begin
        prefer_event_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(raise) - OUTSTANDING_W'(b_done);
      frame_outstanding_r <= frame_outstanding_r + OUTSTANDING_W'(issue)
                             - OUTSTANDING_W'(frame_b_done);
      bready_r <= 1'b1;
    end
  end

  // the frame address steps when its burst is accepted
  always_ff @(posedge i_clk) begin
    if (accept) begin
      burst_addr_r <= BURST_ADDR_W'({slot_page_r, {(PAGE_SHIFT - BURST_SHIFT) {1'b0}}});
    end else if (frame_aw_done) begin
      burst_addr_r <= burst_addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_addr_r <= {burst_addr_r, {BURST_SHIFT{1'b0}}};
      aw_len_r  <= 8'(BURST_BEATS - 1);
    end else if (event_issue) begin
      aw_addr_r <= event_addr;
      aw_len_r  <= 8'(event_len);
    end
  end

  // The kind queue is written as each address is raised, so the W side can
  // start in the clock AWVALID rises. Its two heads are registered, because
  // they steer the W mux and the frame close.
  assign w_any_done = o_mem_wvalid && i_mem_wready;
  assign w_burst_done = w_any_done && o_mem_wlast;
  assign kind_write_nxt = kind_write_r + KIND_PTR_W'(raise);
  assign kind_w_nxt = kind_w_r + KIND_PTR_W'(w_burst_done);
  assign kind_b_nxt = kind_b_r + KIND_PTR_W'(b_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_event_r <= '0;
      kind_write_r <= '0;
      kind_w_r <= '0;
      kind_b_r <= '0;
      w_head_valid_r <= 1'b0;
      w_head_event_r <= 1'b0;
      b_head_valid_r <= 1'b0;
      b_head_event_r <= 1'b0;
    end else begin
      if (raise) begin
        kind_event_r[kind_write_r[KIND_INDEX_W-1:0]] <= event_issue;
      end
      kind_write_r <= kind_write_nxt;
      kind_w_r <= kind_w_nxt;
      kind_b_r <= kind_b_nxt;
      w_head_valid_r <= (kind_w_nxt != kind_write_nxt);
      w_head_event_r <= (kind_w_nxt == kind_write_r) ? event_issue
                        : kind_event_r[kind_w_nxt[KIND_INDEX_W-1:0]];
      b_head_valid_r <= (kind_b_nxt != kind_write_nxt);
      b_head_event_r <= (kind_b_nxt == kind_write_r) ? event_issue
                        : kind_event_r[kind_b_nxt[KIND_INDEX_W-1:0]];
    end
  end

  // frame close in the clock of its last response
  assign frame_done = frame_active_r && (intake_r == INTAKE_IDLE) && (unissued == '0)
                      && ((frame_outstanding_r == '0)
                          || ((frame_outstanding_r == OUTSTANDING_W'(1)) && frame_b_done));
  assign publish = frame_done && !frame_error_r && !frame_dropped_r && !(frame_b_done && b_error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_active_r  <= 1'b0;
      frame_error_r   <= 1'b0;
      frame_dropped_r <= 1'b0;
    end else begin
      if (accept) begin
        frame_active_r  <= 1'b1;
        frame_error_r   <= 1'b0;
        frame_dropped_r <= 1'b0;
      end else begin
        if (frame_done) begin
          frame_active_r <= 1'b0;
        end
        if (frame_b_done && b_error) begin
          frame_error_r <= 1'b1;
        end
        if (overflow) begin
          frame_dropped_r <= 1'b1;
        end
      end
    end
  end

  // ring position, restarted at the base after reset and when enable rises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      restart_r <= 1'b1;
      producer_r <= '0;
      slot_r <= '0;
      slot_page_r <= '0;
    end else begin
      enable_r <= i_enable;
      // a publication in the clock in which enable rises still counts
      if (restart_r && !frame_active_r) begin
        restart_r <= 1'b0;
        producer_r <= '0;
        slot_r <= '0;
        slot_page_r <= i_ring_base[MEM_ADDR_W-1:PAGE_SHIFT];
      end else if (publish) begin
        if (producer_r == INDEX_W'({i_ring_slots, 1'b0} - 1'b1)) begin
          producer_r <= '0;
        end else begin
          producer_r <= producer_r + 1'b1;
        end
        if ({1'b0, slot_r} == i_ring_slots - 1'b1) begin
          slot_r <= '0;
          slot_page_r <= i_ring_base[MEM_ADDR_W-1:PAGE_SHIFT];
        end else begin
          slot_r <= slot_r + 1'b1;
          slot_page_r <= slot_page_r + PAGE_W'(i_slot_pages);
        end
      end
      if (i_enable && !enable_r) begin
        restart_r <= 1'b1;
      end
    end
  end

  // fifo store on one port: a beat write takes the port, reads use the other
  // clocks, and only a padding beat waits for a clock without a read
  assign read_due = (read_ptr_r != issue_ptr_r)
                    && ((32'(prefetch_count) - 32'(w_done) + 32'(read_pending_r[0])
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
      .i_ready(i_mem_wready && w_head_valid_r && !w_head_event_r),
      .o_data (prefetch_data),
      .o_count(prefetch_count)
  );

  assign w_done = prefetch_valid && i_mem_wready && w_head_valid_r && !w_head_event_r;
  assign event_beat_ready = i_mem_wready && w_head_valid_r && w_head_event_r;

  mth_dma_events u_events (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_event_base    (i_event_base),
      .i_event_records (i_event_records),
      .i_event_consumer(i_event_consumer),
      .o_event_producer(o_event_producer),
      .o_event_room    (o_event_room),
      .i_event_valid   (i_event_valid),
      .i_event         (i_event),
      .i_group_end     (i_group_end),
      .i_group_more    (i_group_more),
      .i_group_pair    (i_group_pair),
      .o_burst_valid   (event_request),
      .o_burst_addr    (event_addr),
      .o_burst_len     (event_len),
      .i_burst_raise   (event_issue),
      .o_beat_valid    (event_beat_valid),
      .o_beat          (event_beat),
      .o_beat_last     (event_beat_last),
      .i_beat_ready    (event_beat_ready),
      .i_response      (b_done && b_head_event_r),
      .i_response_okay (!b_error),
      .o_idle          (event_idle),
      .o_published     (event_published),
      .o_failed        (event_failed)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_done) begin
      w_beat_r <= w_beat_r + 1'b1;
    end
  end

  // events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= '0;
      events_r[EV_FRAME] <= publish;
      events_r[EV_RING_FULL] <= refuse;
      events_r[EV_OVERFLOW] <= overflow;
      events_r[EV_WRITE_ERROR] <= frame_done && !frame_dropped_r
                                  && (frame_error_r || (frame_b_done && b_error));
      events_r[EV_EVENT_GROUP] <= event_published;
      events_r[EV_EVENT_ERROR] <= event_failed;
    end
  end

  assign o_events = events_r;
  assign o_producer = producer_r;
  assign o_idle = !frame_active_r && !awvalid_r && (outstanding_r == '0) && event_idle;

  // valids and bready are forced low in the first clock of a reset too
  assign o_mem_awvalid = awvalid_r && i_rst_n;
  assign o_mem_wvalid = w_head_valid_r && (w_head_event_r ? event_beat_valid : prefetch_valid)
                        && i_rst_n;
  assign o_mem_awid = '0;
  assign o_mem_awaddr = aw_addr_r;
  assign o_mem_awlen = aw_len_r;
  assign o_mem_awsize = 3'($clog2(MEM_STRB_W));
  assign o_mem_awburst = BURST_INCR;
  assign o_mem_awlock = 1'b0;
  assign o_mem_awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign o_mem_awprot = 3'b000;
  assign o_mem_awqos = 4'b0000;
  assign o_mem_wdata = w_head_event_r ? event_beat : prefetch_data;
  assign o_mem_wstrb = '1;
  assign o_mem_wlast = w_head_event_r ? event_beat_last : (w_beat_r == '1);
  assign o_mem_bready = bready_r && i_rst_n;

  // the ring base is page aligned
  logic unused_base;
  assign unused_base = ^i_ring_base[PAGE_SHIFT-1:0];

`ifndef SYNTHESIS
  localparam int RAISED_DEPTH = 16;

  int unsigned                  raised_count;
  int unsigned                  aw_count;
  int unsigned                  w_last_count;
  int unsigned                  w_count;
  int unsigned                  b_count;
  logic                         aw_waiting_r;
  logic                         aw_raised;
  logic        [           7:0] raised_len_r   [RAISED_DEPTH];
  logic        [           7:0] w_len;
  logic        [           7:0] w_burst_beat_r;
  logic        [FIFO_PTR_W-1:0] raised_end_r;
  logic        [FIFO_PTR_W-1:0] raised_end;
  logic                         expect_first;
  logic                         in_body;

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

  // bursts seen on the ports: an address is raised in the first clock it is
  // shown, and a frame burst is the only one of 32 beats
  assign aw_raised = o_mem_awvalid && !aw_waiting_r;
  assign raised_end = raised_end_r
                      + ((aw_raised && (o_mem_awlen == 8'(BURST_BEATS - 1)))
                         ? FIFO_PTR_W'(BURST_BEATS) : '0);
  assign w_len = (w_last_count == raised_count) ? o_mem_awlen
                 : raised_len_r[w_last_count%RAISED_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_waiting_r <= 1'b0;
      raised_count <= 0;
      aw_count <= 0;
      w_last_count <= 0;
      w_count <= 0;
      b_count <= 0;
      w_burst_beat_r <= '0;
      raised_end_r <= '0;
    end else begin
      aw_waiting_r <= o_mem_awvalid && !i_mem_awready;
      raised_count <= raised_count + 32'(aw_raised);
      aw_count <= aw_count + 32'(aw_done);
      w_last_count <= w_last_count + 32'(w_burst_done);
      w_count <= w_count + 32'(w_done);
      b_count <= b_count + 32'(b_done);
      if (w_burst_done) begin
        w_burst_beat_r <= '0;
      end else if (w_any_done) begin
        w_burst_beat_r <= w_burst_beat_r + 1'b1;
      end
      raised_end_r <= raised_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_raised) begin
      raised_len_r[raised_count%RAISED_DEPTH] <= o_mem_awlen;
    end
  end

  // reset
  assert property (@(posedge i_clk) i_rst_n && !$past(
      i_rst_n
  ) |-> !awvalid_r && !prefetch_valid && !bready_r)
  else $error("mth_dma: transfer possible in the clock after reset");

  // write address channel
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_awvalid && !i_mem_awready |=> o_mem_awvalid && $stable(
      {
        o_mem_awid,
        o_mem_awaddr,
        o_mem_awlen,
        o_mem_awsize,
        o_mem_awburst,
        o_mem_awlock,
        o_mem_awcache,
        o_mem_awprot,
        o_mem_awqos
      }
  ))
  else $error("mth_dma: address dropped or changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   raised_count + 32'(aw_raised) - aw_count == 32'(o_mem_awvalid))
  else $error("mth_dma: more than one address raised at a time");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_awvalid |-> 32'(o_mem_awaddr[PAGE_SHIFT-1:0])
                   + ((32'(o_mem_awlen) + 1) << $clog2(
      MEM_STRB_W
  )) <= 32'(4096))
  else $error("mth_dma: burst crosses 4 KB");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_awvalid |-> (aw_event_r ? (o_mem_awlen < 8'(EVENT_BURST_BEATS))
                                      : (o_mem_awlen == 8'(BURST_BEATS - 1))))
  else $error("mth_dma: burst of another length than its kind");

  // write data channel
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_wvalid && !i_mem_wready |=> o_mem_wvalid && $stable(
      {o_mem_wdata, o_mem_wstrb, o_mem_wlast}
  ))
  else $error("mth_dma: write data dropped or changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_wvalid |-> (w_last_count < raised_count + 32'(aw_raised)))
  else $error("mth_dma: write data of a burst not yet raised");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_wvalid |-> o_mem_wlast == (w_burst_beat_r == w_len))
  else $error("mth_dma: wlast not on the last beat of its burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_done |-> o_mem_wlast == (w_count % BURST_BEATS == BURST_BEATS - 1))
  else $error("mth_dma: wlast not on beat 32 of a frame burst");

  // responses, from the slave after the address and the last beat
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_done |-> (b_count < aw_count) && (b_count < w_last_count))
  else $error("mth_dma: response before its address or its last write beat");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   raised_count + 32'(aw_raised) - b_count <= OUTSTANDING_MAX)
  else $error("mth_dma: more than eight bursts raised and not answered");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("mth_dma: more than eight bursts outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> (outstanding_r != '0))
  else $error("mth_dma: response without a burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> (i_mem_bid == '0))
  else $error("mth_dma: response with another id");

  // kind queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   KIND_PTR_W'(kind_write_r - kind_b_r) <= KIND_PTR_W'(KIND_DEPTH)
                   && KIND_PTR_W'(kind_w_r - kind_b_r) <= KIND_PTR_W'(kind_write_r - kind_b_r))
  else $error("mth_dma: kind queue beyond depth or out of order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(outstanding_r) == 32'(KIND_PTR_W'(kind_write_r - kind_b_r)))
  else $error("mth_dma: outstanding count differs from the kind queue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   raise |-> KIND_PTR_W'(kind_write_r - kind_b_r) < KIND_PTR_W'(KIND_DEPTH))
  else $error("mth_dma: burst raised with the kind queue full");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_wvalid |-> w_head_valid_r)
  else $error("mth_dma: write data without a raised burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (w_head_valid_r == (kind_w_r != kind_write_r))
                   && (b_head_valid_r == (kind_b_r != kind_write_r)))
  else $error("mth_dma: queue head valid differs from its pointers");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_head_valid_r |-> w_head_event_r == kind_event_r[kind_w_r[KIND_INDEX_W-1:0]])
  else $error("mth_dma: W head differs from the kind of its burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_head_valid_r |-> b_head_event_r == kind_event_r[kind_b_r[KIND_INDEX_W-1:0]])
  else $error("mth_dma: B head differs from the kind of its burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> b_head_valid_r && (kind_b_r != kind_w_r))
  else $error("mth_dma: response before the last write beat of its burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_outstanding_r <= outstanding_r)
  else $error("mth_dma: more frame bursts than bursts outstanding");

  // fifo, with the raised frame bursts between the read and write pointers
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= FIFO_PTR_W'(FIFO_BEATS))
  else $error("mth_dma: fifo fill outside 0 to 128 beats");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   FIFO_PTR_W'(issue_ptr_r - read_ptr_r) <= used)
  else $error("mth_dma: fifo pointers out of order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   FIFO_PTR_W'(raised_end - read_ptr_r) <= used)
  else $error("mth_dma: raised frame burst outside the fifo");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      overflow && i_rst_n
  ) |-> (write_ptr_r == raised_end))
  else $error("mth_dma: rewind short of or past the end of the last raised burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r[1] |-> prefetch_ready)
  else $error("mth_dma: prefetch overrun");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (used == '0))
  else $error("mth_dma: frame starts with beats left in the fifo");

  // frame stream
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_header_valid |-> !in_body && !(i_valid && !i_last))
  else $error("mth_dma: header in the middle of a frame body");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_body)
  else $error("mth_dma: body word outside a frame body");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (intake_r != INTAKE_HEADER))
  else $error("mth_dma: body word before the header is written");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_first == expect_first))
  else $error("mth_dma: first flag out of place");

  // trailer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (intake_r == INTAKE_TRAILER) && !body_empty_r |-> verdict_match_r)
  else $error("mth_dma: verdict of the B shot not held by its last body word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (intake_r == INTAKE_SPAN) |-> two_trailers_r && !word_half_r)
  else $error("mth_dma: second trailer beat outside a frame of two trailer words");

  // verdict sums
  assert property (@(posedge i_clk) i_rst_n && $past(
      i_rst_n
  ) && !i_trailer_valid |-> $stable(
      i_trailer_shot
  ) && $stable(
      i_trailer
  ))
  else $error("mth_dma: verdict changed without its pulse");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_trailer_valid && pending_r |-> (i_trailer_shot == pending_shot_r))
  else $error("mth_dma: verdict of a later shot before the span closed");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_header_valid |-> !pending_r)
  else $error("mth_dma: header while the previous span waits for its verdict");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (intake_r == INTAKE_TRAILER) && two_trailers_r && verdict_match_r
                   |-> span_closed_r && !pending_r)
  else $error("mth_dma: trailer words of a span not yet closed");

  // cover points, registered first since the simulator samples input terms late
  logic cover_ring_full_at_start_r;
  logic cover_previous_frame_waiting_r;
  logic cover_overflow_mid_frame_r;
  logic cover_write_error_r;
  logic cover_eight_outstanding_r;
  logic cover_producer_wrap_r;
  logic cover_restart_waits_for_frame_r;
  logic cover_trailer_waits_r;
  logic cover_trailer_high_r;
  logic cover_span_beat_r;
  logic cover_close_at_header_r;
  logic cover_close_at_verdict_r;
  logic cover_close_refused_r;
  logic cover_skip_saturated_r;
  logic cover_kinds_interleaved_r;
  logic cover_room_zero_at_body_r;
  logic cover_data_before_address_r;
  logic cover_rewind_data_sent_r;
  logic frame_burst_seen_r;
  logic event_between_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_burst_seen_r <= 1'b0;
      event_between_r <= 1'b0;
    end else if (accept) begin
      frame_burst_seen_r <= 1'b0;
      event_between_r <= 1'b0;
    end else begin
      if (frame_aw_done) begin
        frame_burst_seen_r <= 1'b1;
        event_between_r <= 1'b0;
      end else if (aw_done && frame_active_r && frame_burst_seen_r) begin
        event_between_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_ring_full_at_start_r <= 1'b0;
      cover_previous_frame_waiting_r <= 1'b0;
      cover_overflow_mid_frame_r <= 1'b0;
      cover_write_error_r <= 1'b0;
      cover_eight_outstanding_r <= 1'b0;
      cover_producer_wrap_r <= 1'b0;
      cover_restart_waits_for_frame_r <= 1'b0;
      cover_trailer_waits_r <= 1'b0;
      cover_trailer_high_r <= 1'b0;
      cover_span_beat_r <= 1'b0;
      cover_close_at_header_r <= 1'b0;
      cover_close_at_verdict_r <= 1'b0;
      cover_close_refused_r <= 1'b0;
      cover_skip_saturated_r <= 1'b0;
      cover_kinds_interleaved_r <= 1'b0;
      cover_room_zero_at_body_r <= 1'b0;
      cover_data_before_address_r <= 1'b0;
      cover_rewind_data_sent_r <= 1'b0;
    end else begin
      cover_ring_full_at_start_r <= refuse && ring_full;
      cover_previous_frame_waiting_r <= refuse && !ring_full && frame_active_r;
      cover_overflow_mid_frame_r <= overflow && (intake_r == INTAKE_BODY);
      cover_write_error_r <= b_done && (i_mem_bresp != RESP_OKAY);
      cover_eight_outstanding_r <= outstanding_r == OUTSTANDING_W'(OUTSTANDING_MAX);
      cover_producer_wrap_r <= publish && (producer_r == INDEX_W'({i_ring_slots, 1'b0} - 1'b1));
      cover_restart_waits_for_frame_r <= restart_r && frame_active_r;
      cover_trailer_waits_r <= (intake_r == INTAKE_TRAILER) && !verdict_match_r;
      cover_trailer_high_r <= (intake_r == INTAKE_TRAILER) && beat_write && word_half_r;
      cover_span_beat_r <= (intake_r == INTAKE_SPAN) && beat_write;
      cover_close_at_header_r <= header_close && accept && i_header.flags[FLAG_TWO_TRAILERS];
      cover_close_at_verdict_r <= pending_close;
      cover_close_refused_r <= refuse && i_header.flags[FLAG_TWO_TRAILERS];
      cover_skip_saturated_r <= i_trailer_valid && !span_closed_r && (span_skipped_a_nxt == '1);
      cover_kinds_interleaved_r <= frame_aw_done && event_between_r;
      cover_room_zero_at_body_r <= i_valid && i_first && (o_event_room == '0);
      cover_data_before_address_r <= w_any_done && o_mem_awvalid && !i_mem_awready
                                     && (w_last_count == aw_count);
      cover_rewind_data_sent_r <= overflow && o_mem_awvalid && !aw_event_r
                                  && (w_last_count == raised_count);
    end
  end

  cover_ring_full_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_ring_full_at_start_r);
  cover_previous_frame_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_previous_frame_waiting_r);
  cover_overflow_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_overflow_mid_frame_r);
  cover_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_write_error_r);
  cover_eight_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_eight_outstanding_r);
  cover_producer_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_producer_wrap_r);
  cover_restart_waits_for_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_restart_waits_for_frame_r);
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
  cover_kinds_interleaved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_kinds_interleaved_r);
  cover_room_zero_at_body :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_room_zero_at_body_r);
  cover_data_before_address :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_data_before_address_r);
  cover_rewind_data_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_rewind_data_sent_r);
`endif

endmodule

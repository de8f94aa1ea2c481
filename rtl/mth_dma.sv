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
  logic     [          FIFO_PTR_W-1:0]                 grant_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 read_ptr_r;
  logic     [          FIFO_PTR_W-1:0]                 unissued;
  logic     [          FIFO_PTR_W-1:0]                 used;
  logic                                                fifo_full;

  // write channels
  logic                                                awvalid_r;
  logic     [        BURST_ADDR_W-1:0]                 burst_addr_r;
  logic                                                issue;
  logic                                                aw_done;
  logic     [       OUTSTANDING_W-1:0]                 outstanding_r;
  logic                                                bready_r;
  logic                                                b_done;
  logic                                                read_due;
  logic                                                read_go;
  logic     [                     1:0]                 read_pending_r;
  logic     [         FIFO_ADDR_W-1:0]                 ram_addr;
  logic     [          MEM_DATA_W-1:0]                 ram_rdata;
  logic                                                prefetch_ready;
  logic                                                prefetch_valid;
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

  // bursts, issued once their data are all in the fifo
  assign unissued = write_ptr_r - issue_ptr_r;
  assign issue = !awvalid_r && (unissued >= FIFO_PTR_W'(BURST_BEATS))
                 && (outstanding_r < OUTSTANDING_W'(OUTSTANDING_MAX));
  assign aw_done = awvalid_r && i_mem_awready;
  assign b_done = i_mem_bvalid && bready_r;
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
      grant_ptr_r <= '0;
      awvalid_r <= 1'b0;
      outstanding_r <= '0;
      bready_r <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      issue_ptr_r <= issue_ptr_nxt;
      if (aw_done) begin
        grant_ptr_r <= grant_ptr_r + FIFO_PTR_W'(BURST_BEATS);
      end
      if (issue) begin
        awvalid_r <= 1'b1;
      end else if (aw_done) begin
        awvalid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(issue) - OUTSTANDING_W'(b_done);
      bready_r <= 1'b1;
    end
  end

  // the address register holds the raised burst and steps when it is accepted
  always_ff @(posedge i_clk) begin
    if (accept) begin
      burst_addr_r <= BURST_ADDR_W'({slot_page_r, {(PAGE_SHIFT - BURST_SHIFT) {1'b0}}});
    end else if (aw_done) begin
      burst_addr_r <= burst_addr_r + 1'b1;
    end
  end

  // frame close in the clock of its last response
  assign frame_done = frame_active_r && (intake_r == INTAKE_IDLE) && (unissued == '0)
                      && !awvalid_r
                      && ((outstanding_r == '0) || ((outstanding_r == OUTSTANDING_W'(1)) && b_done));
  assign publish = frame_done && !frame_error_r && !frame_dropped_r
                   && !(b_done && (i_mem_bresp != RESP_OKAY));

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
        if (b_done && (i_mem_bresp != RESP_OKAY)) begin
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
  assign read_due = (read_ptr_r != grant_ptr_r)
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
      .i_ready(i_mem_wready),
      .o_data (o_mem_wdata),
      .o_count(prefetch_count)
  );

  assign w_done = prefetch_valid && i_mem_wready;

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
                                  && (frame_error_r || (b_done && (i_mem_bresp != RESP_OKAY)));
    end
  end

  assign o_events = events_r;
  assign o_producer = producer_r;
  assign o_idle = !frame_active_r && !awvalid_r && (outstanding_r == '0);

  // valids and bready are forced low in the first clock of a reset too
  assign o_mem_awvalid = awvalid_r && i_rst_n;
  assign o_mem_wvalid = prefetch_valid && i_rst_n;
  assign o_mem_awid = '0;
  assign o_mem_awaddr = {burst_addr_r, {BURST_SHIFT{1'b0}}};
  assign o_mem_awlen = 8'(BURST_BEATS - 1);
  assign o_mem_awsize = 3'($clog2(MEM_STRB_W));
  assign o_mem_awburst = BURST_INCR;
  assign o_mem_awlock = 1'b0;
  assign o_mem_awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign o_mem_awprot = 3'b000;
  assign o_mem_awqos = 4'b0000;
  assign o_mem_wstrb = '1;
  assign o_mem_wlast = (w_beat_r == '1);
  assign o_mem_bready = bready_r && i_rst_n;

  // the ring base is page aligned
  logic unused_base;
  assign unused_base = ^i_ring_base[PAGE_SHIFT-1:0];

`ifndef SYNTHESIS
  int unsigned aw_count;
  int unsigned w_last_count;
  int unsigned w_count;
  logic        expect_first;
  logic        in_body;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count <= 0;
      w_last_count <= 0;
      w_count <= 0;
    end else begin
      aw_count <= aw_count + 32'(aw_done);
      w_last_count <= w_last_count + 32'(w_done && o_mem_wlast);
      w_count <= w_count + 32'(w_done);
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
      o_mem_awaddr
  ))
  else $error("mth_dma: address dropped or changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_awvalid |-> o_mem_awaddr[PAGE_SHIFT-1:0] <= 12'(4096 - BURST_BYTES))
  else $error("mth_dma: burst crosses 4 KB");

  // write data channel
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_wvalid && !i_mem_wready |=>
                   o_mem_wvalid && $stable(
      o_mem_wdata
  ) && $stable(
      o_mem_wlast
  ))
  else $error("mth_dma: write data dropped or changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_done && o_mem_wlast |-> (w_last_count < aw_count))
  else $error("mth_dma: write data ahead of their address");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_wvalid |-> (32'(w_last_count) < aw_count))
  else $error("mth_dma: write data without an address");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_done |-> o_mem_wlast == (w_count % BURST_BEATS == BURST_BEATS - 1))
  else $error("mth_dma: wlast not on beat 32");

  // responses
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("mth_dma: more than eight bursts outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> (outstanding_r != '0))
  else $error("mth_dma: response without a burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> (i_mem_bid == '0))
  else $error("mth_dma: response with another id");

  // fifo
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= FIFO_PTR_W'(FIFO_BEATS))
  else $error("mth_dma: fifo beyond depth");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   FIFO_PTR_W'(issue_ptr_r - read_ptr_r) <= used
                   && FIFO_PTR_W'(grant_ptr_r - read_ptr_r) <= FIFO_PTR_W'(issue_ptr_r - read_ptr_r))
  else $error("mth_dma: fifo pointers out of order");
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
`endif

endmodule

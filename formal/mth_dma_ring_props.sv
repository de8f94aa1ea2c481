module mth_dma_ring_props
  import mth_pkg::*;
#(
    parameter int RING_SLOTS_MAX  = 4,
    parameter int SLOT_PAGES_MAX  = 65535,
    parameter int PROGRESS_CLOCKS = 1024
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_enable,
    input logic    [          MEM_ADDR_W-1:0] i_ring_base,
    input logic    [$clog2(RING_SLOTS_MAX):0] i_ring_slots,
    input logic    [                    15:0] i_slot_pages,
    input logic    [$clog2(RING_SLOTS_MAX):0] i_consumer,
    input logic    [$clog2(RING_SLOTS_MAX):0] o_producer,
    input logic                               o_idle,
    input logic                               i_header_valid,
    input header_t                            i_header,
    input logic    [              SHOT_W-1:0] i_header_shot,
    input logic                               i_valid,
    input logic                               i_first,
    input logic                               i_last,
    input logic    [              SHOT_W-1:0] i_trailer_shot,
    input logic                               o_mem_awvalid,
    input logic                               i_mem_awready,
    input logic    [            MEM_ID_W-1:0] o_mem_awid,
    input logic    [          MEM_ADDR_W-1:0] o_mem_awaddr,
    input logic    [                     7:0] o_mem_awlen,
    input logic    [                     2:0] o_mem_awsize,
    input logic    [                     1:0] o_mem_awburst,
    input logic                               o_mem_awlock,
    input logic    [                     3:0] o_mem_awcache,
    input logic    [                     2:0] o_mem_awprot,
    input logic    [                     3:0] o_mem_awqos,
    input logic                               o_mem_wvalid,
    input logic                               i_mem_wready,
    input logic    [          MEM_DATA_W-1:0] o_mem_wdata,
    input logic    [          MEM_STRB_W-1:0] o_mem_wstrb,
    input logic                               o_mem_wlast,
    input logic                               i_mem_bvalid,
    input logic                               o_mem_bready,
    input logic    [            MEM_ID_W-1:0] i_mem_bid,
    input logic    [                     1:0] i_mem_bresp,
    input logic    [            EV_COUNT-1:0] o_events
);

  localparam int SLOT_W = $clog2(RING_SLOTS_MAX);
  localparam int INDEX_W = SLOT_W + 1;
  localparam int FILL_W = INDEX_W + 1;
  localparam int PAGE_SHIFT = 12;
  localparam int PAGE_W = MEM_ADDR_W - PAGE_SHIFT;
  localparam int BURST_SHIFT = $clog2(BURST_BYTES);
  localparam int BURSTS_W = 12;
  localparam int OUTSTANDING_MAX = 8;
  localparam int COUNT_W = 5;
  localparam int GAP_W = 3;
  localparam int HEADER_GAP = HEADER_BEATS + 1;
  localparam int PROGRESS_W = $clog2(PROGRESS_CLOCKS + 2);
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // (P - C) mod 2S
  function automatic logic [FILL_W-1:0] ring_fill(
      logic [INDEX_W-1:0] producer, logic [INDEX_W-1:0] consumer, logic [INDEX_W-1:0] slots);
    if (producer >= consumer) begin
      return FILL_W'(producer) - FILL_W'(consumer);
    end
    return FILL_W'(producer) + FILL_W'({slots, 1'b0}) - FILL_W'(consumer);
  endfunction

  function automatic logic [INDEX_W-1:0] index_next(logic [INDEX_W-1:0] index,
                                                    logic [INDEX_W-1:0] slots);
    if (FILL_W'(index) + 1'b1 == FILL_W'({slots, 1'b0})) begin
      return '0;
    end
    return index + 1'b1;
  endfunction

  function automatic logic [SLOT_W-1:0] index_slot(logic [INDEX_W-1:0] index,
                                                   logic [INDEX_W-1:0] slots);
    if (index >= slots) begin
      return SLOT_W'(index - slots);
    end
    return SLOT_W'(index);
  endfunction

  // 256-byte bursts of a frame of 32 + 4 * outputs bytes and one or two trailer words
  function automatic logic [BURSTS_W-1:0] frame_bursts(logic [15:0] outputs, logic two);
    logic [31:0] bytes;
    bytes = 32'(HEADER_BEATS * MEM_STRB_W) + ((32'(outputs) + 32'(1) + 32'(two)) << 2)
          + 32'(BURST_BYTES - 1);
    return BURSTS_W'(bytes >> BURST_SHIFT);
  endfunction

  logic [INDEX_W-1:0] slots;
  logic [FILL_W-1:0] fill;
  logic stall_now;
  logic verdict_wait;
  logic outcome_now;
  logic rise;
  logic restart_now;
  logic accept;
  logic aw_done;
  logic w_last_done;
  logic b_done;
  logic [PAGE_W-1:0] slot_page;
  logic [MEM_ADDR_W-1:0] expected_addr;

  assign slots = INDEX_W'(i_ring_slots);
  assign fill = ring_fill(o_producer, i_consumer, slots);
  assign aw_done = o_mem_awvalid && i_mem_awready;
  assign w_last_done = o_mem_wvalid && i_mem_wready && o_mem_wlast;
  assign b_done = i_mem_bvalid && o_mem_bready;
  assign outcome_now = o_events[EV_FRAME] || o_events[EV_OVERFLOW] || o_events[EV_WRITE_ERROR];

  // restart and start decision as the unit page gives them
  logic valid_r;
  logic enable_prev_r;
  logic restart_pending_r;
  logic restart_prev_r;
  logic header_prev_r;
  logic word_prev_r;
  logic accept_prev_r;
  logic [INDEX_W-1:0] producer_prev_r;

  assign rise = i_enable && !enable_prev_r;
  assign restart_now = restart_pending_r && o_idle;
  assign accept = i_header_valid && o_idle && !restart_pending_r && (fill < FILL_W'(slots));

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n;
    if (!i_rst_n) begin
      enable_prev_r <= 1'b0;
      restart_pending_r <= 1'b1;
      restart_prev_r <= 1'b0;
      header_prev_r <= 1'b0;
      word_prev_r <= 1'b0;
      accept_prev_r <= 1'b0;
      producer_prev_r <= '0;
    end else begin
      enable_prev_r <= i_enable;
      restart_pending_r <= rise || (restart_pending_r && !o_idle);
      restart_prev_r <= restart_now;
      header_prev_r <= i_header_valid;
      word_prev_r <= i_valid;
      accept_prev_r <= accept;
      producer_prev_r <= o_producer;
    end
  end

  // bursts on the bus. The W channel may run ahead of the address it waits
  // for, but only into the burst raised on AW, so w_open_r may pass
  // aw_open_r by that one burst.
  logic [COUNT_W-1:0] aw_open_r;
  logic [COUNT_W-1:0] w_open_r;
  logic [ BEAT_W-1:0] w_beat_r;
  logic               w_raised;
  logic               w_ahead;
  logic               both_open;

  assign w_raised  = w_open_r < aw_open_r + COUNT_W'(o_mem_awvalid);
  assign w_ahead   = w_open_r > aw_open_r;
  assign both_open = (aw_open_r != '0) && (w_open_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
      w_beat_r  <= '0;
    end else begin
      aw_open_r <= aw_open_r + COUNT_W'(aw_done) - COUNT_W'(b_done);
      w_open_r  <= w_open_r + COUNT_W'(w_last_done) - COUNT_W'(b_done);
      if (o_mem_wvalid && i_mem_wready) begin
        w_beat_r <= w_beat_r + 1'b1;
      end
    end
  end

  // AW and W held while stalled
  logic                  aw_wait_r;
  logic                  w_wait_r;
  logic [MEM_ADDR_W-1:0] awaddr_prev_r;
  logic [           7:0] awlen_prev_r;
  logic [           2:0] awsize_prev_r;
  logic [           1:0] awburst_prev_r;
  logic [MEM_DATA_W-1:0] wdata_prev_r;
  logic [MEM_STRB_W-1:0] wstrb_prev_r;
  logic                  wlast_prev_r;
  logic                  aw_held;
  logic                  w_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else begin
      aw_wait_r <= o_mem_awvalid && !i_mem_awready;
      w_wait_r  <= o_mem_wvalid && !i_mem_wready;
    end
    awaddr_prev_r  <= o_mem_awaddr;
    awlen_prev_r   <= o_mem_awlen;
    awsize_prev_r  <= o_mem_awsize;
    awburst_prev_r <= o_mem_awburst;
    wdata_prev_r   <= o_mem_wdata;
    wstrb_prev_r   <= o_mem_wstrb;
    wlast_prev_r   <= o_mem_wlast;
  end

  assign aw_held = o_mem_awvalid && (o_mem_awaddr == awaddr_prev_r) && (o_mem_awlen == awlen_prev_r)
                 && (o_mem_awsize == awsize_prev_r) && (o_mem_awburst == awburst_prev_r);
  assign w_held = o_mem_wvalid && (o_mem_wdata == wdata_prev_r) && (o_mem_wstrb == wstrb_prev_r)
                && (o_mem_wlast == wlast_prev_r);

  // frame in flight
  logic frame_seen_r;
  logic frame_open_r;
  logic [BURSTS_W-1:0] frame_bursts_r;
  logic [BURSTS_W-1:0] frame_aw_r;
  logic [BURSTS_W-1:0] frame_b_r;
  logic frame_error_r;
  logic frame_overflow_r;
  logic frame_body_done_r;
  logic frame_stalled_r;
  logic [1:0] frame_outcomes_r;
  logic [PROGRESS_W-1:0] progress_r;

  // The slave may hold AWREADY low until it has taken WLAST of the burst.
  // Body words in consecutive clocks, above the S peak of one word every two
  // clocks, count as a stall as well.
  assign stall_now = (o_mem_awvalid && !i_mem_awready && w_ahead) || (o_mem_wvalid && !i_mem_wready)
                   || (both_open && !i_mem_bvalid)
                   || (i_mem_bvalid && (i_mem_bresp != RESP_OKAY)) || verdict_wait
                   || (i_valid && word_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_seen_r <= 1'b0;
      frame_open_r <= 1'b0;
      frame_bursts_r <= '0;
      frame_aw_r <= '0;
      frame_b_r <= '0;
      frame_error_r <= 1'b0;
      frame_overflow_r <= 1'b0;
      frame_body_done_r <= 1'b0;
      frame_stalled_r <= 1'b0;
      frame_outcomes_r <= '0;
      progress_r <= '0;
    end else if (accept) begin
      frame_seen_r <= 1'b1;
      frame_open_r <= 1'b1;
      frame_bursts_r <= frame_bursts(i_header.outputs, i_header.flags[FLAG_TWO_TRAILERS]);
      frame_aw_r <= '0;
      frame_b_r <= '0;
      frame_error_r <= 1'b0;
      frame_overflow_r <= 1'b0;
      frame_body_done_r <= (i_header.outputs == '0);
      frame_stalled_r <= 1'b0;
      frame_outcomes_r <= '0;
      progress_r <= '0;
    end else begin
      if (o_idle) begin
        frame_open_r <= 1'b0;
      end
      if (aw_done) begin
        frame_aw_r <= frame_aw_r + 1'b1;
      end
      if (b_done) begin
        frame_b_r <= frame_b_r + 1'b1;
      end
      if (b_done && (i_mem_bresp != RESP_OKAY)) begin
        frame_error_r <= 1'b1;
      end
      if (o_events[EV_OVERFLOW]) begin
        frame_overflow_r <= 1'b1;
      end
      if (frame_open_r && i_valid && i_last) begin
        frame_body_done_r <= 1'b1;
      end
      if (frame_open_r && stall_now) begin
        frame_stalled_r <= 1'b1;
      end
      if (outcome_now && (frame_outcomes_r != '1)) begin
        frame_outcomes_r <= frame_outcomes_r + 1'b1;
      end
      if (frame_open_r && frame_body_done_r && (progress_r != '1)) begin
        progress_r <= progress_r + 1'b1;
      end
    end
  end

  // the burst address a frame in slot P mod S must use next
  assign slot_page = PAGE_W'(i_ring_base[MEM_ADDR_W-1:PAGE_SHIFT]) + PAGE_W'(index_slot(
      o_producer, slots
  )) * PAGE_W'(i_slot_pages);
  assign expected_addr = {slot_page, {PAGE_SHIFT{1'b0}}} + (MEM_ADDR_W'(frame_aw_r) << BURST_SHIFT);

  // body stream seen from the datapath
  logic              header_seen_r;
  logic              in_body_r;
  logic [      15:0] words_r;
  logic [      15:0] outputs_r;
  logic              two_r;
  logic [SHOT_W-1:0] shot_r;
  logic [ GAP_W-1:0] gap_r;
  logic              verdict_due;
  logic              verdict_now;
  logic              verdict_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_seen_r <= 1'b0;
      in_body_r <= 1'b0;
      words_r <= '0;
      outputs_r <= '0;
      two_r <= 1'b0;
      shot_r <= '0;
      gap_r <= '0;
      verdict_held_r <= 1'b0;
    end else if (i_header_valid) begin
      header_seen_r <= 1'b1;
      in_body_r <= (i_header.outputs != '0);
      words_r <= '0;
      outputs_r <= i_header.outputs;
      two_r <= i_header.flags[FLAG_TWO_TRAILERS];
      shot_r <= i_header_shot;
      gap_r <= GAP_W'(1);
      verdict_held_r <= 1'b0;
    end else begin
      if (verdict_now) begin
        verdict_held_r <= 1'b1;
      end
      if (gap_r != '1) begin
        gap_r <= gap_r + 1'b1;
      end
      if (i_valid) begin
        in_body_r <= !i_last;
        words_r   <= words_r + 1'b1;
      end
    end
  end

  // ring configuration, seen again one clock later
  logic [          MEM_ADDR_W-1:0] ring_base_prev_r;
  logic [$clog2(RING_SLOTS_MAX):0] ring_slots_prev_r;
  logic [                    15:0] slot_pages_prev_r;
  logic [$clog2(RING_SLOTS_MAX):0] consumer_prev_r;

  always_ff @(posedge i_clk) begin
    ring_base_prev_r  <= i_ring_base;
    ring_slots_prev_r <= i_ring_slots;
    slot_pages_prev_r <= i_slot_pages;
    consumer_prev_r   <= i_consumer;
  end

  logic config_stable;
  logic consumer_legal;
  logic consumer_forward;
  logic rewind_now;
  logic ring_rewound;
  logic rewound_r;
  logic header_fits;

  assign config_stable = (i_ring_base == ring_base_prev_r) && (i_ring_slots == ring_slots_prev_r)
                       && (i_slot_pages == slot_pages_prev_r);
  // the host releases published frames, and rewinds C to 0 only around a
  // ring restart, while ENABLE is low or the restart waits
  assign consumer_forward = ring_fill(
      o_producer, i_consumer, slots
  ) <= ring_fill(
      o_producer, INDEX_W'(consumer_prev_r), slots
  );
  assign rewind_now = valid_r && !restart_prev_r && !consumer_forward;
  assign ring_rewound = rewind_now || rewound_r;
  assign consumer_legal = restart_prev_r ? (i_consumer == '0)
                        : (consumer_forward || ((i_consumer == '0)
                                                && (!i_enable || !enable_prev_r || restart_pending_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart_prev_r) begin
      rewound_r <= 1'b0;
    end else if (rewind_now) begin
      rewound_r <= 1'b1;
    end
  end

  // the commit check of the frame size against the slot
  assign header_fits = (32'(i_header.outputs) + 32'(HEADER_BEATS * 2 + 1)
                       + 32'(i_header.flags[FLAG_TWO_TRAILERS]))
                    <= (32'(i_slot_pages) << (PAGE_SHIFT - 2));

  // the verdict of a frame is on the inputs in the clock of its last body
  // word. A frame without outputs may wait for it, and once shown it stays
  // until the fourth clock after the header, when the unit first looks.
  assign verdict_due = header_seen_r && (!in_body_r || (i_valid && i_last));
  assign verdict_now = verdict_due && (i_trailer_shot == shot_r);
  assign verdict_wait = header_seen_r && !in_body_r && !verdict_held_r && !verdict_now;

  // environment and properties, one term each
  typedef enum int {
    ENV_CONFIG,
    ENV_SLOTS,
    ENV_PAGES,
    ENV_CONSUMER_RANGE,
    ENV_CONSUMER_RESET,
    ENV_CONSUMER_MOVE,
    ENV_HEADER,
    ENV_BODY_PLACE,
    ENV_BODY_FIRST,
    ENV_BODY_LAST,
    ENV_TRAILER,
    ENV_RESPONSE,
    ENV_RESPONSE_ADDRESS,
    ENV_RESPONSE_ID,
    ENV_COUNT
  } env_e;

  typedef enum int {
    POINTERS_FILL,
    POINTERS_RESET,
    POINTERS_RESTART,
    POINTERS_ADVANCE,
    POINTERS_HOLD,
    START_DECISION,
    START_NO_HEADER,
    START_ALONE,
    START_IDLE,
    BURST_FREE,
    BURST_ADDRESS,
    BURST_COUNT,
    BURST_SHAPE,
    BURST_OUTSTANDING,
    BURST_RESPONSE,
    BURST_HELD,
    DATA_RAISED,
    DATA_LAST,
    DATA_STROBES,
    DATA_HELD,
    OUTCOME_PUBLISH,
    OUTCOME_ERROR,
    OUTCOME_ONCE,
    OUTCOME_CLOSED,
    PROGRESS_BOUND,
    PROGRESS_NO_DROP,
    CHECK_COUNT
  } check_e;

  logic [  ENV_COUNT-1:0] env;
  logic [CHECK_COUNT-1:0] check;

  // ring configuration and consumer index from the host
  assign env[ENV_CONFIG] = !valid_r || config_stable;
  assign env[ENV_SLOTS] = (i_ring_slots != '0) && (i_ring_slots <= ($clog2(
      RING_SLOTS_MAX
  ) + 1)'(RING_SLOTS_MAX));
  assign env[ENV_PAGES] = (i_slot_pages != '0) && (32'(i_slot_pages) <= SLOT_PAGES_MAX);
  assign env[ENV_CONSUMER_RANGE] = FILL_W'(i_consumer) < FILL_W'({slots, 1'b0});
  assign env[ENV_CONSUMER_RESET] = valid_r || (i_consumer == '0);
  assign env[ENV_CONSUMER_MOVE] = !valid_r || consumer_legal;

  // header and body from the datapath
  // after a frame without outputs, the next header waits for its verdict and
  // leaves the unit the clocks to take it
  assign env[ENV_HEADER] = !i_header_valid
                        || (!in_body_r && header_fits
                            && (!header_seen_r || (outputs_r != '0)
                                || (verdict_held_r && (gap_r >= GAP_W'(HEADER_GAP)))));
  assign env[ENV_BODY_PLACE] = !i_valid || (in_body_r && !i_header_valid
                                            && (gap_r >= GAP_W'(HEADER_GAP)));
  assign env[ENV_BODY_FIRST] = !i_valid || (i_first == (words_r == '0));
  assign env[ENV_BODY_LAST] = !i_valid || (i_last == (words_r + 1'b1 == outputs_r));
  assign env[ENV_TRAILER] = !((i_valid && i_last)
                              || (verdict_held_r && (outputs_r == '0) && (gap_r <= GAP_W'(HEADER_BEATS))))
                         || (i_trailer_shot == shot_r);

  // responses only to bursts on the bus
  assign env[ENV_RESPONSE] = !i_mem_bvalid || (w_open_r != '0);
  assign env[ENV_RESPONSE_ADDRESS] = !i_mem_bvalid || (aw_open_r != '0);
  assign env[ENV_RESPONSE_ID] = !i_mem_bvalid || (i_mem_bid == '0);

  // ring pointers
  assign check[POINTERS_FILL] = ((fill <= FILL_W'(slots)) || ring_rewound)
                             && (FILL_W'(o_producer) < FILL_W'({slots, 1'b0}));
  assign check[POINTERS_RESET] = valid_r || (o_producer == '0);
  assign check[POINTERS_RESTART] = !valid_r || !restart_prev_r || (o_producer == '0);
  assign check[POINTERS_ADVANCE] = !valid_r || restart_prev_r || !o_events[EV_FRAME]
                                || (o_producer == index_next(
      producer_prev_r, slots
  ));
  assign check[POINTERS_HOLD] = !valid_r || restart_prev_r || o_events[EV_FRAME]
                             || (o_producer == producer_prev_r);

  // start decision, one frame in flight
  assign check[START_DECISION] = !header_prev_r || (o_events[EV_RING_FULL] == !accept_prev_r);
  assign check[START_NO_HEADER] = header_prev_r || !o_events[EV_RING_FULL];
  assign check[START_ALONE] = !accept || ((aw_open_r == '0) && (w_open_r == '0)
                                          && !o_mem_awvalid && !o_mem_wvalid);
  assign check[START_IDLE] = frame_open_r || o_idle;

  // bursts of the frame in flight
  assign check[BURST_FREE] = !o_mem_awvalid
                          || (frame_open_r && ((fill < FILL_W'(slots)) || ring_rewound));
  assign check[BURST_ADDRESS] = !o_mem_awvalid || (o_mem_awaddr == expected_addr);
  assign check[BURST_COUNT] = !o_mem_awvalid || (frame_aw_r < frame_bursts_r);
  assign check[BURST_SHAPE] = !o_mem_awvalid
                           || ((o_mem_awaddr[BURST_SHIFT-1:0] == '0)
                               && (o_mem_awlen == 8'(BURST_BEATS - 1))
                               && (o_mem_awsize == 3'($clog2(
      MEM_STRB_W
  ))) && (o_mem_awburst == BURST_INCR) && (o_mem_awid == '0) && !o_mem_awlock &&
      (o_mem_awcache == CACHE_MODIFIABLE) && (o_mem_awprot == '0) && (o_mem_awqos == '0));
  assign check[BURST_OUTSTANDING] = 32'(aw_open_r) + 32'(o_mem_awvalid) <= OUTSTANDING_MAX;
  assign check[BURST_RESPONSE] = !b_done || frame_open_r;
  assign check[BURST_HELD] = !aw_wait_r || aw_held;

  // write data, never of a burst not yet raised
  assign check[DATA_RAISED] = !o_mem_wvalid || w_raised;
  assign check[DATA_LAST] = !o_mem_wvalid || (o_mem_wlast == (w_beat_r == '1));
  assign check[DATA_STROBES] = !o_mem_wvalid || (o_mem_wstrb == '1);
  assign check[DATA_HELD] = !w_wait_r || w_held;

  // outcome of every frame
  assign check[OUTCOME_PUBLISH] = !o_events[EV_FRAME]
                               || (frame_open_r && frame_body_done_r && !frame_error_r
                                   && !frame_overflow_r && (frame_aw_r == frame_bursts_r)
                                   && (frame_b_r == frame_bursts_r));
  assign check[OUTCOME_ERROR] = !o_events[EV_WRITE_ERROR]
                             || (frame_open_r && frame_error_r && !frame_overflow_r
                                 && (frame_aw_r == frame_bursts_r) && (frame_b_r == frame_bursts_r));
  assign check[OUTCOME_ONCE] = !outcome_now || (frame_open_r && (frame_outcomes_r == '0));
  assign check[OUTCOME_CLOSED] = !accept || !frame_seen_r
                              || (32'(frame_outcomes_r) + 32'(outcome_now) == 1);

  // progress with a slave that never stalls
  assign check[PROGRESS_BOUND] = !frame_open_r || frame_stalled_r
                              || (32'(progress_r) <= PROGRESS_CLOCKS);
  assign check[PROGRESS_NO_DROP] = !(o_events[EV_OVERFLOW] || o_events[EV_WRITE_ERROR])
                                || frame_stalled_r;

`ifdef FORMAL
  // environment, one assumption a term, so that a run can leave some out
  env_config :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_CONFIG]);
  env_slots :
  assume property (@(posedge i_clk) env[ENV_SLOTS]);
  env_pages :
  assume property (@(posedge i_clk) env[ENV_PAGES]);
  env_consumer_range :
  assume property (@(posedge i_clk) env[ENV_CONSUMER_RANGE]);
  env_consumer_reset :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_CONSUMER_RESET]);
  env_consumer_move :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_CONSUMER_MOVE]);
  env_header :
  assume property (@(posedge i_clk) env[ENV_HEADER]);
  env_body_place :
  assume property (@(posedge i_clk) env[ENV_BODY_PLACE]);
  env_body_first :
  assume property (@(posedge i_clk) env[ENV_BODY_FIRST]);
  env_body_last :
  assume property (@(posedge i_clk) env[ENV_BODY_LAST]);
  env_trailer :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_TRAILER]);
  env_response :
  assume property (@(posedge i_clk) env[ENV_RESPONSE]);
  env_response_address :
  assume property (@(posedge i_clk) env[ENV_RESPONSE_ADDRESS]);
  env_response_id :
  assume property (@(posedge i_clk) env[ENV_RESPONSE_ID]);

  pointers_fill :
  assert property (@(posedge i_clk) !i_rst_n || check[POINTERS_FILL]);
  pointers_reset :
  assert property (@(posedge i_clk) !i_rst_n || check[POINTERS_RESET]);
  pointers_restart :
  assert property (@(posedge i_clk) !i_rst_n || check[POINTERS_RESTART]);
  pointers_advance :
  assert property (@(posedge i_clk) !i_rst_n || check[POINTERS_ADVANCE]);
  pointers_hold :
  assert property (@(posedge i_clk) !i_rst_n || check[POINTERS_HOLD]);
  start_decision :
  assert property (@(posedge i_clk) !i_rst_n || check[START_DECISION]);
  start_no_header :
  assert property (@(posedge i_clk) !i_rst_n || check[START_NO_HEADER]);
  start_alone :
  assert property (@(posedge i_clk) !i_rst_n || check[START_ALONE]);
  start_idle :
  assert property (@(posedge i_clk) !i_rst_n || check[START_IDLE]);
  burst_free :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_FREE]);
  burst_address :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_ADDRESS]);
  burst_count :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_COUNT]);
  burst_shape :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_SHAPE]);
  burst_outstanding :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_OUTSTANDING]);
  burst_response :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_RESPONSE]);
  burst_held :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_HELD]);
  data_raised :
  assert property (@(posedge i_clk) !i_rst_n || check[DATA_RAISED]);
  data_last :
  assert property (@(posedge i_clk) !i_rst_n || check[DATA_LAST]);
  data_strobes :
  assert property (@(posedge i_clk) !i_rst_n || check[DATA_STROBES]);
  data_held :
  assert property (@(posedge i_clk) !i_rst_n || check[DATA_HELD]);
  outcome_publish :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_PUBLISH]);
  outcome_error :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_ERROR]);
  outcome_once :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_ONCE]);
  outcome_closed :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_CLOSED]);
  progress_bound :
  assert property (@(posedge i_clk) !i_rst_n || check[PROGRESS_BOUND]);
  progress_no_drop :
  assert property (@(posedge i_clk) !i_rst_n || check[PROGRESS_NO_DROP]);

  // reachability
  cover_publish :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_FRAME]);
  cover_drop_full :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_RING_FULL] && (fill == FILL_W'(slots)));
  cover_write_error :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_WRITE_ERROR]);
  cover_restart :
  cover property (@(posedge i_clk) i_rst_n && restart_prev_r && (producer_prev_r != '0));
`else
  logic [CHECK_COUNT-1:0] check_r;

  mth_props_terms #(
      .NAME("mth_dma_ring_props"),
      .ENV_COUNT(ENV_COUNT),
      .CHECK_COUNT(CHECK_COUNT)
  ) u_terms (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_env  (env),
      .i_check(check),
      .o_check(check_r)
  );

  pointers_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_FILL])
  else $error("mth_dma_ring_props: producer more than S ahead of the consumer");
  pointers_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_RESET])
  else $error("mth_dma_ring_props: producer not 0 after reset");
  pointers_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_RESTART])
  else $error("mth_dma_ring_props: producer not restarted");
  pointers_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_ADVANCE])
  else $error("mth_dma_ring_props: publication did not advance the producer by one");
  pointers_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_HOLD])
  else $error("mth_dma_ring_props: producer moved without a publication");
  start_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[START_DECISION])
  else $error("mth_dma_ring_props: wrong start decision");
  start_no_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[START_NO_HEADER])
  else $error("mth_dma_ring_props: drop without a header");
  start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[START_ALONE])
  else $error("mth_dma_ring_props: frame started with bursts of the previous one open");
  start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[START_IDLE])
  else $error("mth_dma_ring_props: busy without a frame in flight");
  burst_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_FREE])
  else $error("mth_dma_ring_props: burst into a slot that holds an unreleased frame");
  burst_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_ADDRESS])
  else $error("mth_dma_ring_props: burst address not the next one of slot P mod S");
  burst_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_COUNT])
  else $error("mth_dma_ring_props: more bursts than the frame needs");
  burst_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_SHAPE])
  else
    $error(
        "mth_dma_ring_props: burst not 32 beats of 8 bytes at a 256-byte boundary with the fixed AW fields"
    );
  burst_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_OUTSTANDING])
  else $error("mth_dma_ring_props: more than eight bursts outstanding");
  burst_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_RESPONSE])
  else $error("mth_dma_ring_props: response outside a frame");
  burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_HELD])
  else $error("mth_dma_ring_props: address dropped or changed while stalled");
  data_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_RAISED])
  else $error("mth_dma_ring_props: write data of a burst not yet raised");
  data_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_LAST])
  else $error("mth_dma_ring_props: WLAST not on beat 32 of a burst");
  data_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_STROBES])
  else $error("mth_dma_ring_props: write beat without all strobes");
  data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_HELD])
  else $error("mth_dma_ring_props: write beat dropped or changed while stalled");
  outcome_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_PUBLISH])
  else $error("mth_dma_ring_props: frame published before all its responses were OKAY");
  outcome_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_ERROR])
  else $error("mth_dma_ring_props: write error raised for the wrong frame");
  outcome_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_ONCE])
  else $error("mth_dma_ring_props: second outcome for one frame");
  outcome_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_CLOSED])
  else $error("mth_dma_ring_props: frame closed without an outcome");
  progress_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[PROGRESS_BOUND])
  else $error("mth_dma_ring_props: frame not published within the bound");
  progress_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[PROGRESS_NO_DROP])
  else $error("mth_dma_ring_props: frame dropped with a slave that never stalls");
`endif

endmodule

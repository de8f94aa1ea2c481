module mth_dma_events_props
  import mth_pkg::*;
#(
    parameter int GROUP_CLOCKS = 8,
    parameter int BURST_CLOCKS = 6,
    parameter int ROOM_CLOCKS  = 8
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_enable,
    input logic    [      MEM_ADDR_W-1:0] i_event_base,
    input logic    [   EVENT_INDEX_W-1:0] i_event_records,
    input logic    [   EVENT_INDEX_W-1:0] i_event_consumer,
    input logic    [   EVENT_INDEX_W-1:0] o_event_producer,
    input logic                           i_event_valid,
    input event_t                         i_event,
    input logic                           i_group_end,
    input logic                           i_group_more,
    input logic    [          SHOT_W-1:0] i_group_pair,
    input logic    [   EVENT_LIMIT_W-1:0] o_event_room,
    input logic                           o_idle,
    input logic                           o_mem_awvalid,
    input logic                           i_mem_awready,
    input logic    [        MEM_ID_W-1:0] o_mem_awid,
    input logic    [      MEM_ADDR_W-1:0] o_mem_awaddr,
    input logic    [                 7:0] o_mem_awlen,
    input logic    [                 2:0] o_mem_awsize,
    input logic    [                 1:0] o_mem_awburst,
    input logic                           o_mem_awlock,
    input logic    [                 3:0] o_mem_awcache,
    input logic    [                 2:0] o_mem_awprot,
    input logic    [                 3:0] o_mem_awqos,
    input logic                           o_mem_wvalid,
    input logic                           i_mem_wready,
    input logic    [      MEM_DATA_W-1:0] o_mem_wdata,
    input logic    [      MEM_STRB_W-1:0] o_mem_wstrb,
    input logic                           o_mem_wlast,
    input logic                           i_mem_bvalid,
    input logic                           o_mem_bready,
    input logic    [        MEM_ID_W-1:0] i_mem_bid,
    input logic    [                 1:0] i_mem_bresp,
    input logic    [        EV_COUNT-1:0] o_events
);

  localparam int INDEX_W = EVENT_INDEX_W;
  localparam int WIDE_W = INDEX_W + 1;
  localparam int COUNT_W = EVENT_LIMIT_W;
  localparam int BLOCK_W = $clog2(EVENT_BURST_BEATS);
  localparam int RECORD_SHIFT = $clog2(MEM_STRB_W);
  localparam int PAGE_SHIFT = 12;
  localparam int QUEUE_W = 4;
  localparam int QUEUE_SIZE = 2 ** QUEUE_W;
  localparam int OPEN_W = QUEUE_W + 1;
  localparam int OUTSTANDING_MAX = 8;
  localparam int ROOM_W = $clog2(ROOM_CLOCKS + 1);
  localparam int PROGRESS_MAX = GROUP_CLOCKS + EVENT_BUFFER_RECORDS
                              + BURST_CLOCKS * (EVENT_BUFFER_RECORDS / EVENT_BURST_BEATS + 1);
  localparam int PROGRESS_W = $clog2(PROGRESS_MAX + 2);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // (P - C) mod 2R
  function automatic logic [WIDE_W-1:0] ring_fill(logic [INDEX_W-1:0] producer,
                                                  logic [INDEX_W-1:0] consumer,
                                                  logic [INDEX_W-1:0] records);
    if (producer >= consumer) begin
      return WIDE_W'(producer) - WIDE_W'(consumer);
    end
    return WIDE_W'(producer) + WIDE_W'({records, 1'b0}) - WIDE_W'(consumer);
  endfunction

  // (index + step) mod 2R, for a step of at most 2R
  function automatic logic [INDEX_W-1:0] index_add(logic [INDEX_W-1:0] index,
                                                   logic [WIDE_W-1:0] step,
                                                   logic [INDEX_W-1:0] records);
    logic [WIDE_W:0] sum;
    sum = (WIDE_W + 1)'(index) + (WIDE_W + 1)'(step);
    if (sum >= (WIDE_W + 1)'({records, 1'b0})) begin
      return INDEX_W'(sum - (WIDE_W + 1)'({records, 1'b0}));
    end
    return INDEX_W'(sum);
  endfunction

  function automatic logic [INDEX_W-1:0] index_slot(logic [INDEX_W-1:0] index,
                                                    logic [INDEX_W-1:0] records);
    if (index >= records) begin
      return index - records;
    end
    return index;
  endfunction

  logic [INDEX_W-1:0] records;
  logic [WIDE_W-1:0] fill;
  logic [WIDE_W-1:0] free;
  logic [COUNT_W-1:0] room_expected;
  logic aw_done;
  logic w_done;
  logic b_done;
  logic event_aw;
  logic event_group;
  logic event_error;
  logic outcome_now;

  assign records = i_event_records;
  assign fill = ring_fill(o_event_producer, i_event_consumer, records);
  assign free = (fill <= WIDE_W'(records)) ? WIDE_W'(records) - fill : '0;
  assign room_expected = (free >= WIDE_W'(EVENT_LIMIT_MAX)) ? COUNT_W'(EVENT_LIMIT_MAX) : COUNT_W'(free);
  assign aw_done = o_mem_awvalid && i_mem_awready;
  assign w_done = o_mem_wvalid && i_mem_wready;
  assign b_done = i_mem_bvalid && o_mem_bready;
  assign event_group = o_events[EV_EVENT_GROUP];
  assign event_error = o_events[EV_EVENT_ERROR];
  assign outcome_now = event_group || event_error;

  // frame bursts are always 32 beats and event bursts at most 8, so the
  // length tells the kinds apart on the shared channels
  assign event_aw = o_mem_awvalid && (o_mem_awlen != 8'(BURST_BEATS - 1));

  // restart, as for the frame ring
  logic valid_r;
  logic enable_prev_r;
  logic restart_pending_r;
  logic restart_held_r;
  logic event_restart_r;
  logic restart_prev_r;
  logic restart_now;
  logic [INDEX_W-1:0] producer_prev_r;
  logic [INDEX_W-1:0] consumer_prev_r;

  assign restart_now = restart_pending_r && o_idle;

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n;
    if (!i_rst_n) begin
      enable_prev_r <= 1'b0;
      restart_pending_r <= 1'b1;
      restart_prev_r <= 1'b0;
      producer_prev_r <= '0;
      consumer_prev_r <= '0;
    end else begin
      enable_prev_r <= i_enable;
      restart_pending_r <= (i_enable && !enable_prev_r) || (restart_pending_r && !o_idle);
      restart_prev_r <= restart_now;
      producer_prev_r <= o_event_producer;
      consumer_prev_r <= i_event_consumer;
    end
  end

  // bursts on the bus in address order. Every entry is pushed at its address,
  // left by the W channel at its last beat and by the B channel at its response.
  // The W channel may run ahead into the burst raised on AW and no further,
  // whose kind and length are then read off the AW channel.
  logic [QUEUE_SIZE-1:0] queue_event_r;
  logic [QUEUE_SIZE-1:0][7:0] queue_last_r;
  logic [QUEUE_W-1:0] aw_ptr_r;
  logic [QUEUE_W-1:0] w_ptr_r;
  logic [QUEUE_W-1:0] b_ptr_r;
  logic [OPEN_W-1:0] aw_open_r;
  logic [OPEN_W-1:0] w_open_r;
  logic [7:0] w_beat_r;
  logic w_accepted;
  logic w_raised;
  logic w_ahead;
  logic both_open;
  logic w_event;
  logic [7:0] w_last_beat;
  logic b_event;

  assign w_accepted = w_open_r < aw_open_r;
  assign w_raised = w_accepted || ((w_open_r == aw_open_r) && o_mem_awvalid);
  assign w_ahead = w_open_r > aw_open_r;
  assign both_open = (aw_open_r != '0) && (w_open_r != '0);
  assign w_event = w_accepted ? queue_event_r[w_ptr_r] : event_aw;
  assign w_last_beat = w_accepted ? queue_last_r[w_ptr_r] : o_mem_awlen;
  assign b_event = queue_event_r[b_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_event_r <= '0;
      queue_last_r <= '0;
      aw_ptr_r <= '0;
      w_ptr_r <= '0;
      b_ptr_r <= '0;
      aw_open_r <= '0;
      w_open_r <= '0;
      w_beat_r <= '0;
    end else begin
      if (aw_done) begin
        queue_event_r[aw_ptr_r] <= event_aw;
        queue_last_r[aw_ptr_r] <= o_mem_awlen;
        aw_ptr_r <= aw_ptr_r + 1'b1;
      end
      if (w_done && o_mem_wlast) begin
        w_ptr_r  <= w_ptr_r + 1'b1;
        w_beat_r <= '0;
      end else if (w_done) begin
        w_beat_r <= w_beat_r + 1'b1;
      end
      if (b_done) begin
        b_ptr_r <= b_ptr_r + 1'b1;
      end
      aw_open_r <= aw_open_r + OPEN_W'(aw_done) - OPEN_W'(b_done);
      w_open_r  <= w_open_r + OPEN_W'(w_done && o_mem_wlast) - OPEN_W'(b_done);
    end
  end

  // AW and W held while stalled
  logic aw_wait_r;
  logic w_wait_r;
  logic [MEM_ID_W-1:0] awid_prev_r;
  logic [MEM_ADDR_W-1:0] awaddr_prev_r;
  logic [7:0] awlen_prev_r;
  logic [2:0] awsize_prev_r;
  logic [1:0] awburst_prev_r;
  logic awlock_prev_r;
  logic [3:0] awcache_prev_r;
  logic [2:0] awprot_prev_r;
  logic [3:0] awqos_prev_r;
  logic [MEM_DATA_W-1:0] wdata_prev_r;
  logic [MEM_STRB_W-1:0] wstrb_prev_r;
  logic wlast_prev_r;
  logic aw_held;
  logic w_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else begin
      aw_wait_r <= o_mem_awvalid && !i_mem_awready;
      w_wait_r  <= o_mem_wvalid && !i_mem_wready;
    end
    awid_prev_r <= o_mem_awid;
    awaddr_prev_r <= o_mem_awaddr;
    awlen_prev_r <= o_mem_awlen;
    awsize_prev_r <= o_mem_awsize;
    awburst_prev_r <= o_mem_awburst;
    awlock_prev_r <= o_mem_awlock;
    awcache_prev_r <= o_mem_awcache;
    awprot_prev_r <= o_mem_awprot;
    awqos_prev_r <= o_mem_awqos;
    wdata_prev_r <= o_mem_wdata;
    wstrb_prev_r <= o_mem_wstrb;
    wlast_prev_r <= o_mem_wlast;
  end

  assign aw_held = o_mem_awvalid && (o_mem_awid == awid_prev_r) && (o_mem_awaddr == awaddr_prev_r)
                 && (o_mem_awlen == awlen_prev_r) && (o_mem_awsize == awsize_prev_r)
                 && (o_mem_awburst == awburst_prev_r) && (o_mem_awlock == awlock_prev_r)
                 && (o_mem_awcache == awcache_prev_r) && (o_mem_awprot == awprot_prev_r)
                 && (o_mem_awqos == awqos_prev_r);
  assign w_held = o_mem_wvalid && (o_mem_wdata == wdata_prev_r) && (o_mem_wstrb == wstrb_prev_r)
                && (o_mem_wlast == wlast_prev_r);

  // records from the datapath, counted per group
  logic event_valid_prev_r;
  logic [COUNT_W-1:0] taken_r;
  logic [COUNT_W-1:0] room_first_r;
  logic [COUNT_W-1:0] taken_now;

  assign taken_now = taken_r + COUNT_W'(i_event_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_prev_r <= 1'b0;
      taken_r <= '0;
      room_first_r <= '0;
    end else begin
      event_valid_prev_r <= i_event_valid;
      if (i_group_end) begin
        taken_r <= '0;
      end else begin
        taken_r <= taken_now;
      end
      if (i_event_valid && (taken_r == '0)) begin
        room_first_r <= o_event_room;
      end
    end
  end

  // the group from its first record to its outcome. The records of the
  // group are followed at one chosen position, which stays put during a
  // group and moves on by one after it; in a proof it starts anywhere.
  logic group_active_r;
  logic group_ended_r;
  logic [COUNT_W-1:0] group_records_r;
  logic group_more_r;
  logic [EVENT_PAIR_W-1:0] group_pair_r;
  logic [WIDE_W-1:0] group_aw_r;
  logic [WIDE_W-1:0] group_w_r;
  logic [OPEN_W-1:0] group_bursts_r;
  logic [OPEN_W-1:0] group_b_r;
  logic group_error_r;
  logic group_stalled_r;
  logic [PROGRESS_W-1:0] progress_r;
  logic [PROGRESS_W-1:0] group_bound_r;
  logic [COUNT_W-1:0] chosen_r;
  logic [WORD_W-1:0] chosen_event_r;
  logic group_first;
  logic group_done;
  logic stall_now;

  // blocks of 8 indexes that the group's bursts cover
  logic [COUNT_W-1:0] group_blocks;

  assign group_blocks = (COUNT_W'(o_event_producer[BLOCK_W-1:0]) + taken_now
                         + COUNT_W'(EVENT_BURST_BEATS - 1)) >> BLOCK_W;
  assign group_first = i_event_valid && (taken_r == '0);
  assign group_done = group_ended_r && (group_aw_r == WIDE_W'(group_records_r))
                    && (group_w_r == WIDE_W'(group_records_r)) && (group_b_r == group_bursts_r);
  // the slave may hold AWREADY low until it has taken WLAST of the burst
  assign stall_now = (o_mem_awvalid && !i_mem_awready && w_ahead) || (o_mem_wvalid && !i_mem_wready)
                   || (both_open && !i_mem_bvalid)
                   || (i_mem_bvalid && (i_mem_bresp != RESP_OKAY))
                   || (o_mem_awvalid && !event_aw) || (aw_open_r != group_bursts_r - group_b_r)
                   || event_restart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_active_r <= 1'b0;
      group_ended_r <= 1'b0;
      group_records_r <= '0;
      group_bound_r <= '0;
      group_more_r <= 1'b0;
      group_pair_r <= '0;
      group_aw_r <= '0;
      group_w_r <= '0;
      group_bursts_r <= '0;
      group_b_r <= '0;
      group_error_r <= 1'b0;
      group_stalled_r <= 1'b0;
      progress_r <= '0;
    end else if (outcome_now) begin
      group_active_r <= 1'b0;
      group_ended_r  <= 1'b0;
    end else begin
      if (group_first) begin
        group_active_r <= 1'b1;
        group_ended_r <= 1'b0;
        group_aw_r <= '0;
        group_w_r <= '0;
        group_bursts_r <= '0;
        group_b_r <= '0;
        group_error_r <= 1'b0;
        group_stalled_r <= 1'b0;
        progress_r <= '0;
      end
      if (i_group_end && (taken_now != '0)) begin
        group_ended_r <= 1'b1;
        group_records_r <= taken_now;
        group_bound_r <= PROGRESS_W'(GROUP_CLOCKS) + PROGRESS_W'(taken_now)
                       + PROGRESS_W'(BURST_CLOCKS) * PROGRESS_W'(group_blocks);
        group_more_r <= i_group_more;
        group_pair_r <= EVENT_PAIR_W'(i_group_pair);
      end
      if (aw_done && event_aw) begin
        group_aw_r <= group_aw_r + WIDE_W'(o_mem_awlen) + 1'b1;
        group_bursts_r <= group_bursts_r + 1'b1;
      end
      if (w_done && w_event) begin
        group_w_r <= group_w_r + 1'b1;
      end
      if (b_done && b_event) begin
        group_b_r <= group_b_r + 1'b1;
      end
      if (b_done && b_event && (i_mem_bresp != RESP_OKAY)) begin
        group_error_r <= 1'b1;
      end
      if (group_ended_r && stall_now) begin
        group_stalled_r <= 1'b1;
      end
      if (group_ended_r && (progress_r != '1)) begin
        progress_r <= progress_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (outcome_now) begin
      chosen_r <= chosen_r + 1'b1;
    end
    if (i_rst_n && i_event_valid && (taken_r == chosen_r)) begin
      chosen_event_r <= i_event;
    end
  end

  // the event ring restarts once no group is held, without waiting for a
  // frame, so it is followed apart from the idle restart above
  logic [2:0] event_restart_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_restart_r <= 1'b1;
      restart_held_r <= 1'b0;
      event_restart_wait_r <= '0;
    end else begin
      event_restart_r <= (i_enable && !enable_prev_r)
                       || (event_restart_r && !((o_event_producer == '0) && !group_active_r));
      restart_held_r <= event_restart_r;
      if (!event_restart_r || group_active_r || i_event_valid) begin
        event_restart_wait_r <= '0;
      end else if (event_restart_wait_r != '1) begin
        event_restart_wait_r <= event_restart_wait_r + 1'b1;
      end
    end
  end

  // the beat a burst of the group must carry next
  logic [INDEX_W-1:0] next_index;
  logic [WIDE_W-1:0] records_left;
  logic [WIDE_W-1:0] block_left;
  logic [7:0] length_expected;
  logic [MEM_ADDR_W-1:0] base;
  logic [MEM_ADDR_W-1:0] addr_expected;
  logic [WIDE_W-1:0] chosen_offset;
  logic [MEM_DATA_W-1:0] chosen_beat;

  assign base = {i_event_base[MEM_ADDR_W-1:PAGE_SHIFT], {PAGE_SHIFT{1'b0}}};
  assign next_index = index_add(o_event_producer, group_aw_r, records);
  assign records_left = WIDE_W'(group_records_r) - group_aw_r;
  assign block_left = WIDE_W'(EVENT_BURST_BEATS) - WIDE_W'(next_index[BLOCK_W-1:0]);
  assign length_expected = 8'((records_left < block_left) ? records_left : block_left) - 1'b1;
  assign addr_expected = base + (MEM_ADDR_W'(index_slot(next_index, records)) << RECORD_SHIFT);
  assign chosen_offset = WIDE_W'(chosen_r);
  assign chosen_beat = {
    chosen_event_r,
    group_more_r && (chosen_r + 1'b1 == group_records_r),
    group_pair_r
  };

  // where the burst lies against the records the host has not released,
  // from its address alone
  logic [MEM_ADDR_W-1:0] aw_offset;
  logic [INDEX_W-1:0] aw_slot;
  logic [INDEX_W-1:0] producer_slot;
  logic [WIDE_W-1:0] aw_ahead;
  logic aw_inside;

  assign aw_offset = o_mem_awaddr - base;
  assign aw_slot = INDEX_W'(aw_offset >> RECORD_SHIFT);
  assign producer_slot = index_slot(o_event_producer, records);
  assign aw_inside = (aw_offset[RECORD_SHIFT-1:0] == '0)
                  && (aw_offset < (MEM_ADDR_W'(records) << RECORD_SHIFT));
  assign aw_ahead = (aw_slot >= producer_slot) ? WIDE_W'(aw_slot) - WIDE_W'(producer_slot)
                  : WIDE_W'(aw_slot) + WIDE_W'(records) - WIDE_W'(producer_slot);

  // the host releases published records, and rewinds C to 0 only around a
  // ring restart, while ENABLE is low or the restart waits
  logic consumer_forward;
  logic consumer_legal;
  logic rewind_now;
  logic rewound_r;
  logic ring_rewound;
  logic [INDEX_W-1:0] records_prev_r;
  logic [MEM_ADDR_W-1:0] base_prev_r;

  assign consumer_forward = ring_fill(
      o_event_producer, i_event_consumer, records
  ) <= ring_fill(
      o_event_producer, consumer_prev_r, records
  );
  assign rewind_now = valid_r && !restart_prev_r && !consumer_forward;
  assign ring_rewound = rewind_now || rewound_r;
  assign consumer_legal = restart_prev_r ? (i_event_consumer == '0)
                        : (consumer_forward || ((i_event_consumer == '0)
                                                && (!i_enable || !enable_prev_r || restart_pending_r)));

  always_ff @(posedge i_clk) begin
    records_prev_r <= i_event_records;
    base_prev_r <= i_event_base;
    if (!i_rst_n || restart_prev_r) begin
      rewound_r <= 1'b0;
    end else if (rewind_now) begin
      rewound_r <= 1'b1;
    end
  end

  // the host changes the ring only while ENABLE is low and the unit idle,
  // and the producer means nothing against the new ring until it restarts
  logic idle_prev_r;
  logic config_stable;
  logic config_now;
  logic config_changed_r;
  logic ring_changed;

  assign config_stable = (i_event_records == records_prev_r) && (i_event_base == base_prev_r);
  assign config_now = valid_r && !config_stable;
  assign ring_changed = config_now || config_changed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_prev_r <= 1'b0;
      config_changed_r <= 1'b0;
    end else begin
      idle_prev_r <= o_idle;
      if (restart_prev_r) begin
        config_changed_r <= 1'b0;
      end else if (config_now) begin
        config_changed_r <= 1'b1;
      end
    end
  end

  // a group that ended before the last clock is in flight
  logic ended_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_prev_r <= 1'b0;
    end else begin
      ended_prev_r <= group_ended_r;
    end
  end

  // clocks over which the room has had nothing to follow
  logic [ROOM_W-1:0] room_quiet_r;
  logic room_still;

  assign room_still = valid_r && !group_active_r && !event_restart_r && !ring_rewound && !ring_changed
                    && !i_event_valid
                    && !(i_enable && !enable_prev_r) && (o_event_producer == producer_prev_r)
                    && (i_event_consumer == consumer_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !room_still) begin
      room_quiet_r <= '0;
    end else if (room_quiet_r != '1) begin
      room_quiet_r <= room_quiet_r + 1'b1;
    end
  end

  // environment and properties, one term each
  typedef enum int {
    ENV_CONFIG,
    ENV_RECORDS,
    ENV_BASE,
    ENV_CONSUMER_RANGE,
    ENV_CONSUMER_RESET,
    ENV_CONSUMER_MOVE,
    ENV_CONSUMER_RESTART,
    ENV_EVENT_SPACING,
    ENV_EVENT_ROOM,
    ENV_EVENT_HELD,
    ENV_EVENT_RISE,
    ENV_RESPONSE,
    ENV_RESPONSE_ADDRESS,
    ENV_RESPONSE_ID,
    ENV_COUNT
  } env_e;

  typedef enum int {
    POINTERS_FILL,
    POINTERS_RESET,
    POINTERS_RESTART,
    POINTERS_HOLD,
    RING_FREE,
    BURST_GROUP,
    BURST_ADDRESS,
    BURST_LENGTH,
    BURST_BLOCK,
    BURST_FIELDS,
    BURST_OUTSTANDING,
    BURST_HELD,
    DATA_RAISED,
    DATA_LAST,
    DATA_STROBES,
    DATA_HELD,
    DATA_COUNT,
    DATA_RECORD,
    RESPONSE_GROUP,
    OUTCOME_PUBLISH,
    OUTCOME_ERROR,
    OUTCOME_ONCE,
    OUTCOME_ADVANCE,
    OUTCOME_KEEP,
    ROOM_HELD,
    ROOM_RESTART,
    ROOM_BOUND,
    ROOM_SETTLED,
    IDLE_GROUP,
    PROGRESS_GROUP,
    CHECK_COUNT
  } check_e;

  logic [  ENV_COUNT-1:0] env;
  logic [CHECK_COUNT-1:0] check;

  // ring configuration and consumer index from the host
  assign env[ENV_CONFIG] = !valid_r || config_stable || (!enable_prev_r && idle_prev_r && !group_active_r);
  assign env[ENV_RECORDS] = (i_event_records >= INDEX_W'(EVENT_RECORDS_MIN))
                         && ((i_event_records & (i_event_records - 1'b1)) == '0);
  assign env[ENV_BASE] = i_event_base[PAGE_SHIFT-1:0] == '0;
  assign env[ENV_CONSUMER_RANGE] = WIDE_W'(i_event_consumer) < WIDE_W'({records, 1'b0});
  assign env[ENV_CONSUMER_RESET] = valid_r || (i_event_consumer == '0);
  assign env[ENV_CONSUMER_MOVE] = !valid_r || consumer_legal;
  assign env[ENV_CONSUMER_RESTART] = !((i_enable && !enable_prev_r) || event_restart_r)
                                  || (i_event_consumer == '0);

  // records within the room offered before the group's first record, at
  // most one every two clocks, and none while a group is held or a changed
  // ring waits for its restart
  assign env[ENV_EVENT_SPACING] = !(i_event_valid && event_valid_prev_r);
  assign env[ENV_EVENT_ROOM] = !i_event_valid
                            || ((taken_r == '0) ? (o_event_room != '0) : (taken_r < room_first_r));
  assign env[ENV_EVENT_HELD] = !group_first || (!group_active_r && !ring_changed);
  // a rising ENABLE finds the datapath empty, so no group starts with it
  assign env[ENV_EVENT_RISE] = !group_first || (!(i_enable && !enable_prev_r) && !event_restart_r);

  // responses only to bursts on the bus, in order
  assign env[ENV_RESPONSE] = !i_mem_bvalid || (w_open_r != '0);
  assign env[ENV_RESPONSE_ADDRESS] = !i_mem_bvalid || (aw_open_r != '0);
  assign env[ENV_RESPONSE_ID] = !i_mem_bvalid || (i_mem_bid == '0);

  // producer index
  assign check[POINTERS_FILL] = ring_changed || (((fill <= WIDE_W'(records)) || ring_rewound)
                                                 && (WIDE_W'(o_event_producer) < WIDE_W'({records, 1'b0})));
  assign check[POINTERS_RESET] = valid_r || (o_event_producer == '0);
  assign check[POINTERS_RESTART] = (event_restart_wait_r < 3'd4) || (o_event_producer == '0);
  assign check[POINTERS_HOLD] = !valid_r || event_group || (o_event_producer == producer_prev_r)
                             || ((o_event_producer == '0) && (event_restart_r || restart_held_r)
                                 && !group_active_r);

  // bursts of the group in flight
  assign check[RING_FREE] = !event_aw
                         || (aw_inside && ((aw_ahead + WIDE_W'(o_mem_awlen) < free) || ring_rewound || ring_changed));
  assign check[BURST_GROUP] = !event_aw || (group_active_r && group_ended_r);
  assign check[BURST_ADDRESS] = !event_aw || (o_mem_awaddr == addr_expected);
  assign check[BURST_LENGTH] = !event_aw || ((group_aw_r < WIDE_W'(group_records_r))
                                             && (o_mem_awlen == length_expected));
  assign check[BURST_BLOCK] = !event_aw
                           || ((o_mem_awlen < 8'(EVENT_BURST_BEATS))
                               && (32'(aw_slot[BLOCK_W-1:0]) + 32'(o_mem_awlen) < EVENT_BURST_BEATS));
  assign check[BURST_FIELDS] = !event_aw
                            || ((o_mem_awid == '0) && (o_mem_awsize == 3'(RECORD_SHIFT))
                                && (o_mem_awburst == BURST_INCR) && !o_mem_awlock
                                && (o_mem_awcache == CACHE_MODIFIABLE) && (o_mem_awprot == '0)
                                && (o_mem_awqos == '0));
  assign check[BURST_OUTSTANDING] = 32'(aw_open_r) + 32'(o_mem_awvalid) <= OUTSTANDING_MAX;

  assign check[BURST_HELD] = !aw_wait_r || aw_held;

  // write data in address order, never of a burst not yet raised, and of
  // frame and event bursts alike the length their address gives
  assign check[DATA_RAISED] = !o_mem_wvalid || w_raised;
  assign check[DATA_LAST] = !o_mem_wvalid || !w_raised
                         || ((w_beat_r <= w_last_beat) && (o_mem_wlast == (w_beat_r == w_last_beat)));
  assign check[DATA_STROBES] = !o_mem_wvalid || (o_mem_wstrb == '1);
  assign check[DATA_HELD] = !w_wait_r || w_held;
  assign check[DATA_COUNT] = !o_mem_wvalid || !w_raised || !w_event
                          || (group_active_r && group_ended_r && (group_w_r < WIDE_W'(group_records_r)));
  assign check[DATA_RECORD] = !o_mem_wvalid || !w_raised || !w_event || (group_w_r != chosen_offset)
                           || (o_mem_wdata == chosen_beat);

  // responses and outcome of the group
  assign check[RESPONSE_GROUP] = !b_done || !b_event || group_active_r;
  assign check[OUTCOME_PUBLISH] = !event_group || (group_active_r && group_done && !group_error_r);
  assign check[OUTCOME_ERROR] = !event_error || (group_active_r && group_done && group_error_r);
  assign check[OUTCOME_ONCE] = !(event_group && event_error);
  assign check[OUTCOME_ADVANCE] = !valid_r || !event_group
                               || (o_event_producer == index_add(
      producer_prev_r, WIDE_W'(group_records_r), records
  ));
  assign check[OUTCOME_KEEP] = !event_error || (o_event_producer == producer_prev_r);

  // room offered to the datapath
  assign check[ROOM_HELD] = !group_active_r || (o_event_room == '0);
  assign check[ROOM_RESTART] = !(event_restart_r && restart_held_r) || (o_event_room == '0);
  assign check[ROOM_BOUND] = ring_rewound || ring_changed || (o_event_room <= room_expected);
  assign check[ROOM_SETTLED] = (32'(room_quiet_r) < ROOM_CLOCKS) || ring_changed
                            || (o_event_producer != producer_prev_r)
                            || (i_event_consumer != consumer_prev_r) || (o_event_room == room_expected);
  assign check[IDLE_GROUP] = !o_idle || outcome_now
                          || (!(group_ended_r && ended_prev_r) && !event_aw && (group_bursts_r == group_b_r));

  // progress with a slave that never stalls and no frame on the channels, in
  // clocks after the group end per group, record and burst
  assign check[PROGRESS_GROUP] = !group_ended_r || group_stalled_r || (progress_r <= group_bound_r);

`ifdef FORMAL
  // environment, one assumption a term, so that a run can leave some out
  env_config :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_CONFIG]);
  env_records :
  assume property (@(posedge i_clk) env[ENV_RECORDS]);
  env_base :
  assume property (@(posedge i_clk) env[ENV_BASE]);
  env_consumer_range :
  assume property (@(posedge i_clk) env[ENV_CONSUMER_RANGE]);
  env_consumer_reset :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_CONSUMER_RESET]);
  env_consumer_move :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_CONSUMER_MOVE]);
  env_consumer_restart :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_CONSUMER_RESTART]);
  env_event_spacing :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_EVENT_SPACING]);
  env_event_room :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_EVENT_ROOM]);
  env_event_held :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_EVENT_HELD]);
  env_event_rise :
  assume property (@(posedge i_clk) !i_rst_n || env[ENV_EVENT_RISE]);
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
  pointers_hold :
  assert property (@(posedge i_clk) !i_rst_n || check[POINTERS_HOLD]);
  ring_free :
  assert property (@(posedge i_clk) !i_rst_n || check[RING_FREE]);
  burst_group :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_GROUP]);
  burst_address :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_ADDRESS]);
  burst_length :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_LENGTH]);
  burst_block :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_BLOCK]);
  burst_fields :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_FIELDS]);
  burst_outstanding :
  assert property (@(posedge i_clk) !i_rst_n || check[BURST_OUTSTANDING]);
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
  data_count :
  assert property (@(posedge i_clk) !i_rst_n || check[DATA_COUNT]);
  data_record :
  assert property (@(posedge i_clk) !i_rst_n || check[DATA_RECORD]);
  response_group :
  assert property (@(posedge i_clk) !i_rst_n || check[RESPONSE_GROUP]);
  outcome_publish :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_PUBLISH]);
  outcome_error :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_ERROR]);
  outcome_once :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_ONCE]);
  outcome_advance :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_ADVANCE]);
  outcome_keep :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTCOME_KEEP]);
  room_held :
  assert property (@(posedge i_clk) !i_rst_n || check[ROOM_HELD]);
  room_restart :
  assert property (@(posedge i_clk) !i_rst_n || check[ROOM_RESTART]);
  room_bound :
  assert property (@(posedge i_clk) !i_rst_n || check[ROOM_BOUND]);
  room_settled :
  assert property (@(posedge i_clk) !i_rst_n || check[ROOM_SETTLED]);
  idle_group :
  assert property (@(posedge i_clk) !i_rst_n || check[IDLE_GROUP]);
  progress_group :
  assert property (@(posedge i_clk) !i_rst_n || check[PROGRESS_GROUP]);

  // reachability
  cover_publish :
  cover property (@(posedge i_clk) i_rst_n && event_group && (group_records_r > 8));
  cover_wrap :
  cover property (@(posedge i_clk) i_rst_n && event_group && (o_event_producer < producer_prev_r)
                  && (o_event_producer != '0));
  cover_error :
  cover property (@(posedge i_clk) i_rst_n && event_error);
  cover_full :
  cover property (@(posedge i_clk) i_rst_n && (fill == WIDE_W'(records)) && !group_active_r);
  cover_restart :
  cover property (@(posedge i_clk) i_rst_n && restart_prev_r && (producer_prev_r != '0));
`else
  logic [CHECK_COUNT-1:0] check_r;

  mth_props_terms #(
      .NAME("mth_dma_events_props"),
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
  else $error("mth_dma_events_props: event producer more than R ahead of the consumer");
  pointers_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_RESET])
  else $error("mth_dma_events_props: event producer not 0 after reset");
  pointers_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_RESTART])
  else $error("mth_dma_events_props: event producer not restarted");
  pointers_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[POINTERS_HOLD])
  else $error("mth_dma_events_props: event producer moved without a publication");
  ring_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[RING_FREE])
  else $error("mth_dma_events_props: event burst over records the host has not released");
  burst_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_GROUP])
  else $error("mth_dma_events_props: event burst without an ended group");
  burst_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_ADDRESS])
  else $error("mth_dma_events_props: event burst not at the next index of the group");
  burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_LENGTH])
  else $error("mth_dma_events_props: event burst not the rest of its block");
  burst_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_BLOCK])
  else $error("mth_dma_events_props: event burst across an 8-record block");
  burst_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_FIELDS])
  else $error("mth_dma_events_props: event burst with wrong AW fields");
  burst_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_OUTSTANDING])
  else $error("mth_dma_events_props: more than eight bursts outstanding");
  burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[BURST_HELD])
  else $error("mth_dma_events_props: address dropped or changed while stalled");
  data_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_RAISED])
  else $error("mth_dma_events_props: write data of a burst not yet raised");
  data_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_LAST])
  else $error("mth_dma_events_props: WLAST not on the last beat of a burst");
  data_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_STROBES])
  else $error("mth_dma_events_props: write beat without all strobes");
  data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_HELD])
  else $error("mth_dma_events_props: write beat dropped or changed while stalled");
  data_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_COUNT])
  else $error("mth_dma_events_props: more event beats than records");
  data_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DATA_RECORD])
  else $error("mth_dma_events_props: event beat not the record of its index");
  response_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[RESPONSE_GROUP])
  else $error("mth_dma_events_props: event response outside a group");
  outcome_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_PUBLISH])
  else $error("mth_dma_events_props: group published before all its responses were OKAY");
  outcome_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_ERROR])
  else $error("mth_dma_events_props: event write error raised for the wrong group");
  outcome_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_ONCE])
  else $error("mth_dma_events_props: group published and failed at once");
  outcome_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_ADVANCE])
  else $error("mth_dma_events_props: publication did not advance the producer by the group");
  outcome_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTCOME_KEEP])
  else $error("mth_dma_events_props: producer moved by a failed group");
  room_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[ROOM_HELD])
  else $error("mth_dma_events_props: room offered while a group is held");
  room_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[ROOM_RESTART])
  else $error("mth_dma_events_props: room offered while the ring restarts");
  room_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[ROOM_BOUND])
  else $error("mth_dma_events_props: room above the free records of the ring");
  room_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[ROOM_SETTLED])
  else $error("mth_dma_events_props: room not min(64, R - fill) once settled");
  idle_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[IDLE_GROUP])
  else $error("mth_dma_events_props: idle with a group in flight");
  progress_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[PROGRESS_GROUP])
  else $error("mth_dma_events_props: group not closed within the bound");
`endif

endmodule

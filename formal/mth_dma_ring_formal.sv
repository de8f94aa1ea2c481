module mth_dma_ring_formal
  import mth_pkg::*;
#(
    parameter int RING_SLOTS_MAX  = 4,
    parameter int SLOT_PAGES_MAX  = 1,
    parameter int PROGRESS_CLOCKS = 1024
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_enable,
    input logic     [          MEM_ADDR_W-1:0] i_ring_base,
    input logic     [$clog2(RING_SLOTS_MAX):0] i_ring_slots,
    input logic     [                    15:0] i_slot_pages,
    input logic     [$clog2(RING_SLOTS_MAX):0] i_consumer,
    input logic                                i_header_valid,
    input header_t                             i_header,
    input logic     [              SHOT_W-1:0] i_header_shot,
    input logic                                i_valid,
    input logic                                i_first,
    input logic                                i_last,
    input logic     [              WORD_W-1:0] i_word,
    input logic                                i_trailer_valid,
    input logic     [              SHOT_W-1:0] i_trailer_shot,
    input trailer_t                            i_trailer,
    input logic                                i_mem_awready,
    input logic                                i_mem_wready,
    input logic                                i_mem_bvalid,
    input logic     [            MEM_ID_W-1:0] i_mem_bid,
    input logic     [                     1:0] i_mem_bresp
);

  logic [$clog2(RING_SLOTS_MAX):0] o_producer;
  logic                            o_idle;
  logic                            o_mem_awvalid;
  logic [            MEM_ID_W-1:0] o_mem_awid;
  logic [          MEM_ADDR_W-1:0] o_mem_awaddr;
  logic [                     7:0] o_mem_awlen;
  logic [                     2:0] o_mem_awsize;
  logic [                     1:0] o_mem_awburst;
  logic                            o_mem_awlock;
  logic [                     3:0] o_mem_awcache;
  logic [                     2:0] o_mem_awprot;
  logic [                     3:0] o_mem_awqos;
  logic                            o_mem_wvalid;
  logic [          MEM_DATA_W-1:0] o_mem_wdata;
  logic [          MEM_STRB_W-1:0] o_mem_wstrb;
  logic                            o_mem_wlast;
  logic                            o_mem_bready;
  logic [            EV_COUNT-1:0] o_events;

  mth_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // unit invariants, proved with the ring properties to make them inductive
  lemma_restart :
  assert property (@(posedge i_clk) !i_rst_n || (u_props.restart_pending_r == u_dma.restart_r));
  lemma_enable :
  assert property (@(posedge i_clk) !i_rst_n || (u_props.enable_prev_r == u_dma.enable_r));
  lemma_idle :
  assert property (@(posedge i_clk) !i_rst_n || u_dma.frame_active_r
                   || ((u_dma.u_frame.intake_r == '0) && !u_dma.u_channels.awvalid_r
                       && (u_dma.u_frame.write_ptr_r == u_dma.u_frame.issue_ptr_r) && (u_dma.u_channels.outstanding_r == '0)));
  lemma_outstanding :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((5'(u_dma.u_channels.outstanding_r) == u_props.aw_open_r + 5'(u_dma.u_channels.awvalid_r))
                       && (u_dma.u_channels.outstanding_r <= 4'd8) && (u_props.aw_open_r <= 5'd8)));
  lemma_f_two :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r
                   || !((u_dma.u_frame.intake_r == 3'd1) || (u_dma.u_frame.intake_r == 3'd2) || (u_dma.u_frame.intake_r == 3'd5))
                   || (u_dma.u_frame.two_trailers_r == u_props.two_r));
  lemma_free :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r
                   || (((u_props.fill < 4'(u_props.slots)) || u_props.ring_rewound) && u_props.frame_open_r
                       && u_props.header_seen_r));

  // no records reach the unit, so the event path stays empty and every burst
  // in the kind queue is a frame burst
  lemma_e_quiet :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((u_dma.u_events.group_r == '0) && !u_dma.u_events.request_valid_r
                       && !u_dma.u_events.beat_valid_r && (u_dma.u_events.open_r == '0)
                       && (u_dma.u_events.count_r == '0)));
  lemma_k_frames :
  assert property (@(posedge i_clk) !i_rst_n
                   || (!u_dma.u_channels.aw_event_r && (u_dma.u_channels.kind_event_r == '0) && !u_dma.u_channels.w_head_event_r
                       && !u_dma.u_channels.b_head_event_r && (u_dma.u_channels.frame_outstanding_r == u_dma.u_channels.outstanding_r)));
  lemma_k_raised :
  assert property (@(posedge i_clk) !i_rst_n
                   || (32'(4'(u_dma.u_channels.kind_write_r - u_dma.u_channels.kind_b_r))
                       == 32'(u_props.aw_open_r) + 32'(u_dma.u_channels.awvalid_r)));
  lemma_w_kinds :
  assert property (@(posedge i_clk) !i_rst_n
                   || (32'(4'(u_dma.u_channels.kind_w_r - u_dma.u_channels.kind_b_r)) == 32'(u_props.w_open_r)));
  lemma_k_heads :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((u_dma.u_channels.w_head_valid_r == (u_dma.u_channels.kind_w_r != u_dma.u_channels.kind_write_r))
                       && (u_dma.u_channels.b_head_valid_r == (u_dma.u_channels.kind_b_r != u_dma.u_channels.kind_write_r))));

  // slot position and burst address
  logic [27:0] slot_page_expected;
  logic [31:0] burst_expected;

  assign slot_page_expected = i_ring_base[39:12] + 28'(u_dma.slot_r) * 28'(i_slot_pages);
  assign burst_expected = {u_dma.slot_page_r, 4'b0000} + 32'(u_props.frame_aw_r);

  lemma_a_slot :
  assert property (@(posedge i_clk) !i_rst_n || (32'(u_dma.slot_r) == 32'(u_props.index_slot(
      o_producer, u_props.slots
  ))));
  lemma_a_page :
  assert property (@(posedge i_clk) !i_rst_n || (u_dma.restart_r && !u_dma.frame_active_r)
                   || (u_dma.slot_page_r == slot_page_expected));
  lemma_a_burst :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r
                   || (u_dma.u_channels.burst_addr_r == burst_expected));

  // write data follow the raised addresses, at most into the one on AW
  logic [9:0] raised_unsent;
  logic [9:0] open_data;

  assign raised_unsent = 10'(8'(u_dma.u_frame.issue_ptr_r - u_dma.u_frame.read_ptr_r)) + 10'(u_dma.u_frame.read_pending_r[0])
                       + 10'(u_dma.u_frame.read_pending_r[1]) + 10'(u_dma.u_frame.prefetch_count) + 10'(u_dma.u_frame.beat_count_r);
  assign open_data = 10'(u_props.aw_open_r + 5'(u_dma.u_channels.awvalid_r) - u_props.w_open_r) << 5;

  lemma_w_order :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((u_props.w_open_r <= u_props.aw_open_r + 5'(u_dma.u_channels.awvalid_r))
                       && (raised_unsent == open_data)));
  lemma_w_beat :
  assert property (@(posedge i_clk) !i_rst_n || (u_dma.u_frame.beat_count_r == u_props.w_beat_r));
  // the prefetch pointers one count apart, so a push never lands on the head
  lemma_w_prefetch_ring :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((u_dma.u_frame.u_prefetch.read_ptr_r < 2'd3) && (u_dma.u_frame.u_prefetch.count_r <= 2'd3)
                       && (32'(u_dma.u_frame.u_prefetch.write_ptr_r)
                           == (32'(u_dma.u_frame.u_prefetch.read_ptr_r) + 32'(u_dma.u_frame.u_prefetch.count_r)) % 3)));
  lemma_w_prefetch :
  assert property (@(posedge i_clk) !i_rst_n
                   || (32'(u_dma.u_frame.prefetch_count) + 32'(u_dma.u_frame.read_pending_r[0]) + 32'(u_dma.u_frame.read_pending_r[1])
                       <= 3));

  // beats of the frame in flight against the bursts it needs
  logic [23:0] issued;
  logic [23:0] beats;
  logic [23:0] needed;
  logic        dropped;

  assign issued  = 24'(u_props.frame_aw_r) + 24'(u_dma.u_channels.awvalid_r);
  assign beats   = (issued << 5) + 24'(8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.issue_ptr_r));
  assign needed  = 24'(u_props.frame_bursts_r) << 5;
  assign dropped = u_dma.frame_dropped_r;

  lemma_f_align :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((u_dma.u_frame.issue_ptr_r[4:0] == '0)
                       && (u_dma.frame_active_r || (u_dma.u_frame.write_ptr_r[4:0] == '0))));
  lemma_f_fifo :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.read_ptr_r) <= 8'd128)
                       && (8'(u_dma.u_frame.issue_ptr_r - u_dma.u_frame.read_ptr_r)
                           <= 8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.read_ptr_r))));
  lemma_f_bound :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r
                   || ((beats <= needed) && (u_props.frame_bursts_r != '0)
                       && (32'(u_props.frame_bursts_r) <= 32'(i_slot_pages) << 4)
                       && (32'(u_props.outputs_r) + 9 <= 32'(i_slot_pages) << 10)));
  lemma_f_header :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || (u_dma.u_frame.intake_r != 3'd1)
                   || ((beats == 24'(u_dma.u_frame.header_beat_r)) && !dropped
                       && (u_props.frame_body_done_r == u_dma.u_frame.body_empty_r)
                       && (32'(u_props.gap_r) == 32'(u_dma.u_frame.header_beat_r) + 1)
                       && (u_dma.u_frame.frame_shot_r == u_props.shot_r)
                       && (u_dma.u_frame.body_empty_r ? ((u_props.frame_bursts_r == 12'd1) && (u_props.outputs_r == '0))
                           : ((u_props.frame_bursts_r == u_props.frame_bursts(
      u_props.outputs_r, u_props.two_r
  )) && u_props.in_body_r && (u_props.words_r == '0) && !u_props.verdict_held_r))));
  lemma_f_body :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || (u_dma.u_frame.intake_r != 3'd2)
                   || ((beats == 24'(HEADER_BEATS) + 24'(u_props.words_r >> 1)) && !dropped
                       && (u_dma.u_frame.word_half_r == u_props.words_r[0]) && u_props.in_body_r
                       && (u_dma.u_frame.frame_shot_r == u_props.shot_r) && !u_dma.u_frame.body_empty_r
                       && !u_props.verdict_held_r
                       && (u_props.words_r < u_props.outputs_r) && !u_props.frame_body_done_r
                       && (u_props.frame_bursts_r == u_props.frame_bursts(
      u_props.outputs_r, u_props.two_r
  ))));
  lemma_f_pad :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || (u_dma.u_frame.intake_r != 3'd3)
                   || ((beats < needed) && (beats + 24'd32 > needed) && !dropped
                       && u_props.frame_body_done_r));
  // the trailer waits for the verdict of the frame's B shot
  lemma_f_trailer :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || (u_dma.u_frame.intake_r != 3'd5)
                   || ((beats == 24'(HEADER_BEATS) + 24'(u_props.outputs_r >> 1)) && !dropped
                       && u_props.frame_body_done_r && (u_dma.u_frame.word_half_r == u_props.outputs_r[0])
                       && !u_props.in_body_r && (u_props.words_r == u_props.outputs_r)
                       && u_props.header_seen_r && (u_dma.u_frame.body_empty_r || u_props.verdict_held_r)
                       && (u_dma.u_frame.body_empty_r == (u_props.outputs_r == '0))
                       && (u_props.frame_bursts_r == u_props.frame_bursts(
      u_props.outputs_r, u_props.two_r
  )) && (u_dma.u_frame.verdict_match_r == u_props.verdict_held_r) &&
      (u_dma.u_frame.frame_shot_r == u_props.shot_r)));
  // the second trailer word of an odd body, in a beat of its own; a header
  // may already follow, so only the frame's own registers are used
  lemma_f_span :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || (u_dma.u_frame.intake_r != 3'd6)
                   || ((beats < needed) && (beats + 24'd32 >= needed) && !dropped
                       && u_props.frame_body_done_r && !u_dma.u_frame.word_half_r && u_dma.u_frame.two_trailers_r));
  lemma_f_rest :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r
                   || (u_dma.u_frame.intake_r == 3'd1) || (u_dma.u_frame.intake_r == 3'd2) || (u_dma.u_frame.intake_r == 3'd3)
                   || (u_dma.u_frame.intake_r == 3'd5) || (u_dma.u_frame.intake_r == 3'd6)
                   || (((u_dma.u_frame.intake_r == 3'd0) || (u_dma.u_frame.intake_r == 3'd4))
                       && (dropped ? (u_dma.u_frame.write_ptr_r == u_dma.u_frame.issue_ptr_r)
                                   : ((u_dma.u_frame.intake_r == 3'd0) && (beats == needed)
                                      && u_props.frame_body_done_r))));
  lemma_f_discard :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || (u_dma.u_frame.intake_r != 3'd4)
                   || (dropped && !u_props.frame_body_done_r && u_props.in_body_r));
  lemma_f_responses :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r
                   || ((u_props.frame_b_r + 12'(u_props.aw_open_r) == u_props.frame_aw_r)
                       && (u_props.frame_b_r <= u_props.frame_aw_r)));
  lemma_f_flags :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r
                   || ((u_dma.frame_error_r == u_props.frame_error_r)
                       && (dropped == (u_props.frame_overflow_r || o_events[EV_OVERFLOW]))
                       && (32'(u_props.frame_outcomes_r) == 32'(u_props.frame_overflow_r))
                       && u_props.frame_seen_r));
  lemma_f_closed :
  assert property (@(posedge i_clk) !i_rst_n || u_dma.frame_active_r || !u_props.frame_seen_r
                   || (32'(u_props.frame_outcomes_r) + 32'(u_props.outcome_now) == 1));

  // work left in the frame. With a slave that never stalls, every clock takes
  // at least one step and every step lowers this sum.
  logic [31:0] pad_left;
  logic [31:0] work_left;

  assign pad_left = ((u_dma.u_frame.intake_r == 3'd1) || (u_dma.u_frame.intake_r == 3'd3) || (u_dma.u_frame.intake_r == 3'd5)
                     || (u_dma.u_frame.intake_r == 3'd6))
                  ? 32'(needed - beats) : '0;
  assign work_left = 7 * pad_left + 6 * 32'(8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.issue_ptr_r))
                   + 32'(u_dma.u_channels.awvalid_r) + 5 * 32'(8'(u_dma.u_frame.issue_ptr_r - u_dma.u_frame.read_ptr_r))
                   + 4 * 32'(u_dma.u_frame.read_pending_r[0]) + 3 * 32'(u_dma.u_frame.read_pending_r[1])
                   + 2 * 32'(u_dma.u_frame.prefetch_count) + 32'(u_props.w_open_r);

  lemma_p_room :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || ((8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.read_ptr_r) <= 8'd96)
                       && (u_dma.u_channels.outstanding_r <= 4'd6)));
  lemma_p_clean :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || (!u_dma.frame_error_r && !dropped));
  // one port: the body writes a beat at most every other clock and the reads
  // take the clocks between, so the fifo level only rises while nothing is
  // granted, and the pad then adds at most 31 beats
  logic [31:0] level;
  logic [31:0] unissued_raised;

  assign level = 32'(8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.read_ptr_r));
  assign unissued_raised = 32'(8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.issue_ptr_r)) + (32'(u_dma.u_channels.awvalid_r) << 5);

  lemma_p_prefetch :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || (u_dma.u_frame.prefetch_count <= 2'd1));
  lemma_p_body :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || (u_dma.u_frame.intake_r != 3'd2)
                   || ((level + 32'(u_dma.u_frame.word_half_r) <= 40) && (unissued_raised <= 48)));
  // The slave may take a raised address only after its last beat, and
  // meanwhile the body adds at most one beat for three that leave, so three
  // unraised beats weigh as one beat owed to the W channel. A burst is raised
  // as soon as its 32 beats are in, and by then no earlier beat is owed.
  logic [31:0] unraised;
  logic [31:0] owed;

  assign unraised = 32'(8'(u_dma.u_frame.write_ptr_r - u_dma.u_frame.issue_ptr_r));
  assign owed = 32'(raised_unsent) - 32'(u_dma.u_frame.beat_count_r);

  lemma_p_raised :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || (u_dma.u_frame.intake_r != 3'd2)
                   || ((u_dma.u_channels.awvalid_r || (unraised <= 32))
                       && ((!u_dma.u_channels.awvalid_r && (owed == '0)) || (3 * unraised + owed <= 44))));
  lemma_p_pad :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || ((u_dma.u_frame.intake_r != 3'd3) && (u_dma.u_frame.intake_r != 3'd5) && (u_dma.u_frame.intake_r != 3'd6))
                   || (level + pad_left <= 80));
  lemma_p_verdict :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || (u_dma.u_frame.intake_r != 3'd5) || u_props.verdict_held_r);
  lemma_p_work :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.frame_active_r || u_props.frame_stalled_r
                   || (u_props.frame_body_done_r
                       ? (32'(u_props.progress_r) + work_left + 2 <= PROGRESS_CLOCKS)
                       : (u_props.progress_r == '0)));

  // no records, so every burst is a frame burst
  mth_dma #(
      .RING_SLOTS_MAX(RING_SLOTS_MAX)
  ) u_dma (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(i_enable),
      .i_ring_base(i_ring_base),
      .i_ring_slots(i_ring_slots),
      .i_slot_pages(i_slot_pages),
      .i_consumer(i_consumer),
      .o_producer(o_producer),
      .o_idle(o_idle),
      .i_header_valid(i_header_valid),
      .i_header(i_header),
      .i_header_shot(i_header_shot),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_last(i_last),
      .i_word(i_word),
      .i_trailer_valid(i_trailer_valid),
      .i_trailer_shot(i_trailer_shot),
      .i_trailer(i_trailer),
      .i_event_base('0),
      .i_event_records(EVENT_INDEX_W'(EVENT_RECORDS_MIN)),
      .i_event_consumer('0),
      .o_event_producer(),
      .i_event_valid(1'b0),
      .i_event('0),
      .i_group_end(1'b0),
      .i_group_more(1'b0),
      .i_group_pair('0),
      .o_event_room(),
      .o_mem_awvalid(o_mem_awvalid),
      .i_mem_awready(i_mem_awready),
      .o_mem_awid(o_mem_awid),
      .o_mem_awaddr(o_mem_awaddr),
      .o_mem_awlen(o_mem_awlen),
      .o_mem_awsize(o_mem_awsize),
      .o_mem_awburst(o_mem_awburst),
      .o_mem_awlock(o_mem_awlock),
      .o_mem_awcache(o_mem_awcache),
      .o_mem_awprot(o_mem_awprot),
      .o_mem_awqos(o_mem_awqos),
      .o_mem_wvalid(o_mem_wvalid),
      .i_mem_wready(i_mem_wready),
      .o_mem_wdata(o_mem_wdata),
      .o_mem_wstrb(o_mem_wstrb),
      .o_mem_wlast(o_mem_wlast),
      .i_mem_bvalid(i_mem_bvalid),
      .o_mem_bready(o_mem_bready),
      .i_mem_bid(i_mem_bid),
      .i_mem_bresp(i_mem_bresp),
      .o_events(o_events)
  );

  mth_dma_ring_props #(
      .RING_SLOTS_MAX (RING_SLOTS_MAX),
      .SLOT_PAGES_MAX (SLOT_PAGES_MAX),
      .PROGRESS_CLOCKS(PROGRESS_CLOCKS)
  ) u_props (
      .*
  );

endmodule

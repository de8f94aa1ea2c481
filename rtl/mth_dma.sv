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
  localparam int EVENT_LEN_W = $clog2(EVENT_BURST_BEATS);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // ring position
  logic [    INDEX_W-1:0] producer_r;
  logic [     SLOT_W-1:0] slot_r;
  logic [     PAGE_W-1:0] slot_page_r;
  logic                   enable_r;
  logic                   restart_r;
  logic [      INDEX_W:0] fill;
  logic                   ring_full;
  logic                   publish;

  // frame in flight
  logic                   accept;
  logic                   refuse;
  logic                   frame_active_r;
  logic                   frame_error_r;
  logic                   frame_dropped_r;
  logic                   frame_done;
  logic                   b_error;

  // frame intake and fifo
  logic                   intake_idle;
  logic                   overflow;
  logic                   frame_ready;
  logic                   raised_all;
  logic                   frame_raise;
  logic                   frame_beat_valid;
  logic [ MEM_DATA_W-1:0] frame_beat;
  logic                   frame_beat_last;
  logic                   frame_beat_ready;

  // write channels
  logic                   frame_response;
  logic                   frame_answered;
  logic                   channels_idle;

  // event path
  logic                   event_request;
  logic [ MEM_ADDR_W-1:0] event_addr;
  logic [EVENT_LEN_W-1:0] event_len;
  logic                   event_issue;
  logic                   event_beat_valid;
  logic [ MEM_DATA_W-1:0] event_beat;
  logic                   event_beat_last;
  logic                   event_beat_ready;
  logic                   event_response;
  logic                   event_idle;
  logic                   event_published;
  logic                   event_failed;
  logic [   EV_COUNT-1:0] events_r;

  // a slot is free while (P - C) mod 2S is below S
  assign fill = {1'b0, producer_r} - {1'b0, i_consumer};
  assign ring_full = fill[INDEX_W] ? ($signed(
      fill
  ) >= -$signed(
      {1'b0, i_ring_slots}
  )) : (fill >= {1'b0, i_ring_slots});

  // frame start
  assign accept = i_header_valid && intake_idle && !frame_active_r && !restart_r && !ring_full;
  assign refuse = i_header_valid && !accept;

  mth_dma_frame u_frame (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (accept),
      .i_header_valid (i_header_valid),
      .i_header       (i_header),
      .i_header_shot  (i_header_shot),
      .i_valid        (i_valid),
      .i_first        (i_first),
      .i_last         (i_last),
      .i_word         (i_word),
      .i_trailer_valid(i_trailer_valid),
      .i_trailer_shot (i_trailer_shot),
      .i_trailer      (i_trailer),
      .o_idle         (intake_idle),
      .o_overflow     (overflow),
      .o_burst_ready  (frame_ready),
      .o_raised_all   (raised_all),
      .i_raise        (frame_raise),
      .o_beat_valid   (frame_beat_valid),
      .o_beat         (frame_beat),
      .o_beat_last    (frame_beat_last),
      .i_beat_ready   (frame_beat_ready)
  );

  mth_dma_channels u_channels (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_frame_start     (accept),
      .i_frame_base      ({slot_page_r, {PAGE_SHIFT{1'b0}}}),
      .i_frame_ready     (frame_ready),
      .o_frame_raise     (frame_raise),
      .i_frame_beat_valid(frame_beat_valid),
      .i_frame_beat      (frame_beat),
      .i_frame_beat_last (frame_beat_last),
      .o_frame_beat_ready(frame_beat_ready),
      .o_frame_response  (frame_response),
      .o_frame_answered  (frame_answered),
      .i_event_ready     (event_request),
      .i_event_addr      (event_addr),
      .i_event_len       (event_len),
      .o_event_raise     (event_issue),
      .i_event_beat_valid(event_beat_valid),
      .i_event_beat      (event_beat),
      .i_event_beat_last (event_beat_last),
      .o_event_beat_ready(event_beat_ready),
      .o_event_response  (event_response),
      .o_idle            (channels_idle),
      .o_mem_awvalid     (o_mem_awvalid),
      .i_mem_awready     (i_mem_awready),
      .o_mem_awid        (o_mem_awid),
      .o_mem_awaddr      (o_mem_awaddr),
      .o_mem_awlen       (o_mem_awlen),
      .o_mem_awsize      (o_mem_awsize),
      .o_mem_awburst     (o_mem_awburst),
      .o_mem_awlock      (o_mem_awlock),
      .o_mem_awcache     (o_mem_awcache),
      .o_mem_awprot      (o_mem_awprot),
      .o_mem_awqos       (o_mem_awqos),
      .o_mem_wvalid      (o_mem_wvalid),
      .i_mem_wready      (i_mem_wready),
      .o_mem_wdata       (o_mem_wdata),
      .o_mem_wstrb       (o_mem_wstrb),
      .o_mem_wlast       (o_mem_wlast),
      .i_mem_bvalid      (i_mem_bvalid),
      .o_mem_bready      (o_mem_bready)
  );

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
      .i_response      (event_response),
      .i_response_okay (!b_error),
      .o_idle          (event_idle),
      .o_published     (event_published),
      .o_failed        (event_failed)
  );

  // frame close in the clock of its last response
  assign b_error = (i_mem_bresp != RESP_OKAY);
  assign frame_done = frame_active_r && intake_idle && raised_all && frame_answered;
  assign publish = frame_done && !frame_error_r && !frame_dropped_r && !(frame_response && b_error);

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
        if (frame_response && b_error) begin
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
                                  && (frame_error_r || (frame_response && b_error));
      events_r[EV_EVENT_GROUP] <= event_published;
      events_r[EV_EVENT_ERROR] <= event_failed;
    end
  end


  assign o_events = events_r;
  assign o_producer = producer_r;
  assign o_idle = !frame_active_r && channels_idle && event_idle;

  // the ring base is page aligned
  logic unused_base;
  assign unused_base = ^i_ring_base[PAGE_SHIFT-1:0];

`ifndef SYNTHESIS
  localparam int RAISED_DEPTH = 16;
  localparam int OUTSTANDING_MAX = 8;
  localparam int FRAME_LEN = BURST_BEATS - 1;

  int unsigned       raised_count;
  int unsigned       aw_count;
  int unsigned       w_last_count;
  int unsigned       b_count;
  logic              aw_done;
  logic              w_done;
  logic              w_last_done;
  logic              b_done;
  logic              aw_waiting_r;
  logic              aw_raised;
  logic        [7:0] raised_len_r [RAISED_DEPTH];
  logic        [7:0] w_len;
  logic        [7:0] w_beat_r;

  // bursts seen on the ports: an address is raised in the first clock it is
  // shown, and a frame burst is the only one of 32 beats
  assign aw_done = o_mem_awvalid && i_mem_awready;
  assign w_done = o_mem_wvalid && i_mem_wready;
  assign w_last_done = w_done && o_mem_wlast;
  assign b_done = i_mem_bvalid && o_mem_bready;
  assign aw_raised = o_mem_awvalid && !aw_waiting_r;
  assign w_len = (w_last_count == raised_count) ? o_mem_awlen
                 : raised_len_r[w_last_count%RAISED_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_waiting_r <= 1'b0;
      raised_count <= 0;
      aw_count <= 0;
      w_last_count <= 0;
      b_count <= 0;
      w_beat_r <= '0;
    end else begin
      aw_waiting_r <= o_mem_awvalid && !i_mem_awready;
      raised_count <= raised_count + 32'(aw_raised);
      aw_count <= aw_count + 32'(aw_done);
      w_last_count <= w_last_count + 32'(w_last_done);
      b_count <= b_count + 32'(b_done);
      if (w_last_done) begin
        w_beat_r <= '0;
      end else if (w_done) begin
        w_beat_r <= w_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_raised) begin
      raised_len_r[raised_count%RAISED_DEPTH] <= o_mem_awlen;
    end
  end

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
                   o_mem_awvalid |-> (o_mem_awlen == 8'(FRAME_LEN))
                   || (o_mem_awlen < 8'(EVENT_BURST_BEATS)))
  else $error("mth_dma: burst neither a frame nor an event burst");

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
                   o_mem_wvalid |-> o_mem_wlast == (w_beat_r == w_len))
  else $error("mth_dma: wlast not on the last beat of its burst");

  // responses, from the slave after the address and the last beat
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_done |-> (b_count < aw_count) && (b_count < w_last_count))
  else $error("mth_dma: response before its address or its last write beat");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   raised_count + 32'(aw_raised) - b_count <= OUTSTANDING_MAX)
  else $error("mth_dma: more than eight bursts raised and not answered");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> (i_mem_bid == '0))
  else $error("mth_dma: response with another id");

  // cover points, registered first since the simulator samples input terms late
  logic cover_ring_full_at_start_r;
  logic cover_previous_frame_waiting_r;
  logic cover_write_error_r;
  logic cover_producer_wrap_r;
  logic cover_restart_waits_for_frame_r;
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
      if (aw_done && (o_mem_awlen == 8'(FRAME_LEN))) begin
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
      cover_write_error_r <= 1'b0;
      cover_producer_wrap_r <= 1'b0;
      cover_restart_waits_for_frame_r <= 1'b0;
      cover_kinds_interleaved_r <= 1'b0;
      cover_room_zero_at_body_r <= 1'b0;
      cover_data_before_address_r <= 1'b0;
      cover_rewind_data_sent_r <= 1'b0;
    end else begin
      cover_ring_full_at_start_r <= refuse && ring_full;
      cover_previous_frame_waiting_r <= refuse && !ring_full && frame_active_r;
      cover_write_error_r <= b_done && b_error;
      cover_producer_wrap_r <= publish && (producer_r == INDEX_W'({i_ring_slots, 1'b0} - 1'b1));
      cover_restart_waits_for_frame_r <= restart_r && frame_active_r;
      cover_kinds_interleaved_r <= aw_done && (o_mem_awlen == 8'(FRAME_LEN)) && event_between_r;
      cover_room_zero_at_body_r <= i_valid && i_first && (o_event_room == '0);
      cover_data_before_address_r <= w_done && o_mem_awvalid && !i_mem_awready
                                     && (w_last_count == aw_count);
      cover_rewind_data_sent_r <= overflow && o_mem_awvalid && (o_mem_awlen == 8'(FRAME_LEN))
                                  && (w_last_count == raised_count);
    end
  end

  cover_ring_full_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_ring_full_at_start_r);
  cover_previous_frame_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_previous_frame_waiting_r);
  cover_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_write_error_r);
  cover_producer_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_producer_wrap_r);
  cover_restart_waits_for_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_restart_waits_for_frame_r);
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

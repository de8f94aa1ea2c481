module mth_dma_events_formal
  import mth_pkg::*;
#(
    parameter int RING_SLOTS_MAX = 2,
    parameter int RECORDS_MAX    = 16,
    parameter int FRAMES         = 0,
    parameter int GROUP_CLOCKS   = 8,
    parameter int BURST_CLOCKS   = 6
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_enable,
    input logic     [          MEM_ADDR_W-1:0] i_event_base,
    input logic     [       EVENT_INDEX_W-1:0] i_event_records,
    input logic     [       EVENT_INDEX_W-1:0] i_event_consumer,
    input logic                                i_event_valid,
    input event_t                              i_event,
    input logic                                i_group_end,
    input logic                                i_group_more,
    input logic     [              SHOT_W-1:0] i_group_pair,
    input logic     [          MEM_ADDR_W-1:0] i_frame_ring_base,
    input logic     [$clog2(RING_SLOTS_MAX):0] i_frame_ring_slots,
    input logic     [                    15:0] i_frame_slot_pages,
    input logic     [$clog2(RING_SLOTS_MAX):0] i_frame_consumer,
    input logic                                i_frame_header_valid,
    input header_t                             i_frame_header,
    input logic     [              SHOT_W-1:0] i_frame_header_shot,
    input logic                                i_frame_valid,
    input logic                                i_frame_first,
    input logic                                i_frame_last,
    input logic     [              WORD_W-1:0] i_frame_word,
    input logic                                i_frame_trailer_valid,
    input logic     [              SHOT_W-1:0] i_frame_trailer_shot,
    input trailer_t                            i_frame_trailer,
    input logic                                i_mem_awready,
    input logic                                i_mem_wready,
    input logic                                i_mem_bvalid,
    input logic     [            MEM_ID_W-1:0] i_mem_bid,
    input logic     [                     1:0] i_mem_bresp
);

  logic [  EVENT_INDEX_W-1:0] o_event_producer;
  logic [  EVENT_LIMIT_W-1:0] o_event_room;
  logic [$clog2(RING_SLOTS_MAX):0] o_producer;
  logic                       o_idle;
  logic                       o_mem_awvalid;
  logic [       MEM_ID_W-1:0] o_mem_awid;
  logic [     MEM_ADDR_W-1:0] o_mem_awaddr;
  logic [                7:0] o_mem_awlen;
  logic [                2:0] o_mem_awsize;
  logic [                1:0] o_mem_awburst;
  logic                       o_mem_awlock;
  logic [                3:0] o_mem_awcache;
  logic [                2:0] o_mem_awprot;
  logic [                3:0] o_mem_awqos;
  logic                       o_mem_wvalid;
  logic [     MEM_DATA_W-1:0] o_mem_wdata;
  logic [     MEM_STRB_W-1:0] o_mem_wstrb;
  logic                       o_mem_wlast;
  logic                       o_mem_bready;
  logic [       EV_COUNT-1:0] o_events;

  // frame side, held quiet unless the run lets frames share the channels
  logic [          MEM_ADDR_W-1:0] i_ring_base;
  logic [$clog2(RING_SLOTS_MAX):0] i_ring_slots;
  logic [                    15:0] i_slot_pages;
  logic [$clog2(RING_SLOTS_MAX):0] i_consumer;
  logic                            i_header_valid;
  header_t                         i_header;
  logic [              SHOT_W-1:0] i_header_shot;
  logic                            i_valid;
  logic                            i_first;
  logic                            i_last;
  logic [              WORD_W-1:0] i_word;
  logic                            i_trailer_valid;
  logic [              SHOT_W-1:0] i_trailer_shot;
  trailer_t                        i_trailer;

  assign i_ring_base = i_frame_ring_base;
  assign i_ring_slots = i_frame_ring_slots;
  assign i_slot_pages = i_frame_slot_pages;
  assign i_consumer = i_frame_consumer;
  assign i_header = i_frame_header;
  assign i_header_shot = i_frame_header_shot;
  assign i_first = i_frame_first;
  assign i_last = i_frame_last;
  assign i_word = i_frame_word;
  assign i_trailer_shot = i_frame_trailer_shot;
  assign i_trailer = i_frame_trailer;
  assign i_header_valid = (FRAMES != 0) && i_frame_header_valid;
  assign i_valid = (FRAMES != 0) && i_frame_valid;
  assign i_trailer_valid = (FRAMES != 0) && i_frame_trailer_valid;

  mth_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // small event rings, as the frame proof uses few slots
  assume property (@(posedge i_clk) 32'(i_event_records) <= RECORDS_MAX);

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
      .i_event_base(i_event_base),
      .i_event_records(i_event_records),
      .i_event_consumer(i_event_consumer),
      .o_event_producer(o_event_producer),
      .i_event_valid(i_event_valid),
      .i_event(i_event),
      .i_group_end(i_group_end),
      .i_group_more(i_group_more),
      .i_group_pair(i_group_pair),
      .o_event_room(o_event_room),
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

  mth_dma_events_props #(
      .GROUP_CLOCKS(GROUP_CLOCKS),
      .BURST_CLOCKS(BURST_CLOCKS)
  ) u_props (
      .*
  );

  // with frames on, their own rules drive the datapath and the host of the
  // frame ring, and their checks are left to the frame proof
  if (FRAMES != 0) begin : g_frames
    mth_dma_ring_props #(
        .RING_SLOTS_MAX(RING_SLOTS_MAX),
        .SLOT_PAGES_MAX(1)
    ) u_frames (
        .*
    );
  end

endmodule

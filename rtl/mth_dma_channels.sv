module mth_dma_channels
  import mth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame bursts
    input  logic                  i_frame_start,
    input  logic [MEM_ADDR_W-1:0] i_frame_base,
    input  logic                  i_frame_ready,
    output logic                  o_frame_raise,
    input  logic                  i_frame_beat_valid,
    input  logic [MEM_DATA_W-1:0] i_frame_beat,
    input  logic                  i_frame_beat_last,
    output logic                  o_frame_beat_ready,
    output logic                  o_frame_response,
    output logic                  o_frame_answered,

    // event bursts
    input  logic                                 i_event_ready,
    input  logic [               MEM_ADDR_W-1:0] i_event_addr,
    input  logic [$clog2(EVENT_BURST_BEATS)-1:0] i_event_len,
    output logic                                 o_event_raise,
    input  logic                                 i_event_beat_valid,
    input  logic [               MEM_DATA_W-1:0] i_event_beat,
    input  logic                                 i_event_beat_last,
    output logic                                 o_event_beat_ready,
    output logic                                 o_event_response,

    output logic o_idle,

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
    output logic                  o_mem_bready
);

  localparam int BURST_SHIFT = $clog2(BURST_BYTES);
  localparam int BURST_ADDR_W = MEM_ADDR_W - BURST_SHIFT;
  localparam int OUTSTANDING_MAX = 8;
  localparam int OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int KIND_DEPTH = OUTSTANDING_MAX;
  localparam int KIND_INDEX_W = $clog2(KIND_DEPTH);
  localparam int KIND_PTR_W = KIND_INDEX_W + 1;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  // address channel, shared by frame and event bursts
  logic                     awvalid_r;
  logic                     aw_event_r;
  logic [   MEM_ADDR_W-1:0] aw_addr_r;
  logic [              7:0] aw_len_r;
  logic [ BURST_ADDR_W-1:0] burst_addr_r;
  logic                     raise_free;
  logic                     issue;
  logic                     event_issue;
  logic                     raise;
  logic                     prefer_event_r;
  logic                     aw_done;
  logic                     frame_aw_done;

  // responses
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] frame_outstanding_r;
  logic                     bready_r;
  logic                     b_done;
  logic                     frame_b_done;

  // kind of every raised burst, read in order by the W and B sides
  logic [   KIND_DEPTH-1:0] kind_event_r;
  logic [   KIND_PTR_W-1:0] kind_write_r;
  logic [   KIND_PTR_W-1:0] kind_write_nxt;
  logic [   KIND_PTR_W-1:0] kind_w_r;
  logic [   KIND_PTR_W-1:0] kind_w_nxt;
  logic [   KIND_PTR_W-1:0] kind_b_r;
  logic [   KIND_PTR_W-1:0] kind_b_nxt;
  logic                     w_head_valid_r;
  logic                     w_head_event_r;
  logic                     b_head_valid_r;
  logic                     b_head_event_r;
  logic                     w_any_done;
  logic                     w_burst_done;

  // The two kinds take turns when both are ready.
  assign raise_free = !awvalid_r && (outstanding_r < OUTSTANDING_W'(OUTSTANDING_MAX));
  assign issue = raise_free && i_frame_ready && (!i_event_ready || !prefer_event_r);
  assign event_issue = raise_free && i_event_ready && (!i_frame_ready || prefer_event_r);
  assign raise = issue || event_issue;
  assign aw_done = awvalid_r && i_mem_awready;
  assign frame_aw_done = aw_done && !aw_event_r;
  assign b_done = i_mem_bvalid && bready_r;
  assign frame_b_done = b_done && !b_head_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      aw_event_r <= 1'b0;
      prefer_event_r <= 1'b0;
      outstanding_r <= '0;
      frame_outstanding_r <= '0;
      bready_r <= 1'b0;
    end else begin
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
    if (i_frame_start) begin
      burst_addr_r <= i_frame_base[MEM_ADDR_W-1:BURST_SHIFT];
    end else if (frame_aw_done) begin
      burst_addr_r <= burst_addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_addr_r <= {burst_addr_r, {BURST_SHIFT{1'b0}}};
      aw_len_r  <= 8'(BURST_BEATS - 1);
    end else if (event_issue) begin
      aw_addr_r <= i_event_addr;
      aw_len_r  <= 8'(i_event_len);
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

  assign o_frame_raise = issue;
  assign o_event_raise = event_issue;
  assign o_frame_beat_ready = i_mem_wready && w_head_valid_r && !w_head_event_r;
  assign o_event_beat_ready = i_mem_wready && w_head_valid_r && w_head_event_r;
  assign o_frame_response = frame_b_done;
  assign o_event_response = b_done && b_head_event_r;
  assign o_frame_answered = (frame_outstanding_r == '0)
                            || ((frame_outstanding_r == OUTSTANDING_W'(1)) && frame_b_done);
  assign o_idle = !awvalid_r && (outstanding_r == '0);

  // valids and bready are forced low in the first clock of a reset too
  assign o_mem_awvalid = awvalid_r && i_rst_n;
  assign o_mem_wvalid = w_head_valid_r && (w_head_event_r ? i_event_beat_valid : i_frame_beat_valid)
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
  assign o_mem_wdata = w_head_event_r ? i_event_beat : i_frame_beat;
  assign o_mem_wstrb = '1;
  assign o_mem_wlast = w_head_event_r ? i_event_beat_last : i_frame_beat_last;
  assign o_mem_bready = bready_r && i_rst_n;

  // the frame base is burst aligned
  logic unused_base;
  assign unused_base = ^i_frame_base[BURST_SHIFT-1:0];

`ifndef SYNTHESIS
  int unsigned frame_beat_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_beat_count <= 0;
    end else begin
      frame_beat_count <= frame_beat_count + 32'(w_any_done && !w_head_event_r);
    end
  end

  // reset
  assert property (@(posedge i_clk) i_rst_n && !$past(i_rst_n) |-> !awvalid_r && !bready_r)
  else $error("mth_dma_channels: transfer possible in the clock after reset");
  assert property (@(posedge i_clk) i_rst_n && !$past(
      i_rst_n
  ) |-> !w_head_valid_r && !w_head_event_r && !b_head_valid_r && !b_head_event_r)
  else $error("mth_dma_channels: kind queue heads not at their reset state after reset");

  // bursts of each kind
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && event_issue))
  else $error("mth_dma_channels: both kinds raised in one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mem_awvalid |-> (aw_event_r ? (o_mem_awlen < 8'(EVENT_BURST_BEATS))
                                      : (o_mem_awlen == 8'(BURST_BEATS - 1))))
  else $error("mth_dma_channels: burst of another length than its kind");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_any_done && !w_head_event_r |->
                   o_mem_wlast == (frame_beat_count % BURST_BEATS == BURST_BEATS - 1))
  else $error("mth_dma_channels: wlast not on beat 32 of a frame burst");

  // kind queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   KIND_PTR_W'(kind_write_r - kind_b_r) <= KIND_PTR_W'(KIND_DEPTH)
                   && KIND_PTR_W'(kind_w_r - kind_b_r) <= KIND_PTR_W'(kind_write_r - kind_b_r))
  else $error("mth_dma_channels: kind queue beyond depth or out of order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(outstanding_r) == 32'(KIND_PTR_W'(kind_write_r - kind_b_r)))
  else $error("mth_dma_channels: outstanding count differs from the kind queue");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   raise |-> KIND_PTR_W'(kind_write_r - kind_b_r) < KIND_PTR_W'(KIND_DEPTH))
  else $error("mth_dma_channels: burst raised with the kind queue full");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_wvalid |-> w_head_valid_r)
  else $error("mth_dma_channels: write data without a raised burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (w_head_valid_r == (kind_w_r != kind_write_r))
                   && (b_head_valid_r == (kind_b_r != kind_write_r)))
  else $error("mth_dma_channels: queue head valid differs from its pointers");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_head_valid_r |-> w_head_event_r == kind_event_r[kind_w_r[KIND_INDEX_W-1:0]])
  else $error("mth_dma_channels: W head differs from the kind of its burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_head_valid_r |-> b_head_event_r == kind_event_r[kind_b_r[KIND_INDEX_W-1:0]])
  else $error("mth_dma_channels: B head differs from the kind of its burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> b_head_valid_r && (kind_b_r != kind_w_r))
  else $error("mth_dma_channels: response before the last write beat of its burst");

  // responses
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_outstanding_r <= outstanding_r)
  else $error("mth_dma_channels: more frame bursts than bursts outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("mth_dma_channels: more than eight bursts outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> (outstanding_r != '0))
  else $error("mth_dma_channels: response without a burst");

  // cover points, registered first since the simulator samples input terms late
  logic cover_eight_outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_eight_outstanding_r <= 1'b0;
    end else begin
      cover_eight_outstanding_r <= outstanding_r == OUTSTANDING_W'(OUTSTANDING_MAX);
    end
  end

  cover_eight_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_eight_outstanding_r);
`endif

endmodule

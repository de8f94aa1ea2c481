module mth_dma_events
  import mth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // event ring registers
    input  logic [   MEM_ADDR_W-1:0] i_event_base,
    input  logic [EVENT_INDEX_W-1:0] i_event_records,
    input  logic [EVENT_INDEX_W-1:0] i_event_consumer,
    output logic [EVENT_INDEX_W-1:0] o_event_producer,
    output logic [EVENT_LIMIT_W-1:0] o_event_room,

    // records of one pair
    input logic                i_event_valid,
    input event_t              i_event,
    input logic                i_group_end,
    input logic                i_group_more,
    input logic   [SHOT_W-1:0] i_group_pair,

    // burst addresses
    output logic                                 o_burst_valid,
    output logic [               MEM_ADDR_W-1:0] o_burst_addr,
    output logic [$clog2(EVENT_BURST_BEATS)-1:0] o_burst_len,
    input  logic                                 i_burst_raise,

    // write data
    output logic                  o_beat_valid,
    output logic [MEM_DATA_W-1:0] o_beat,
    output logic                  o_beat_last,
    input  logic                  i_beat_ready,

    // responses, in burst order
    input logic i_response,
    input logic i_response_okay,

    output logic o_idle,
    output logic o_published,
    output logic o_failed
);

  localparam int RECORDS = EVENT_BUFFER_RECORDS;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int COUNT_W = RECORD_W + 1;
  localparam int BLOCK_W = $clog2(EVENT_BURST_BEATS);
  localparam int LEN_W = BLOCK_W;
  localparam int BEATS_W = BLOCK_W + 1;
  localparam int PAGE_SHIFT = 12;
  localparam int PAGE_W = MEM_ADDR_W - PAGE_SHIFT;
  localparam int RECORD_SHIFT = $clog2(MEM_STRB_W);
  localparam int OFFSET_W = EVENT_INDEX_W + RECORD_SHIFT;
  localparam int OPEN_W = $clog2(RECORDS / EVENT_BURST_BEATS + 2);
  localparam int FILL_W = EVENT_INDEX_W + 1;

  typedef enum logic [1:0] {
    GROUP_EMPTY,
    GROUP_COLLECT,
    GROUP_WRITE
  } group_e;

  group_e                     group_r;
  logic   [       WORD_W-1:0] buffer_r           [RECORDS];
  logic   [      COUNT_W-1:0] count_r;
  logic   [      COUNT_W-1:0] records_r;
  logic   [      COUNT_W-1:0] last_index_r;
  logic   [ EVENT_PAIR_W-1:0] pair_r;
  logic                       more_r;
  logic                       record_take;
  logic                       group_close;
  logic   [      COUNT_W-1:0] group_records;

  // ring position
  logic   [EVENT_INDEX_W-1:0] producer_r;
  logic   [EVENT_INDEX_W-1:0] ring_mask_r;
  logic   [EVENT_INDEX_W-1:0] position_mask;
  logic                       enable_r;
  logic                       restart_r;
  logic                       restart_done;
  logic   [              1:0] settle_r;
  logic   [EVENT_INDEX_W-1:0] fill_r;
  logic   [       FILL_W-1:0] space;
  logic   [EVENT_LIMIT_W-1:0] room_r;
  logic                       room_blocked;

  // bursts
  logic   [EVENT_INDEX_W-1:0] burst_position_r;
  logic   [      COUNT_W-1:0] burst_left_r;
  logic   [      BEATS_W-1:0] block_space;
  logic   [      BEATS_W-1:0] burst_beats;
  logic   [     OFFSET_W-1:0] burst_offset;
  logic                       burst_compute;
  logic                       request_valid_r;
  logic   [   MEM_ADDR_W-1:0] request_addr_r;
  logic   [        LEN_W-1:0] request_len_r;
  logic   [       OPEN_W-1:0] open_r;
  logic                       error_r;
  logic                       group_done;
  logic                       publish;

  // write data
  logic   [      BLOCK_W-1:0] start_low_r;
  logic   [      COUNT_W-1:0] data_index_r;
  logic                       beat_valid_r;
  logic   [   MEM_DATA_W-1:0] beat_r;
  logic                       beat_last_r;
  logic                       beat_take;
  logic                       beat_load;
  logic                       record_last;
  logic   [      BLOCK_W-1:0] record_block_index;

  // records are buffered until the group ends
  assign record_take   = i_event_valid && (group_r != GROUP_WRITE);
  assign group_records = count_r + COUNT_W'(record_take);
  assign group_close   = i_group_end && (group_r != GROUP_WRITE) && (group_records != '0);

  always_ff @(posedge i_clk) begin
    if (record_take) begin
      buffer_r[count_r[RECORD_W-1:0]] <= i_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= GROUP_EMPTY;
      count_r <= '0;
    end else begin
      case (group_r)
        GROUP_EMPTY, GROUP_COLLECT: begin
          count_r <= group_records;
          if (group_close) begin
            group_r <= GROUP_WRITE;
          end else if (record_take) begin
            group_r <= GROUP_COLLECT;
          end
        end
        GROUP_WRITE: begin
          if (group_done) begin
            group_r <= GROUP_EMPTY;
            count_r <= '0;
          end
        end
        default: begin
          group_r <= GROUP_EMPTY;
          count_r <= '0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_close) begin
      records_r <= group_records;
      last_index_r <= group_records - 1'b1;
      pair_r <= i_group_pair[EVENT_PAIR_W-1:0];
      more_r <= i_group_more;
      start_low_r <= producer_r[BLOCK_W-1:0];
    end
  end

  // bursts of the aligned blocks of 8 indexes, in index order
  assign block_space = BEATS_W'(EVENT_BURST_BEATS) - BEATS_W'(burst_position_r[BLOCK_W-1:0]);
  assign burst_beats = (burst_left_r < COUNT_W'(block_space)) ? BEATS_W'(burst_left_r) : block_space;
  assign burst_offset = {burst_position_r, {RECORD_SHIFT{1'b0}}};
  assign burst_compute = (group_r == GROUP_WRITE) && (burst_left_r != '0) && !request_valid_r;
  assign position_mask = ring_mask_r >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_left_r <= '0;
      request_valid_r <= 1'b0;
      open_r <= '0;
      error_r <= 1'b0;
    end else begin
      if (group_close) begin
        burst_left_r <= group_records;
        error_r <= 1'b0;
      end else if (burst_compute) begin
        burst_left_r <= burst_left_r - COUNT_W'(burst_beats);
      end
      if (burst_compute) begin
        request_valid_r <= 1'b1;
      end else if (i_burst_raise) begin
        request_valid_r <= 1'b0;
      end
      open_r <= open_r + OPEN_W'(i_burst_raise) - OPEN_W'(i_response);
      if (i_response && !i_response_okay) begin
        error_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_close) begin
      burst_position_r <= producer_r & position_mask;
    end else if (burst_compute) begin
      burst_position_r <= {burst_position_r[EVENT_INDEX_W-1:BLOCK_W] + 1'b1, {BLOCK_W{1'b0}}}
                          & position_mask;
    end
    if (burst_compute) begin
      request_addr_r <= {
        i_event_base[MEM_ADDR_W-1:PAGE_SHIFT] + PAGE_W'(burst_offset[OFFSET_W-1:PAGE_SHIFT]),
        burst_offset[PAGE_SHIFT-1:0]
      };
      request_len_r <= LEN_W'(burst_beats - 1'b1);
    end
  end

  // group close in the clock of its last response
  assign group_done = (group_r == GROUP_WRITE) && (burst_left_r == '0) && !request_valid_r
                      && ((open_r == '0) || ((open_r == OPEN_W'(1)) && i_response));
  assign publish = group_done && !error_r && !(i_response && !i_response_okay);

  // write data, one record a beat in index order
  assign beat_take = beat_valid_r && i_beat_ready;
  assign beat_load = (group_r == GROUP_WRITE) && (data_index_r != records_r)
                     && (!beat_valid_r || i_beat_ready);
  assign record_last = (data_index_r == last_index_r);
  assign record_block_index = start_low_r + data_index_r[BLOCK_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      data_index_r <= '0;
    end else begin
      if (group_close) begin
        data_index_r <= '0;
      end else if (beat_load) begin
        data_index_r <= data_index_r + 1'b1;
      end
      if (beat_load) begin
        beat_valid_r <= 1'b1;
      end else if (beat_take) begin
        beat_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      beat_r <= {buffer_r[data_index_r[RECORD_W-1:0]], more_r && record_last, pair_r};
      beat_last_r <= record_last || (record_block_index == '1);
    end
  end

  // ring position, restarted when enable rises once no group is held
  assign restart_done = restart_r && (group_r == GROUP_EMPTY) && !i_event_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      restart_r <= 1'b1;
      producer_r <= '0;
      ring_mask_r <= '0;
      settle_r <= '0;
    end else begin
      enable_r <= i_enable;
      ring_mask_r <= EVENT_INDEX_W'({i_event_records, 1'b0} - 1'b1);
      if (restart_done) begin
        restart_r  <= 1'b0;
        producer_r <= '0;
      end else if (publish) begin
        producer_r <= (producer_r + EVENT_INDEX_W'(records_r)) & ring_mask_r;
      end
      if (i_enable && !enable_r) begin
        restart_r <= 1'b1;
      end
      settle_r <= {settle_r[0], restart_done || publish};
    end
  end

  // Room is 0 from the first record of a group and for two clocks after the
  // producer moves, because the fill below lags the producer by a clock. The
  // rising edge of enable blocks it as well, because the restart is registered
  // a clock later and no group may be admitted against the old P.
  assign space = FILL_W'(i_event_records) - FILL_W'(fill_r);
  assign room_blocked = (group_r != GROUP_EMPTY) || i_event_valid || restart_r || (settle_r != '0)
                        || (i_enable && !enable_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      room_r <= '0;
    end else begin
      fill_r <= (producer_r - i_event_consumer) & ring_mask_r;
      if (room_blocked || space[FILL_W-1]) begin
        room_r <= '0;
      end else if (space >= FILL_W'(EVENT_LIMIT_MAX)) begin
        room_r <= EVENT_LIMIT_W'(EVENT_LIMIT_MAX);
      end else begin
        room_r <= EVENT_LIMIT_W'(space);
      end
    end
  end

  assign o_event_producer = producer_r;
  assign o_event_room = room_r;
  assign o_burst_valid = request_valid_r;
  assign o_burst_addr = request_addr_r;
  assign o_burst_len = request_len_r;
  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign o_beat_last = beat_last_r;
  assign o_idle = (group_r == GROUP_EMPTY);
  assign o_published = publish;
  assign o_failed = group_done && !publish;

  // the event ring base is page aligned, and the pair keeps its low bits
  logic unused_inputs;
  assign unused_inputs = ^{i_event_base[PAGE_SHIFT-1:0], i_group_pair[SHOT_W-1:EVENT_PAIR_W]};

`ifndef SYNTHESIS
  logic [EVENT_INDEX_W-1:0] expected_index_r;
  logic [EVENT_INDEX_W-1:0] expected_position;
  logic [   MEM_ADDR_W-1:0] raised_offset;
  logic [EVENT_INDEX_W-1:0] raised_position;

  assign expected_position = expected_index_r & position_mask;
  assign raised_offset = request_addr_r - {i_event_base[MEM_ADDR_W-1:PAGE_SHIFT], {PAGE_SHIFT{1'b0}}};
  assign raised_position = raised_offset[RECORD_SHIFT+:EVENT_INDEX_W];

  always_ff @(posedge i_clk) begin
    if (group_close) begin
      expected_index_r <= producer_r;
    end else if (i_burst_raise) begin
      expected_index_r <= (expected_index_r + EVENT_INDEX_W'(request_len_r) + 1'b1) & ring_mask_r;
    end
  end

  // buffer
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(RECORDS))
  else $error("mth_dma_events: buffer beyond 64 records");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_event_valid |-> (group_r != GROUP_WRITE) && (count_r < COUNT_W'(RECORDS)))
  else $error("mth_dma_events: record without a free place in the group buffer");

  // ring
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   publish |=> FILL_W'((producer_r - i_event_consumer) & ring_mask_r)
                   <= FILL_W'(i_event_records))
  else $error("mth_dma_events: producer beyond the consumer plus the ring size");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   publish |-> (records_r <= COUNT_W'(RECORDS)) && (records_r != '0))
  else $error("mth_dma_events: group size out of range");

  // bursts
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_burst_raise |-> request_valid_r && (group_r == GROUP_WRITE))
  else $error("mth_dma_events: burst raised without a request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_burst_raise |-> (raised_offset[RECORD_SHIFT-1:0] == '0)
                   && (raised_offset < MEM_ADDR_W'(1 << OFFSET_W))
                   && (raised_position == expected_position))
  else $error("mth_dma_events: group bursts out of index order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_burst_raise |-> 4'(request_addr_r[RECORD_SHIFT+:BLOCK_W]) + 4'(request_len_r)
                   < 4'(EVENT_BURST_BEATS))
  else $error("mth_dma_events: burst crosses a block of 8 records");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_response |-> (open_r != '0))
  else $error("mth_dma_events: response without an event burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_ready |-> beat_valid_r)
  else $error("mth_dma_events: beat taken before it is loaded");

  // cover points, registered first since the simulator samples input terms late
  logic cover_full_group_r;
  logic cover_group_error_r;
  logic cover_group_at_end_r;
  logic cover_restart_waits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_full_group_r <= 1'b0;
      cover_group_error_r <= 1'b0;
      cover_group_at_end_r <= 1'b0;
      cover_restart_waits_r <= 1'b0;
    end else begin
      cover_full_group_r <= group_close && (group_records == COUNT_W'(RECORDS));
      cover_group_error_r <= group_done && !publish;
      cover_group_at_end_r <= group_close && i_event_valid;
      cover_restart_waits_r <= restart_r && (group_r != GROUP_EMPTY);
    end
  end

  cover_full_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_full_group_r);
  cover_group_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_group_error_r);
  cover_group_at_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_group_at_end_r);
  cover_restart_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_restart_waits_r);
`endif

endmodule

module mth_regs
  import mth_pkg::*;
  import mth_regs_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768,
    parameter int MAX_CODE_LOG2 = CODE_LOG2_MAX,
    parameter int RING_SLOTS_MAX = 65536
) (
    input logic i_clk,
    input logic i_rst_n,

    // control slave
    input  logic                    i_csr_awvalid,
    output logic                    o_csr_awready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [             2:0] i_csr_awprot,
    input  logic                    i_csr_wvalid,
    output logic                    o_csr_wready,
    input  logic [  CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                    o_csr_bvalid,
    input  logic                    i_csr_bready,
    output logic [             1:0] o_csr_bresp,
    input  logic                    i_csr_arvalid,
    output logic                    o_csr_arready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [             2:0] i_csr_arprot,
    output logic                    o_csr_rvalid,
    input  logic                    i_csr_rready,
    output logic [  CSR_DATA_W-1:0] o_csr_rdata,
    output logic [             1:0] o_csr_rresp,

    // configuration out
    output cfg_t                  o_cfg,
    output grid_t                 o_grid,
    output logic                  o_enable,
    output logic                  o_resync,
    output logic                  o_seconds_set,
    output logic  [SECONDS_W-1:0] o_seconds_value,

    // frame ring
    output logic [          MEM_ADDR_W-1:0] o_ring_base,
    output logic [$clog2(RING_SLOTS_MAX):0] o_ring_slots,
    output logic [                    15:0] o_slot_pages,
    output logic [$clog2(RING_SLOTS_MAX):0] o_consumer,
    input  logic [$clog2(RING_SLOTS_MAX):0] i_producer,
    input  logic                            i_dma_idle,

    // event ring
    output logic [   MEM_ADDR_W-1:0] o_event_base,
    output logic [EVENT_INDEX_W-1:0] o_event_records,
    output logic [EVENT_INDEX_W-1:0] o_event_consumer,
    input  logic [EVENT_INDEX_W-1:0] i_event_producer,

    // launches and drain
    input logic              i_pair_boundary,
    input logic              i_running,
    input logic              i_launch,
    input logic [SHOT_W-1:0] i_launch_shot,
    input logic              i_shot_done,
    input logic [SHOT_W-1:0] i_shot_done_num,

    // S tables, datapath side
    input  logic                                               i_bitmap_read,
    input  logic    [   BITMAP_ADDR_W-1:0]                     i_bitmap_addr,
    output logic    [BITMAP_WORD_BINS-1:0]                     o_bitmap_data,
    input  logic                                               i_sensor_read,
    input  logic    [   SENSOR_ADDR_W-1:0]                     i_sensor_addr,
    output sensor_t                                            o_sensor_data,
    output logic    [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] o_sensor_count,

    // thresholds, datapath side
    input  logic                         i_threshold_read,
    input  logic [ THRESHOLD_ADDR_W-1:0] i_threshold_addr,
    output logic [EVENT_THRESHOLD_W-1:0] o_threshold,

    // status
    input  time_t                        i_time,
    input  logic                         i_lost_lock,
    input  logic                         i_ref_fault,
    input  logic                         i_timing_locked,
    input  logic          [ DELAY_W-1:0] i_track_delay,
    input  logic          [  FREQ_W-1:0] i_track_freq,
    input  laser_status_t                i_laser_status,
    input  logic          [EV_COUNT-1:0] i_events,
    output logic                         o_irq
);

  localparam int INDEX_W = $clog2(RING_SLOTS_MAX) + 1;
  localparam int FIBERS = fiber_count(VARIANT);
  localparam int CAUSE_W = 8;
  localparam logic [CSR_DATA_W-1:0] BLOCK_ID = 32'h4D54_4844;
  localparam logic [CSR_DATA_W-1:0] VERSION = CSR_DATA_W'({
    RELEASE_FIELD_W'(RELEASE_MAJOR), RELEASE_FIELD_W'(RELEASE_MINOR)
  });
  localparam logic [15:0] CAPS_BINS = (MAX_BINS >= 65536) ? 16'hFFFF : 16'(MAX_BINS);
  localparam bit HAS_TABLES = VARIANT == VARIANT_S;
  localparam int FIBER_WORDS = ceil_div(MAX_BINS, BITMAP_WORD_BINS);
  localparam int BITMAP_WORD_W = BITMAP_ADDR_W - FIBER_W;
  localparam int THRESHOLD_WORDS = FIBERS * EVENT_ZONES;

  // S tables: bitmap at 0x4000 + 512f + 4w, sensor table at 0x8000 + 1024f + 4s
  localparam int BITMAP_SPACE_W = BITMAP_ADDR_W;
  localparam int SENSOR_SPACE_W = SENSOR_ADDR_W;
  localparam int BITMAP_SPACE_BITS = WORD_ADDR_W - BITMAP_SPACE_W;
  localparam int SENSOR_SPACE_BITS = WORD_ADDR_W - SENSOR_SPACE_W;
  localparam logic [BITMAP_SPACE_BITS-1:0] BITMAP_SPACE = BITMAP_SPACE_BITS'('h4000 >> (BITMAP_SPACE_W + 2));
  localparam logic [SENSOR_SPACE_BITS-1:0] SENSOR_SPACE = SENSOR_SPACE_BITS'('h8000 >> (SENSOR_SPACE_W + 2));

  // address classes
  function automatic logic is_sensors(logic [WORD_ADDR_W-1:0] address);
    return HAS_TABLES && (address >= ADDR_SENSORS) && (address < ADDR_SENSORS + WORD_ADDR_W'(FIBER_MAX));
  endfunction

  function automatic logic is_bitmap(logic [BITMAP_SPACE_BITS-1:0] space,
                                     logic [BITMAP_WORD_W-1:0] word);
    return HAS_TABLES && (space == BITMAP_SPACE) && (32'(word) < 32'(FIBER_WORDS));
  endfunction

  function automatic logic is_sensor(logic [SENSOR_SPACE_BITS-1:0] space);
    return HAS_TABLES && (space == SENSOR_SPACE);
  endfunction

  function automatic logic is_threshold(logic [WORD_ADDR_W-1:0] address);
    return (address >= ADDR_THRESHOLD) && (address < ADDR_THRESHOLD + WORD_ADDR_W'(THRESHOLD_WORDS));
  endfunction


  // host channels
  logic                                            write_go;
  logic                                            read_go;
  logic                                            write_stall;
  logic                                            read_stall;
  logic                                            write_waiting;
  logic                                            read_waiting;
  logic                                            table_busy;

  // register state
  logic                                            enable_r;
  logic                                            resync_r;
  logic [       SECONDS_W-1:0]                     seconds_value_r;
  logic                                            seconds_set_r;
  logic [       SECONDS_W-1:0]                     seconds_latch_r;
  logic [         TICKS_W-1:0]                     grid_period_r;
  logic [         TICKS_W-1:0]                     grid_offset_r;
  logic [                15:0]                     launch_delay_r;
  logic [               31:12]                     ring_base_lo_r;
  logic [                 7:0]                     ring_base_hi_r;
  logic [         INDEX_W-1:0]                     ring_slots_r;
  logic [                15:0]                     slot_pages_r;
  logic [         INDEX_W-1:0]                     consumer_r;
  logic [               31:12]                     event_base_lo_r;
  logic [                 7:0]                     event_base_hi_r;
  logic [   EVENT_INDEX_W-1:0]                     event_records_r;
  logic [   EVENT_INDEX_W-1:0]                     event_consumer_r;
  logic [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] sensor_count_r;

  // banks and commit
  cfg_t                                            staged;
  cfg_t                                            active;
  logic                                            pending;
  logic                                            commit_error;
  logic [         CAUSE_W-1:0]                     cause;
  logic [       FIBER_MAX-1:0]                     replaced_fibers;
  logic                                            commit_wait;
  logic                                            apply;

  // interrupt and counters
  logic [        EV_COUNT-1:0]                     irq_status;
  logic [        EV_COUNT-1:0]                     irq_enable;
  logic [        EV_COUNT-1:0]                     count_select;
  logic [      CSR_DATA_W-1:0]                     count_word;

  // table accesses
  logic                                            waddr_bitmap;
  logic                                            waddr_sensor;
  logic                                            waddr_table;
  logic                                            raddr_bitmap;
  logic                                            raddr_sensor;
  logic                                            raddr_table;
  logic                                            waddr_sensors;
  logic [         FIBER_W-1:0]                     waddr_fiber;
  logic                                            table_refused;
  logic                                            table_sensor_s1_r;
  logic                                            table_sensor_s2_r;
  logic                                            bitmap_busy;
  logic                                            sensor_busy;
  logic                                            host_bitmap;
  logic                                            host_sensor;
  logic [  SENSOR_SPACE_W-1:0]                     host_addr;
  logic [      CSR_DATA_W-1:0]                     table_word;
  logic [      CSR_DATA_W-1:0]                     ram_word;
  logic                                            waddr_threshold;
  logic                                            raddr_threshold;
  logic                                            raddr_ram;
  logic                                            threshold_busy;
  logic                                            host_threshold;
  logic [THRESHOLD_ADDR_W-1:0]                     threshold_addr;
  logic                                            table_threshold_s1_r;
  logic                                            table_threshold_s2_r;

  // decoded write and read
  logic [     WORD_ADDR_W-1:0]                     waddr;
  logic [     WORD_ADDR_W-1:0]                     raddr;
  logic [      CSR_DATA_W-1:0]                     wdata;
  logic                                            ring_locked;
  logic                                            write_error;
  logic                                            staging_write;
  logic                                            waddr_tail;
  logic                                            check_input_write;
  logic                                            enable_rise;
  logic [      CSR_DATA_W-1:0]                     read_word;

  mth_regs_host u_host (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_csr_awvalid(i_csr_awvalid),
      .o_csr_awready(o_csr_awready),
      .i_csr_awaddr(i_csr_awaddr),
      .i_csr_awprot(i_csr_awprot),
      .i_csr_wvalid(i_csr_wvalid),
      .o_csr_wready(o_csr_wready),
      .i_csr_wdata(i_csr_wdata),
      .i_csr_wstrb(i_csr_wstrb),
      .o_csr_bvalid(o_csr_bvalid),
      .i_csr_bready(i_csr_bready),
      .o_csr_bresp(o_csr_bresp),
      .i_csr_arvalid(i_csr_arvalid),
      .o_csr_arready(o_csr_arready),
      .i_csr_araddr(i_csr_araddr),
      .i_csr_arprot(i_csr_arprot),
      .o_csr_rvalid(o_csr_rvalid),
      .i_csr_rready(i_csr_rready),
      .o_csr_rdata(o_csr_rdata),
      .o_csr_rresp(o_csr_rresp),
      .i_write_stall(write_stall),
      .i_write_error(write_error),
      .i_read_stall(read_stall),
      .i_read_ram(raddr_ram),
      .i_read_word(read_word),
      .i_ram_word(ram_word),
      .o_write_go(write_go),
      .o_read_go(read_go),
      .o_write_waiting(write_waiting),
      .o_read_waiting(read_waiting),
      .o_table_busy(table_busy),
      .o_waddr(waddr),
      .o_wdata(wdata),
      .o_raddr(raddr)
  );

  assign ring_locked = enable_r || !i_dma_idle;
  assign waddr_tail = is_tail(waddr, ADDR_STAGING_TAIL);
  assign staging_write = is_bank(waddr, ADDR_STAGING) || waddr_tail;
  assign waddr_sensors = is_sensors(waddr);
  assign check_input_write = staging_write || (waddr == ADDR_GRID_PERIOD) || (waddr == ADDR_SLOT_PAGES)
      || waddr_sensors;
  assign enable_rise = write_go && (waddr == ADDR_CONTROL) && wdata[0] && !enable_r;

  // the guard reads the banks as they are in the clock of the write
  assign waddr_bitmap = is_bitmap(waddr[WORD_ADDR_W-1:BITMAP_SPACE_W], waddr[BITMAP_WORD_W-1:0]);
  assign waddr_sensor = is_sensor(waddr[WORD_ADDR_W-1:SENSOR_SPACE_W]);
  assign waddr_table = waddr_bitmap || waddr_sensor || waddr_sensors;
  assign raddr_bitmap = is_bitmap(raddr[WORD_ADDR_W-1:BITMAP_SPACE_W], raddr[BITMAP_WORD_W-1:0]);
  assign raddr_sensor = is_sensor(raddr[WORD_ADDR_W-1:SENSOR_SPACE_W]);
  assign raddr_table = raddr_bitmap || raddr_sensor;
  assign waddr_threshold = is_threshold(waddr);
  assign raddr_threshold = is_threshold(raddr);
  assign raddr_ram = raddr_table || raddr_threshold;
  assign waddr_fiber = waddr_sensor ? waddr[SENSOR_SPACE_W-1-:FIBER_W]
      : (waddr_bitmap ? waddr[BITMAP_SPACE_W-1-:FIBER_W] : waddr[FIBER_W-1:0]);
  // the walk of the replaced bank can run after the new bank is applied
  assign table_refused = active.fiber_enable[waddr_fiber]
      || (pending && (staged.fiber_enable[waddr_fiber] || replaced_fibers[waddr_fiber]));

  always_comb begin
    write_error = 1'b0;
    if (staging_write) begin
      write_error = pending;
    end else if (waddr_table) begin
      write_error = table_refused
          || (waddr_sensors && (wdata[SENSOR_COUNT_W-1:0] > SENSOR_COUNT_W'(SENSOR_MAX)));
    end else begin
      case (waddr)
        ADDR_LAUNCH_DELAY: write_error = (wdata[15:0] < 16'(LAUNCH_DELAY_MIN));
        ADDR_RING_BASE_LO: write_error = ring_locked;
        ADDR_RING_BASE_HI: write_error = ring_locked;
        ADDR_RING_SLOTS:
        write_error = ring_locked || (wdata == '0) || (wdata > CSR_DATA_W'(RING_SLOTS_MAX));
        ADDR_SLOT_PAGES: write_error = ring_locked || (wdata[15:0] == '0);
        ADDR_CONSUMER: write_error = ({1'b0, wdata} >= (CSR_DATA_W + 1)'({ring_slots_r, 1'b0}));
        ADDR_EVENT_BASE_LO: write_error = ring_locked;
        ADDR_EVENT_BASE_HI: write_error = ring_locked;
        ADDR_EVENT_RECORDS:
        write_error = ring_locked || !$onehot(wdata[EVENT_INDEX_W-1:0]) ||
            (wdata[EVENT_INDEX_W-1:0] < EVENT_INDEX_W'(EVENT_RECORDS_MIN));
        ADDR_EVENT_CONSUMER:
        write_error = ({1'b0, wdata[EVENT_INDEX_W-1:0]} >= {event_records_r, 1'b0});
        default: write_error = 1'b0;
      endcase
    end
  end

  // a commit waits for the check pipeline to see the latest staging write, a
  // table access for a clock that the datapath leaves free, and a write for the
  // end of a table read, so that the read returns the table as it was handled
  assign write_stall = commit_wait || (waddr_bitmap && bitmap_busy) || (waddr_sensor && sensor_busy)
      || (waddr_threshold && threshold_busy);
  assign read_stall = (raddr_bitmap && bitmap_busy) || (raddr_sensor && sensor_busy)
      || (raddr_threshold && threshold_busy);

  // banks, commit checks, apply and drain
  mth_regs_bank #(
      .VARIANT(VARIANT),
      .MAX_BINS(MAX_BINS),
      .MAX_CODE_LOG2(MAX_CODE_LOG2),
      .CAUSE_W(CAUSE_W)
  ) u_bank (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_write_go(write_go),
      .i_write_error(write_error),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_staging_write(staging_write),
      .i_tail_write(waddr_tail),
      .i_check_input_write(check_input_write),
      .i_enable_rise(enable_rise),
      .i_grid_period(grid_period_r),
      .i_slot_pages(slot_pages_r),
      .i_sensor_count(sensor_count_r),
      .i_pair_boundary(i_pair_boundary),
      .i_running(i_running),
      .i_launch(i_launch),
      .i_launch_shot(i_launch_shot),
      .i_shot_done(i_shot_done),
      .i_shot_done_num(i_shot_done_num),
      .o_staged(staged),
      .o_active(active),
      .o_pending(pending),
      .o_error(commit_error),
      .o_cause(cause),
      .o_replaced_fibers(replaced_fibers),
      .o_commit_wait(commit_wait),
      .o_apply(apply)
  );

  // interrupt and event counters
  mth_regs_irq u_irq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_events(i_events),
      .i_write_go(write_go),
      .i_waddr(waddr),
      .i_wdata(wdata[EV_COUNT-1:0]),
      .i_read_go(read_go),
      .i_raddr(raddr),
      .o_irq_status(irq_status),
      .o_irq_enable(irq_enable),
      .o_count_select(count_select),
      .o_count_word(count_word),
      .o_irq(o_irq)
  );

  // host writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      resync_r <= 1'b0;
      seconds_value_r <= '0;
      seconds_set_r <= 1'b0;
      seconds_latch_r <= '0;
      grid_period_r <= '0;
      grid_offset_r <= '0;
      launch_delay_r <= 16'(LAUNCH_DELAY_MIN);
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
      ring_slots_r <= INDEX_W'(1);
      slot_pages_r <= 16'd1;
      consumer_r <= '0;
      event_base_lo_r <= '0;
      event_base_hi_r <= '0;
      event_records_r <= EVENT_INDEX_W'(EVENT_RECORDS_MIN);
      event_consumer_r <= '0;
      sensor_count_r <= '0;
    end else begin
      resync_r <= 1'b0;
      seconds_set_r <= 1'b0;
      if (read_go && (raddr == ADDR_TICKS)) begin
        seconds_latch_r <= i_time.seconds;
      end
      if (write_go && !write_error) begin
        if (waddr_sensors) begin
          sensor_count_r[waddr[FIBER_W-1:0]] <= wdata[SENSOR_COUNT_W-1:0];
        end
        case (waddr)
          ADDR_CONTROL: begin
            enable_r <= wdata[0];
            resync_r <= wdata[0] && wdata[1];
          end
          ADDR_SECONDS_SET: begin
            seconds_value_r <= wdata;
            seconds_set_r   <= 1'b1;
          end
          ADDR_GRID_PERIOD: grid_period_r <= wdata;
          ADDR_GRID_OFFSET: grid_offset_r <= wdata;
          ADDR_LAUNCH_DELAY: launch_delay_r <= wdata[15:0];
          ADDR_RING_BASE_LO: ring_base_lo_r <= wdata[31:12];
          ADDR_RING_BASE_HI: ring_base_hi_r <= wdata[7:0];
          ADDR_RING_SLOTS: ring_slots_r <= INDEX_W'(wdata);
          ADDR_SLOT_PAGES: slot_pages_r <= wdata[15:0];
          ADDR_CONSUMER: consumer_r <= INDEX_W'(wdata);
          ADDR_EVENT_BASE_LO: event_base_lo_r <= wdata[31:12];
          ADDR_EVENT_BASE_HI: event_base_hi_r <= wdata[7:0];
          ADDR_EVENT_RECORDS: event_records_r <= EVENT_INDEX_W'(wdata);
          ADDR_EVENT_CONSUMER: event_consumer_r <= EVENT_INDEX_W'(wdata);
          default: ;
        endcase
      end
    end
  end

  // read data
  always_comb begin
    read_word = '0;
    if (count_select != '0) begin
      read_word = count_word;
    end else if (is_bank(raddr, ADDR_STAGING)) begin
      read_word = bank_read(staged, 4'(raddr - ADDR_STAGING));
    end else if (is_bank(raddr, ADDR_ACTIVE)) begin
      read_word = bank_read(active, 4'(raddr - ADDR_ACTIVE));
    end else if (is_tail(raddr, ADDR_STAGING_TAIL)) begin
      read_word = bank_tail_read(
        staged.laser_average,
        staged.decimate_pairs,
        staged.decimate_bins,
        staged.event_enable,
        staged.event_zone,
        staged.event_limit,
        2'(raddr - ADDR_STAGING_TAIL)
      );
    end else if (is_tail(raddr, ADDR_ACTIVE_TAIL)) begin
      read_word = bank_tail_read(
        active.laser_average,
        active.decimate_pairs,
        active.decimate_bins,
        active.event_enable,
        active.event_zone,
        active.event_limit,
        2'(raddr - ADDR_ACTIVE_TAIL)
      );
    end else if (is_sensors(raddr)) begin
      read_word[SENSOR_COUNT_W-1:0] = sensor_count_r[raddr[FIBER_W-1:0]];
    end else begin
      case (raddr)
        ADDR_ID: read_word = BLOCK_ID;
        ADDR_CAPS: read_word = {CAPS_BINS, 8'h00, 4'(MAX_CODE_LOG2), 3'b000, VARIANT == VARIANT_S};
        ADDR_CONTROL: read_word[0] = enable_r;
        ADDR_COMMIT: read_word[15:0] = {cause, 6'b000000, commit_error, pending};
        ADDR_STATUS:
        read_word[4:0] = {i_dma_idle, i_timing_locked, i_ref_fault, i_lost_lock, i_running};
        ADDR_IRQ_STATUS: read_word[EV_COUNT-1:0] = irq_status;
        ADDR_IRQ_ENABLE: read_word[EV_COUNT-1:0] = irq_enable;
        ADDR_SECONDS_SET: read_word = seconds_value_r;
        ADDR_TICKS: read_word = i_time.ticks;
        ADDR_SECONDS: read_word = seconds_latch_r;
        ADDR_LOOP_FREQ: read_word = CSR_DATA_W'($signed(i_track_freq));
        ADDR_LOOP_DELAY: read_word[DELAY_W-1:0] = i_track_delay;
        ADDR_VERSION: read_word = VERSION;
        ADDR_LASER_STATUS: begin
          read_word[0] = i_laser_status.locked;
          read_word[LASER_STAGE_W:1] = i_laser_status.stage;
          read_word[LASER_STAGE_W+1] = i_laser_status.settled;
          read_word[31:16] = i_laser_status.mag;
        end
        ADDR_LASER_FREQ: read_word = i_laser_status.freq;
        ADDR_GRID_PERIOD: read_word = grid_period_r;
        ADDR_GRID_OFFSET: read_word = grid_offset_r;
        ADDR_LAUNCH_DELAY: read_word[15:0] = launch_delay_r;
        ADDR_RING_BASE_LO: read_word[31:12] = ring_base_lo_r;
        ADDR_RING_BASE_HI: read_word[7:0] = ring_base_hi_r;
        ADDR_RING_SLOTS: read_word[INDEX_W-1:0] = ring_slots_r;
        ADDR_SLOT_PAGES: read_word[15:0] = slot_pages_r;
        ADDR_PRODUCER: read_word[INDEX_W-1:0] = i_producer;
        ADDR_CONSUMER: read_word[INDEX_W-1:0] = consumer_r;
        ADDR_EVENT_BASE_LO: read_word[31:12] = event_base_lo_r;
        ADDR_EVENT_BASE_HI: read_word[7:0] = event_base_hi_r;
        ADDR_EVENT_RECORDS: read_word[EVENT_INDEX_W-1:0] = event_records_r;
        ADDR_EVENT_PRODUCER: read_word[EVENT_INDEX_W-1:0] = i_event_producer;
        ADDR_EVENT_CONSUMER: read_word[EVENT_INDEX_W-1:0] = event_consumer_r;
        ADDR_EPOCH: read_word[15:0] = {active.layout_epoch, active.epoch};
        default: read_word = '0;
      endcase
    end
  end

  // table and threshold reads return in the second clock
  always_ff @(posedge i_clk) begin
    table_sensor_s1_r <= raddr_sensor;
    table_sensor_s2_r <= table_sensor_s1_r;
    table_threshold_s1_r <= raddr_threshold;
    table_threshold_s2_r <= table_threshold_s1_r;
  end

  assign ram_word = table_threshold_s2_r ? CSR_DATA_W'(o_threshold) : table_word;

  // outputs
  assign o_cfg = active;
  assign o_grid.period = grid_period_r;
  assign o_grid.offset = grid_offset_r;
  assign o_grid.launch_delay = launch_delay_r;
  assign o_enable = enable_r;
  assign o_resync = resync_r;
  assign o_seconds_set = seconds_set_r;
  assign o_seconds_value = seconds_value_r;
  assign o_ring_base = {ring_base_hi_r, ring_base_lo_r, 12'h000};
  assign o_ring_slots = ring_slots_r;
  assign o_slot_pages = slot_pages_r;
  assign o_consumer = consumer_r;
  assign o_event_base = {event_base_hi_r, event_base_lo_r, 12'h000};
  assign o_event_records = event_records_r;
  assign o_event_consumer = event_consumer_r;

  // S tables
  assign host_bitmap = (write_go && waddr_bitmap && !write_error) || (read_go && raddr_bitmap);
  assign host_sensor = (write_go && waddr_sensor && !write_error) || (read_go && raddr_sensor);
  assign host_addr = write_go ? waddr[SENSOR_SPACE_W-1:0] : raddr[SENSOR_SPACE_W-1:0];
  assign o_sensor_count = sensor_count_r;

  // thresholds
  assign host_threshold = (write_go && waddr_threshold) || (read_go && raddr_threshold);
  assign threshold_addr = THRESHOLD_ADDR_W'(write_go ? waddr - ADDR_THRESHOLD : raddr - ADDR_THRESHOLD);

  mth_regs_thresholds #(
      .VARIANT(VARIANT)
  ) u_thresholds (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_threshold_read(i_threshold_read),
      .i_threshold_addr(i_threshold_addr),
      .o_threshold(o_threshold),
      .o_busy(threshold_busy),
      .i_host_access(host_threshold),
      .i_host_write(write_go),
      .i_host_addr(threshold_addr),
      .i_host_data(wdata[EVENT_THRESHOLD_W-1:0])
  );

  if (HAS_TABLES) begin : g_tables
    sensor_t host_sensor_data;

    assign host_sensor_data.first  = wdata[REFLECTOR_W-1:0];
    assign host_sensor_data.second = wdata[16+:REFLECTOR_W];

    mth_regs_tables #(
        .MAX_BINS(MAX_BINS)
    ) u_tables (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_bitmap_read(i_bitmap_read),
        .i_bitmap_addr(i_bitmap_addr),
        .o_bitmap_data(o_bitmap_data),
        .i_sensor_read(i_sensor_read),
        .i_sensor_addr(i_sensor_addr),
        .o_sensor_data(o_sensor_data),
        .o_bitmap_busy(bitmap_busy),
        .o_sensor_busy(sensor_busy),
        .i_host_bitmap(host_bitmap),
        .i_host_sensor(host_sensor),
        .i_host_write(write_go),
        .i_host_bitmap_addr(host_addr[BITMAP_SPACE_W-1:0]),
        .i_host_sensor_addr(host_addr),
        .i_host_bitmap_data(wdata),
        .i_host_sensor_data(host_sensor_data)
    );

    always_comb begin
      table_word = '0;
      if (table_sensor_s2_r) begin
        table_word[REFLECTOR_W-1:0] = o_sensor_data.first;
        table_word[16+:REFLECTOR_W] = o_sensor_data.second;
      end else begin
        table_word = o_bitmap_data;
      end
    end
  end else begin : g_no_tables
    assign o_bitmap_data = '0;
    assign o_sensor_data = '0;
    assign bitmap_busy = 1'b0;
    assign sensor_busy = 1'b0;
    assign table_word = '0;

    logic unused_tables;
    assign unused_tables = ^{i_bitmap_read, i_bitmap_addr, i_sensor_read, i_sensor_addr, host_bitmap,
                             host_sensor, host_addr, table_sensor_s2_r};
  end

`ifndef SYNTHESIS
  // A threshold access waits only for the datapath and for a table read in
  // flight, so it is handled in the first clock that leaves the RAM free.
  logic threshold_write_waiting;
  logic threshold_read_waiting;

  assign threshold_write_waiting = write_waiting && waddr_threshold;
  assign threshold_read_waiting  = read_waiting && raddr_threshold;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      threshold_write_waiting && !threshold_busy && !table_busy |-> write_go)
  else $error("mth_regs: threshold write not handled in a free clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      threshold_read_waiting && !threshold_busy && !table_busy && !write_go |-> read_go)
  else $error("mth_regs: threshold read not handled in a free clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_go && waddr_threshold |-> !write_error)
  else $error("mth_regs: threshold write refused");

  // cover points, registered first since the simulator samples input terms late
  logic cover_ticks_read_at_wrap_r;
  logic consumer_write_r;
  logic cover_consumer_meets_frame_r;
  logic cover_table_waits_for_datapath_r;
  logic cover_table_write_refused_by_staging_r;
  logic cover_table_write_meets_apply_r;
  logic threshold_waited_r;
  logic cover_threshold_waits_for_datapath_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_ticks_read_at_wrap_r <= 1'b0;
      consumer_write_r <= 1'b0;
      cover_consumer_meets_frame_r <= 1'b0;
      cover_table_waits_for_datapath_r <= 1'b0;
      cover_table_write_refused_by_staging_r <= 1'b0;
      cover_table_write_meets_apply_r <= 1'b0;
      threshold_waited_r <= 1'b0;
      cover_threshold_waits_for_datapath_r <= 1'b0;
    end else begin
      cover_ticks_read_at_wrap_r <= read_go && (raddr == ADDR_TICKS) && (i_time.ticks == '0);
      consumer_write_r <= write_go && !write_error && (waddr == ADDR_CONSUMER);
      cover_consumer_meets_frame_r <= consumer_write_r && i_events[EV_FRAME];
      cover_table_waits_for_datapath_r <= (read_waiting && !table_busy
          && ((raddr_bitmap && bitmap_busy) || (raddr_sensor && sensor_busy)))
          || (write_waiting
          && ((waddr_bitmap && bitmap_busy) || (waddr_sensor && sensor_busy)));
      cover_table_write_refused_by_staging_r <= write_go && waddr_table
          && !active.fiber_enable[waddr_fiber] && pending && staged.fiber_enable[waddr_fiber];
      cover_table_write_meets_apply_r <= write_go && waddr_table && apply;
      if (host_threshold) begin
        threshold_waited_r <= 1'b0;
      end else if ((threshold_write_waiting || threshold_read_waiting) && threshold_busy) begin
        threshold_waited_r <= 1'b1;
      end
      cover_threshold_waits_for_datapath_r <= host_threshold && threshold_waited_r;
    end
  end

  cover_ticks_read_at_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_ticks_read_at_wrap_r);
  cover_consumer_meets_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_consumer_meets_frame_r);
  cover_table_waits_for_datapath :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_table_waits_for_datapath_r);
  cover_table_write_refused_by_staging :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_table_write_refused_by_staging_r);
  cover_table_write_meets_apply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_table_write_meets_apply_r);
  cover_threshold_waits_for_datapath :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_threshold_waits_for_datapath_r);
`endif

endmodule

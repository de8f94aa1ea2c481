module mth_regs_tables
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // datapath
    input  logic                           i_bitmap_read,
    input  logic    [   BITMAP_ADDR_W-1:0] i_bitmap_addr,
    output logic    [BITMAP_WORD_BINS-1:0] o_bitmap_data,
    input  logic                           i_sensor_read,
    input  logic    [   SENSOR_ADDR_W-1:0] i_sensor_addr,
    output sensor_t                        o_sensor_data,

    // host
    output logic                           o_bitmap_busy,
    output logic                           o_sensor_busy,
    input  logic                           i_host_bitmap,
    input  logic                           i_host_sensor,
    input  logic                           i_host_write,
    input  logic    [   BITMAP_ADDR_W-1:0] i_host_bitmap_addr,
    input  logic    [   SENSOR_ADDR_W-1:0] i_host_sensor_addr,
    input  logic    [BITMAP_WORD_BINS-1:0] i_host_bitmap_data,
    input  sensor_t                        i_host_sensor_data
);

  localparam int FIBER_WORDS = ceil_div(MAX_BINS, BITMAP_WORD_BINS);
  localparam int WORD_SELECT_W = clog2_min1(FIBER_WORDS);
  localparam int BITMAP_RAM_W = FIBER_W + WORD_SELECT_W;
  localparam int BITMAP_WORD_W = BITMAP_ADDR_W - FIBER_W;
  localparam int SENSOR_W = $bits(sensor_t);

  function automatic logic [BITMAP_RAM_W-1:0] bitmap_ram_addr(logic [BITMAP_ADDR_W-1:0] address);
    return {address[BITMAP_ADDR_W-1-:FIBER_W], address[WORD_SELECT_W-1:0]};
  endfunction

  // datapath requests, registered on the way into the RAM
  logic                     bitmap_read_r;
  logic [ BITMAP_RAM_W-1:0] bitmap_addr_r;
  logic                     sensor_read_r;
  logic [SENSOR_ADDR_W-1:0] sensor_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bitmap_read_r <= 1'b0;
      sensor_read_r <= 1'b0;
    end else begin
      bitmap_read_r <= i_bitmap_read;
      sensor_read_r <= i_sensor_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bitmap_read) begin
      bitmap_addr_r <= bitmap_ram_addr(i_bitmap_addr);
    end
    if (i_sensor_read) begin
      sensor_addr_r <= i_sensor_addr;
    end
  end

  assign o_bitmap_busy = bitmap_read_r;
  assign o_sensor_busy = sensor_read_r;

  // bitmap
  logic                    bitmap_enable;
  logic                    bitmap_write;
  logic [BITMAP_RAM_W-1:0] bitmap_addr;

  assign bitmap_enable = bitmap_read_r || i_host_bitmap;
  assign bitmap_write  = !bitmap_read_r && i_host_write;
  assign bitmap_addr   = bitmap_read_r ? bitmap_addr_r : bitmap_ram_addr(i_host_bitmap_addr);

  mth_ram_sp #(
      .WORDS(FIBER_MAX << WORD_SELECT_W),
      .WIDTH(BITMAP_WORD_BINS)
  ) u_bitmap (
      .i_clk(i_clk),
      .i_en(bitmap_enable),
      .i_we(bitmap_write),
      .i_addr(bitmap_addr),
      .i_wdata(i_host_bitmap_data),
      .o_rdata(o_bitmap_data)
  );

  // sensor table
  logic                     sensor_enable;
  logic                     sensor_write;
  logic [SENSOR_ADDR_W-1:0] sensor_addr;
  logic [     SENSOR_W-1:0] sensor_rdata;

  assign sensor_enable = sensor_read_r || i_host_sensor;
  assign sensor_write  = !sensor_read_r && i_host_write;
  assign sensor_addr   = sensor_read_r ? sensor_addr_r : i_host_sensor_addr;

  mth_ram_sp #(
      .WORDS(FIBER_MAX * SENSOR_MAX),
      .WIDTH(SENSOR_W)
  ) u_sensor (
      .i_clk(i_clk),
      .i_en(sensor_enable),
      .i_we(sensor_write),
      .i_addr(sensor_addr),
      .i_wdata(i_host_sensor_data),
      .o_rdata(sensor_rdata)
  );

  assign o_sensor_data = sensor_rdata;

  // word bits above the window of a small build
  if (WORD_SELECT_W < BITMAP_WORD_W) begin : g_short_window
    logic unused_words;
    assign unused_words = ^{i_bitmap_addr[BITMAP_WORD_W-1:WORD_SELECT_W],
                            i_host_bitmap_addr[BITMAP_WORD_W-1:WORD_SELECT_W]};
  end

`ifndef SYNTHESIS
  initial begin
    assert (FIBER_WORDS <= (1 << BITMAP_WORD_W))
    else $error("mth_regs_tables: MAX_BINS %0d exceeds the bitmap address", MAX_BINS);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bitmap_read_r && i_host_bitmap))
  else $error("mth_regs_tables: host access on the bitmap in a datapath clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sensor_read_r && i_host_sensor))
  else $error("mth_regs_tables: host access on the sensor table in a datapath clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_host_bitmap && i_host_sensor))
  else $error("mth_regs_tables: host access on both tables");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_bitmap_read, i_sensor_read}
  ))
  else $error("mth_regs_tables: unknown datapath request");
`endif

endmodule

module mth_regs_thresholds
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D
) (
    input logic i_clk,
    input logic i_rst_n,

    // datapath
    input  logic                         i_threshold_read,
    input  logic [ THRESHOLD_ADDR_W-1:0] i_threshold_addr,
    output logic [EVENT_THRESHOLD_W-1:0] o_threshold,

    // host
    output logic                         o_busy,
    input  logic                         i_host_access,
    input  logic                         i_host_write,
    input  logic [ THRESHOLD_ADDR_W-1:0] i_host_addr,
    input  logic [EVENT_THRESHOLD_W-1:0] i_host_data
);

  localparam int FIBERS = fiber_count(VARIANT);
  localparam int WORDS = FIBERS * EVENT_ZONES;
  localparam int RAM_ADDR_W = $clog2(WORDS);

  // datapath request, registered on the way into the RAM
  logic                  read_r;
  logic [RAM_ADDR_W-1:0] read_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_threshold_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_threshold_read) begin
      read_addr_r <= i_threshold_addr[RAM_ADDR_W-1:0];
    end
  end

  assign o_busy = read_r;

  // the datapath request wins the port
  logic                  ram_enable;
  logic                  ram_write;
  logic [RAM_ADDR_W-1:0] ram_addr;

  assign ram_enable = read_r || i_host_access;
  assign ram_write  = !read_r && i_host_write;
  assign ram_addr   = read_r ? read_addr_r : i_host_addr[RAM_ADDR_W-1:0];

  mth_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(EVENT_THRESHOLD_W)
  ) u_ram (
      .i_clk(i_clk),
      .i_en(ram_enable),
      .i_we(ram_write),
      .i_addr(ram_addr),
      .i_wdata(i_host_data),
      .o_rdata(o_threshold)
  );

  // fiber bits above the fibers of D
  if (RAM_ADDR_W < THRESHOLD_ADDR_W) begin : g_short_fiber
    logic unused_fiber;
    assign unused_fiber = ^{i_threshold_addr[THRESHOLD_ADDR_W-1:RAM_ADDR_W],
                            i_host_addr[THRESHOLD_ADDR_W-1:RAM_ADDR_W]};
  end

`ifndef SYNTHESIS
  // expected read data, with every host write up to the read
  logic [ EVENT_THRESHOLD_W-1:0] reference      [             WORDS];
  logic [             WORDS-1:0] written_r;
  logic [ EVENT_THRESHOLD_W-1:0] expected;
  logic                          expected_known;
  logic [ EVENT_THRESHOLD_W-1:0] expected_r     [TABLE_READ_LATENCY];
  logic [TABLE_READ_LATENCY-1:0] check_r;
  logic                          host_stored;
  logic [        RAM_ADDR_W-1:0] datapath_word;

  assign host_stored = ram_enable && ram_write;
  assign datapath_word = i_threshold_addr[RAM_ADDR_W-1:0];
  assign expected = (host_stored && (ram_addr == datapath_word)) ? i_host_data
      : reference[datapath_word];
  assign expected_known = (host_stored && (ram_addr == datapath_word)) || written_r[datapath_word];

  always_ff @(posedge i_clk) begin
    if (host_stored) begin
      reference[ram_addr] <= i_host_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      check_r   <= '0;
    end else begin
      if (host_stored) begin
        written_r[ram_addr] <= 1'b1;
      end
      check_r <= {check_r[TABLE_READ_LATENCY-2:0], i_threshold_read && expected_known};
    end
  end

  always_ff @(posedge i_clk) begin
    expected_r[0] <= expected;
    for (int stage = 1; stage < TABLE_READ_LATENCY; stage++) begin
      expected_r[stage] <= expected_r[stage-1];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_r && i_host_access))
  else $error("mth_regs_thresholds: host access in a datapath clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_threshold_read))
  else $error("mth_regs_thresholds: unknown datapath request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_threshold_read |-> (32'(i_threshold_addr) < 32'(WORDS)))
  else $error("mth_regs_thresholds: datapath read beyond the fibers of the variant");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_r[TABLE_READ_LATENCY-1] |-> (o_threshold == expected_r[TABLE_READ_LATENCY-1]))
  else
    $error(
        "mth_regs_thresholds: threshold 0x%0h, expected 0x%0h %0d clocks after the read",
        o_threshold,
        expected_r[TABLE_READ_LATENCY-1],
        TABLE_READ_LATENCY
    );
`endif

endmodule

module mth_ram_1r1w
  import mth_pkg::*;
#(
    parameter int WORDS = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_we,
    input  logic [$clog2(WORDS)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_re,
    input  logic [$clog2(WORDS)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  // read data appear two clocks after the request, and a read of the entry
  // written in the same clock is not allowed
  localparam bit USE_MACRO = (WORDS * WIDTH) > RAM_FLOP_BITS_MAX;
  localparam int KIND = ram_macro(WORDS, WIDTH, RAM_1R1W_FIRST, RAM_1R1W_LAST);
  localparam int MWIDTH = RAM_WIDTH[KIND];
  localparam int MADDR_W = $clog2(RAM_DEPTH[KIND]);
  localparam int ROWS = ceil_div(WORDS, RAM_DEPTH[KIND]);
  localparam int COLS = ceil_div(WIDTH, MWIDTH);
  localparam int ROW_W = clog2_min1(ROWS);
  localparam int ROW_SLOTS = (ROWS <= 1) ? 1 : (1 << ROW_W);

  logic [WIDTH-1:0] rdata_r;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] store  [WORDS];
    logic [WIDTH-1:0] read_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        store[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_r <= store[i_raddr];
      end
    end

    always_ff @(posedge i_clk) begin
      rdata_r <= read_r;
    end
  end else begin : g_macros
    logic [  ROW_SLOTS-1:0][COLS*MWIDTH-1:0] row_data;
    logic [COLS*MWIDTH-1:0]                  write_word;
    logic [      ROW_W-1:0]                  write_row;
    logic [      ROW_W-1:0]                  read_row;

    assign write_word = (COLS * MWIDTH)'(i_wdata);
    if (ROWS > 1) begin : g_row_select
      assign write_row = ROW_W'(i_waddr >> MADDR_W);
      assign read_row  = ROW_W'(i_raddr >> MADDR_W);
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // rows past the last macro read zero, so every row select is defined
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_pad
      assign row_data[row] = '0;
    end

    // every macro kind has the same pins
    `define MTH_RAM_1R1W_MACRO(NAME) \
    NAME u_macro ( \
        .wclk(i_clk), \
        .wen_in(write_enable), \
        .waddr_in(i_waddr[MADDR_W-1:0]), \
        .wdata_in(write_word[col*MWIDTH+:MWIDTH]), \
        .wmask_in({MWIDTH{1'b1}}), \
        .rclk(i_clk), \
        .ren_in(read_enable), \
        .raddr_in(i_raddr[MADDR_W-1:0]), \
        .rdata_out(rd) \
    );

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic write_enable;
      logic read_enable;
      assign write_enable = i_we && (write_row == ROW_W'(row));
      assign read_enable  = i_re && (read_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MWIDTH-1:0] rd;
        assign row_data[row][col*MWIDTH+:MWIDTH] = rd;

        if (KIND == RAM_1R1W_FIRST) begin : g_64x64
          `MTH_RAM_1R1W_MACRO(fakeregfile_64x64)
        end else if (KIND == RAM_1R1W_FIRST + 1) begin : g_128x64
          `MTH_RAM_1R1W_MACRO(fakeregfile_128x64)
        end else begin : g_32x46
          `MTH_RAM_1R1W_MACRO(fakeregfile_32x46)
        end
      end
    end

    `undef MTH_RAM_1R1W_MACRO

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          row_r <= read_row;
        end
      end

      always_ff @(posedge i_clk) begin
        rdata_r <= row_data[row_r][WIDTH-1:0];
      end
    end else begin : g_one_row
      always_ff @(posedge i_clk) begin
        rdata_r <= row_data[0][WIDTH-1:0];
      end
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // the controls come from registers that hold power-up values until the
  // first clock edge of reset, so the check starts after that edge
  bit checks_on;
  initial checks_on = 1'b0;
  always @(posedge i_clk) checks_on <= 1'b1;

  assert property (@(posedge i_clk) checks_on |-> !(i_we && i_re && (i_waddr == i_raddr)))
  else $error("mth_ram_1r1w: read and write of one entry in one clock");
`endif

endmodule

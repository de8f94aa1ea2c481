module mth_ram_sp
  import mth_pkg::*;
#(
    parameter int WORDS = 64,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(WORDS)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  // read data appear two clocks after the request: array, then output register
  localparam int ADDR_W = $clog2(WORDS);
  localparam bit USE_MACRO = (WORDS * WIDTH) > RAM_FLOP_BITS_MAX;
  localparam int KIND = ram_macro(WORDS, WIDTH, RAM_SP_FIRST, RAM_SP_LAST);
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
      if (i_en) begin
        if (i_we) begin
          store[i_addr] <= i_wdata;
        end else begin
          read_r <= store[i_addr];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      rdata_r <= read_r;
    end
  end else begin : g_macros
    logic [  ROW_SLOTS-1:0][COLS*MWIDTH-1:0] row_data;
    logic [COLS*MWIDTH-1:0]                  write_word;
    logic [      ROW_W-1:0]                  row_select;
    logic [    MADDR_W-1:0]                  macro_addr;

    assign write_word = (COLS * MWIDTH)'(i_wdata);
    assign macro_addr = i_addr[MADDR_W-1:0];
    if (ROWS > 1) begin : g_row_select
      assign row_select = ROW_W'(i_addr >> MADDR_W);
    end else begin : g_single_row
      assign row_select = '0;
    end

    // rows past the last macro read zero, so every row select is defined
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_pad
      assign row_data[row] = '0;
    end

    // every macro kind has the same pins
    `define MTH_RAM_SP_MACRO(NAME) \
    NAME u_macro ( \
        .clk(i_clk), \
        .ce_in(row_enable), \
        .we_in(i_we), \
        .addr_in(macro_addr), \
        .wd_in(wd), \
        .rd_out(rd) \
    );

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;
      assign row_enable = i_en && (row_select == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MWIDTH-1:0] wd;
        logic [MWIDTH-1:0] rd;
        assign wd = write_word[col*MWIDTH+:MWIDTH];
        assign row_data[row][col*MWIDTH+:MWIDTH] = rd;

        if (KIND == 0) begin : g_2048x39
          `MTH_RAM_SP_MACRO(fakeram7_2048x39)
        end else if (KIND == 1) begin : g_256x256
          `MTH_RAM_SP_MACRO(fakeram7_256x256)
        end else if (KIND == 2) begin : g_256x32
          `MTH_RAM_SP_MACRO(fakeram7_256x32)
        end else if (KIND == 3) begin : g_128x64
          `MTH_RAM_SP_MACRO(fakeram7_128x64)
        end else if (KIND == 4) begin : g_64x256
          `MTH_RAM_SP_MACRO(fakeram7_64x256)
        end else if (KIND == 5) begin : g_256x128
          `MTH_RAM_SP_MACRO(fakeram_256x128)
        end else begin : g_256x64
          `MTH_RAM_SP_MACRO(fakeram_256x64)
        end
      end
    end

    `undef MTH_RAM_SP_MACRO

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row_select;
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
  // first clock edge of reset, so the checks start after that edge
  bit checks_on;
  initial checks_on = 1'b0;
  always @(posedge i_clk) checks_on <= 1'b1;

  assert property (@(posedge i_clk) checks_on && i_en |-> !$isunknown({i_we, i_addr}))
  else $error("mth_ram_sp: unknown control");
  if (WORDS != (1 << ADDR_W)) begin : g_depth_check
    assert property (@(posedge i_clk) checks_on && i_en |-> (i_addr < ADDR_W'(WORDS)))
    else $error("mth_ram_sp: address beyond depth");
  end
`endif

endmodule

module mth_ram_1r1w #(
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
  localparam int FLOP_BITS_MAX = 4096;
  localparam int MACRO_KINDS = 3;
  localparam int MACRO_DEPTH[MACRO_KINDS] = '{64, 128, 32};
  localparam int MACRO_WIDTH[MACRO_KINDS] = '{64, 64, 46};

  function automatic int pick_macro();
    int best = 0;
    longint best_bits = 0;
    int best_count = 0;
    for (int kind = 0; kind < MACRO_KINDS; kind++) begin
      int rows = (WORDS + MACRO_DEPTH[kind] - 1) / MACRO_DEPTH[kind];
      int cols = (WIDTH + MACRO_WIDTH[kind] - 1) / MACRO_WIDTH[kind];
      longint bits = longint'(rows) * cols * MACRO_DEPTH[kind] * MACRO_WIDTH[kind];
      if (kind == 0 || bits < best_bits || (bits == best_bits && rows * cols < best_count)) begin
        best = kind;
        best_bits = bits;
        best_count = rows * cols;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (WORDS * WIDTH) > FLOP_BITS_MAX;
  localparam int KIND = pick_macro();
  localparam int DEPTH = MACRO_DEPTH[KIND];
  localparam int MWIDTH = MACRO_WIDTH[KIND];
  localparam int MADDR_W = $clog2(DEPTH);
  localparam int ROWS = (WORDS + DEPTH - 1) / DEPTH;
  localparam int COLS = (WIDTH + MWIDTH - 1) / MWIDTH;
  localparam int ROW_W = (ROWS <= 1) ? 1 : $clog2(ROWS);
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

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic write_enable;
      logic read_enable;
      assign write_enable = i_we && (write_row == ROW_W'(row));
      assign read_enable  = i_re && (read_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MWIDTH-1:0] rd;
        assign row_data[row][col*MWIDTH+:MWIDTH] = rd;

        if (KIND == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk(i_clk),
              .wen_in(write_enable),
              .waddr_in(i_waddr[MADDR_W-1:0]),
              .wdata_in(write_word[col*MWIDTH+:MWIDTH]),
              .wmask_in({MWIDTH{1'b1}}),
              .rclk(i_clk),
              .ren_in(read_enable),
              .raddr_in(i_raddr[MADDR_W-1:0]),
              .rdata_out(rd)
          );
        end else if (KIND == 1) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk(i_clk),
              .wen_in(write_enable),
              .waddr_in(i_waddr[MADDR_W-1:0]),
              .wdata_in(write_word[col*MWIDTH+:MWIDTH]),
              .wmask_in({MWIDTH{1'b1}}),
              .rclk(i_clk),
              .ren_in(read_enable),
              .raddr_in(i_raddr[MADDR_W-1:0]),
              .rdata_out(rd)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk(i_clk),
              .wen_in(write_enable),
              .waddr_in(i_waddr[MADDR_W-1:0]),
              .wdata_in(write_word[col*MWIDTH+:MWIDTH]),
              .wmask_in({MWIDTH{1'b1}}),
              .rclk(i_clk),
              .ren_in(read_enable),
              .raddr_in(i_raddr[MADDR_W-1:0]),
              .rdata_out(rd)
          );
        end
      end
    end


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

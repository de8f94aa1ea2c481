module mth_golay_stage
  import mth_pkg::*;
#(
    parameter int STAGE  = 0,
    parameter int WIDTH  = CHIP_W,
    parameter int DELAY  = 4,
    parameter bit IN_RAM = 1'b0,
    parameter int TAG_W  = 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_first,
    input  logic        [CODE_LOG2_W-1:0] i_code_log2,
    input  logic        [      TAG_W-1:0] i_tag,
    input  logic signed [      WIDTH-1:0] i_p_i,
    input  logic signed [      WIDTH-1:0] i_p_q,
    input  logic signed [      WIDTH-1:0] i_q_i,
    input  logic signed [      WIDTH-1:0] i_q_q,
    output logic                          o_valid,
    output logic                          o_first,
    output logic        [      TAG_W-1:0] o_tag,
    output logic signed [        WIDTH:0] o_p_i,
    output logic signed [        WIDTH:0] o_p_q,
    output logic signed [        WIDTH:0] o_q_i,
    output logic signed [        WIDTH:0] o_q_q
);

  localparam int PAIR_W = 2 * WIDTH;

  // bypass bit, taken on chip 0 of every shot; stages below the shortest
  // code are always active, so synthesis drops their bypass path
  logic active;

  if (STAGE >= CODE_LOG2_MIN) begin : g_bypass
    logic active_r;

    assign active = i_first ? (CODE_LOG2_W'(STAGE) < i_code_log2) : active_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r <= 1'b0;
      end else if (i_valid && i_first) begin
        active_r <= active;
      end
    end
  end else begin : g_active
    logic unused_code_log2;

    assign unused_code_log2 = ^i_code_log2;
    assign active = 1'b1;
  end

  // delayed p path
  logic                    late_valid;
  logic                    late_first;
  logic                    late_active;
  logic        [TAG_W-1:0] late_tag;
  logic signed [WIDTH-1:0] late_q_i;
  logic signed [WIDTH-1:0] late_q_q;
  logic signed [WIDTH-1:0] late_p_i;
  logic signed [WIDTH-1:0] late_p_q;
  logic signed [WIDTH-1:0] delayed_i;
  logic signed [WIDTH-1:0] delayed_q;

  if (!IN_RAM) begin : g_shift
    logic [PAIR_W-1:0] line_r[DELAY];

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        line_r[0] <= {i_p_i, i_p_q};
        for (int entry = 1; entry < DELAY; entry++) begin
          line_r[entry] <= line_r[entry-1];
        end
      end
    end

    assign late_valid = i_valid;
    assign late_first = i_first;
    assign late_active = active;
    assign late_tag = i_tag;
    assign late_q_i = i_q_i;
    assign late_q_q = i_q_q;
    assign late_p_i = i_p_i;
    assign late_p_q = i_p_q;
    assign {delayed_i, delayed_q} = line_r[DELAY-1];
  end else begin : g_ram
    // two samples per word: the even sample reads the word, the odd one
    // writes both back, so the port is never asked for both in one clock
    localparam int WORDS = DELAY / 2;
    localparam int ADDR_W = $clog2(WORDS);
    localparam int PIPE = 2;

    logic                       parity_r;
    logic        [  ADDR_W-1:0] address_r;
    logic        [  PAIR_W-1:0] even_r;
    logic        [2*PAIR_W-1:0] word;
    logic        [2*PAIR_W-1:0] read_word;
    logic        [  PAIR_W-1:0] read_sample;
    logic                       pipe_valid_r [PIPE];
    logic                       pipe_first_r [PIPE];
    logic                       pipe_active_r[PIPE];
    logic                       pipe_parity_r[PIPE];
    logic        [   TAG_W-1:0] pipe_tag_r   [PIPE];
    logic signed [   WIDTH-1:0] pipe_q_i_r   [PIPE];
    logic signed [   WIDTH-1:0] pipe_q_q_r   [PIPE];
    logic signed [   WIDTH-1:0] pipe_p_i_r   [PIPE];
    logic signed [   WIDTH-1:0] pipe_p_q_r   [PIPE];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        parity_r  <= 1'b0;
        address_r <= '0;
      end else if (i_valid) begin
        parity_r <= !parity_r;
        if (parity_r) begin
          address_r <= address_r + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid && !parity_r) begin
        even_r <= {i_p_i, i_p_q};
      end
    end

    assign word = {i_p_i, i_p_q, even_r};

    mth_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(2 * PAIR_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_en(i_valid),
        .i_we(parity_r),
        .i_addr(address_r),
        .i_wdata(word),
        .o_rdata(read_word)
    );

    // direct path waits for the read data
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pipe_valid_r[0] <= 1'b0;
        pipe_valid_r[1] <= 1'b0;
      end else begin
        pipe_valid_r[0] <= i_valid;
        pipe_valid_r[1] <= pipe_valid_r[0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        pipe_first_r[0] <= i_first;
        pipe_active_r[0] <= active;
        pipe_parity_r[0] <= parity_r;
        pipe_tag_r[0] <= i_tag;
        pipe_q_i_r[0] <= i_q_i;
        pipe_q_q_r[0] <= i_q_q;
        pipe_p_i_r[0] <= i_p_i;
        pipe_p_q_r[0] <= i_p_q;
      end
      if (pipe_valid_r[0]) begin
        pipe_first_r[1] <= pipe_first_r[0];
        pipe_active_r[1] <= pipe_active_r[0];
        pipe_parity_r[1] <= pipe_parity_r[0];
        pipe_tag_r[1] <= pipe_tag_r[0];
        pipe_q_i_r[1] <= pipe_q_i_r[0];
        pipe_q_q_r[1] <= pipe_q_q_r[0];
        pipe_p_i_r[1] <= pipe_p_i_r[0];
        pipe_p_q_r[1] <= pipe_p_q_r[0];
      end
    end

    assign read_sample = pipe_parity_r[1] ? read_word[2*PAIR_W-1:PAIR_W] : read_word[PAIR_W-1:0];
    assign late_valid = pipe_valid_r[1];
    assign late_first = pipe_first_r[1];
    assign late_active = pipe_active_r[1];
    assign late_tag = pipe_tag_r[1];
    assign late_q_i = pipe_q_i_r[1];
    assign late_q_q = pipe_q_q_r[1];
    assign late_p_i = pipe_p_i_r[1];
    assign late_p_q = pipe_p_q_r[1];
    assign {delayed_i, delayed_q} = read_sample;

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_valid_r[1] |-> !$isunknown(
        pipe_parity_r[1]
    ))
    else $error("mth_golay_stage: unknown word half");
`endif
  end

  // butterfly
  logic                    valid_r;
  logic                    first_r;
  logic        [TAG_W-1:0] tag_r;
  logic signed [  WIDTH:0] p_i_r;
  logic signed [  WIDTH:0] p_q_r;
  logic signed [  WIDTH:0] q_i_r;
  logic signed [  WIDTH:0] q_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= late_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_valid) begin
      first_r <= late_first;
      tag_r   <= late_tag;
      if (late_active) begin
        p_i_r <= (WIDTH + 1)'(delayed_i) + (WIDTH + 1)'(late_q_i);
        p_q_r <= (WIDTH + 1)'(delayed_q) + (WIDTH + 1)'(late_q_q);
        q_i_r <= (WIDTH + 1)'(delayed_i) - (WIDTH + 1)'(late_q_i);
        q_q_r <= (WIDTH + 1)'(delayed_q) - (WIDTH + 1)'(late_q_q);
      end else begin
        p_i_r <= (WIDTH + 1)'(late_p_i);
        p_q_r <= (WIDTH + 1)'(late_p_q);
        q_i_r <= (WIDTH + 1)'(late_q_i);
        q_q_r <= (WIDTH + 1)'(late_q_q);
      end
    end
  end

  assign o_valid = valid_r;
  assign o_first = valid_r && first_r;
  assign o_tag   = tag_r;
  assign o_p_i   = p_i_r;
  assign o_p_q   = p_q_r;
  assign o_q_i   = q_i_r;
  assign o_q_q   = q_q_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid)
  else $error("mth_golay_stage: first without valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("mth_golay_stage: unknown valid");
`endif

endmodule

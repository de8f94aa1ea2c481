module mth_formal_start (
    input logic i_clk,
    input logic i_rst_n
);

  // the proof starts in reset
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  assume property (@(posedge i_clk) !initial_r || !i_rst_n);

endmodule

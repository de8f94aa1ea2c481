module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  mth_macro_regfile #(
      .ADDR_W(6),
      .DATA_W(64)
  ) u_model (
      .i_write_clk(wclk),
      .i_write(wen_in),
      .i_write_addr(waddr_in),
      .i_write_data(wdata_in),
      .i_write_mask(wmask_in),
      .i_read_clk(rclk),
      .i_read(ren_in),
      .i_read_addr(raddr_in),
      .o_read_data(rdata_out)
  );

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  mth_macro_ram #(
      .ADDR_W(8),
      .DATA_W(256)
  ) u_model (
      .i_clk(clk),
      .i_enable(ce_in),
      .i_write(we_in),
      .i_addr(addr_in),
      .i_data(wd_in),
      .o_data(rd_out)
  );

endmodule

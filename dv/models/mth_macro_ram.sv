module mth_macro_ram #(
    parameter int ADDR_W = 1,
    parameter int DATA_W = 1
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [DATA_W-1:0] i_data,
    output logic [DATA_W-1:0] o_data
);

  localparam int WORDS = 2 ** ADDR_W;

  logic [DATA_W-1:0] store[WORDS];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (i_write) begin
        store[i_addr] <= i_data;
      end else begin
        o_data <= store[i_addr];
      end
    end
  end

endmodule

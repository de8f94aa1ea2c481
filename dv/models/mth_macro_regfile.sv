module mth_macro_regfile #(
    parameter int ADDR_W = 1,
    parameter int DATA_W = 1
) (
    input  logic              i_write_clk,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [DATA_W-1:0] i_write_data,
    input  logic [DATA_W-1:0] i_write_mask,
    input  logic              i_read_clk,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [DATA_W-1:0] o_read_data
);

  localparam int WORDS = 2 ** ADDR_W;

  logic [DATA_W-1:0] store[WORDS];

  always_ff @(posedge i_write_clk) begin
    if (i_write) begin
      store[i_write_addr] <= (store[i_write_addr] & ~i_write_mask) | (i_write_data & i_write_mask);
    end
  end

  // a read of the entry written in the same clock returns the old word
  always_ff @(posedge i_read_clk) begin
    if (i_read) begin
      o_read_data <= store[i_read_addr];
    end
  end

endmodule

module mth_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] store       [DEPTH];
  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               push;
  logic               pop;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);

  // below 2^n entries the read index is clamped, so that no missing entry is read
  if (DEPTH == (1 << PTR_W)) begin : g_full_index
    assign o_data = store[read_ptr_r];
  end else begin : g_clamped_index
    localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
    assign o_data = store[(read_ptr_r>LAST)?LAST : read_ptr_r];
  end

  assign o_count = count_r;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        write_ptr_r <= advance(write_ptr_r);
      end
      if (pop) begin
        read_ptr_r <= advance(read_ptr_r);
      end
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      store[write_ptr_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  // a depth of 2^n - 1 fills the count, so there is nothing to check
  if (DEPTH + 1 != (1 << COUNT_W)) begin : g_count_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
    else $error("mth_fifo: count beyond depth");
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("mth_fifo: head changed while stalled");
`endif

endmodule

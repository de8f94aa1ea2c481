module mth_pair_store
  import mth_pkg::*;
#(
    parameter int ROWS = 16,
    parameter int ROW_SLOTS = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_write,
    input  logic                         i_read,
    input  logic [     $clog2(ROWS)-1:0] i_addr,
    input  logic                         i_gather,
    input  logic [$clog2(ROW_SLOTS)-1:0] i_slot,
    input  logic [            BFP_W-1:0] i_sample,
    output logic [            BFP_W-1:0] o_stored
);

  localparam int SLOT_W = $clog2(ROW_SLOTS);
  localparam int ROW_W = ROW_SLOTS * BFP_W;
  localparam int ROW_ADDR_W = $clog2(ROWS);

  // the RAM controls leave a register
  logic                  store_enable_r;
  logic                  store_write_r;
  logic [ROW_ADDR_W-1:0] store_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_enable_r <= 1'b0;
      store_write_r  <= 1'b0;
    end else begin
      store_enable_r <= i_write || i_read;
      store_write_r  <= i_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write || i_read) begin
      store_addr_r <= i_addr;
    end
  end

  // an A shot gathers a row in flops and writes it with its last slot
  logic [ROW_SLOTS-2:0][BFP_W-1:0] gather_r;
  logic [ROW_SLOTS-1:0][BFP_W-1:0] row_write;

  always_comb begin
    for (int slot = 0; slot < ROW_SLOTS - 1; slot++) begin
      row_write[slot] = (i_slot == SLOT_W'(slot)) ? i_sample : gather_r[slot];
    end
    row_write[ROW_SLOTS-1] = i_sample;
  end

  always_ff @(posedge i_clk) begin
    if (i_gather) begin
      gather_r <= row_write[ROW_SLOTS-2:0];
    end
  end

  logic [ROW_W-1:0] store_rdata;

  mth_ram_sp #(
      .WORDS(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .i_clk(i_clk),
      .i_en(store_enable_r),
      .i_we(store_write_r),
      .i_addr(store_addr_r),
      .i_wdata(row_write),
      .o_rdata(store_rdata)
  );

  // pad to a power of two, so the slot select has no undefined entry
  logic [  ROW_SLOTS-1:0][BFP_W-1:0] row_read;
  logic [(1<<SLOT_W)-1:0][BFP_W-1:0] row_padded;

  assign row_read = store_rdata;

  always_comb begin
    row_padded = '0;
    row_padded[ROW_SLOTS-1:0] = row_read;
  end

  assign o_stored = row_padded[i_slot];

`ifndef SYNTHESIS
  logic conflict_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conflict_r <= 1'b0;
    end else begin
      conflict_r <= i_write && i_read;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !conflict_r)
  else $error("mth_pair_store: read and write in one clock");
`endif

endmodule

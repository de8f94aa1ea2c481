module mth_regs_host
  import mth_pkg::*;
  import mth_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // control slave
    input  logic                    i_csr_awvalid,
    output logic                    o_csr_awready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [             2:0] i_csr_awprot,
    input  logic                    i_csr_wvalid,
    output logic                    o_csr_wready,
    input  logic [  CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                    o_csr_bvalid,
    input  logic                    i_csr_bready,
    output logic [             1:0] o_csr_bresp,
    input  logic                    i_csr_arvalid,
    output logic                    o_csr_arready,
    input  logic [  CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [             2:0] i_csr_arprot,
    output logic                    o_csr_rvalid,
    input  logic                    i_csr_rready,
    output logic [  CSR_DATA_W-1:0] o_csr_rdata,
    output logic [             1:0] o_csr_rresp,

    // decoded access
    input  logic                   i_write_stall,
    input  logic                   i_write_error,
    input  logic                   i_read_stall,
    input  logic                   i_read_ram,
    input  logic [ CSR_DATA_W-1:0] i_read_word,
    input  logic [ CSR_DATA_W-1:0] i_ram_word,
    output logic                   o_write_go,
    output logic                   o_read_go,
    output logic                   o_write_waiting,
    output logic                   o_read_waiting,
    output logic                   o_table_busy,
    output logic [WORD_ADDR_W-1:0] o_waddr,
    output logic [ CSR_DATA_W-1:0] o_wdata,
    output logic [WORD_ADDR_W-1:0] o_raddr
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   alive_r;
  logic                   aw_held_r;
  logic [WORD_ADDR_W-1:0] aw_addr_r;
  logic                   w_held_r;
  logic [ CSR_DATA_W-1:0] w_data_r;
  logic                   bvalid_r;
  logic [            1:0] bresp_r;
  logic                   ar_held_r;
  logic [WORD_ADDR_W-1:0] ar_addr_r;
  logic                   rvalid_r;
  logic [ CSR_DATA_W-1:0] rdata_r;
  logic                   table_read_s1_r;
  logic                   table_read_s2_r;
  logic                   table_busy;
  logic                   write_go;
  logic                   read_go;
  logic                   raddr_ram;

  // a write waits for the end of a table read, so that the read returns the
  // table as it was handled
  assign raddr_ram = i_read_ram;
  assign table_busy = table_read_s1_r || table_read_s2_r;
  assign write_go = aw_held_r && w_held_r && !bvalid_r && !i_write_stall && !table_busy;
  assign read_go = ar_held_r && !rvalid_r && !write_go && !table_busy && !i_read_stall;

  assign o_csr_awready = alive_r && i_rst_n && !aw_held_r;
  assign o_csr_wready = alive_r && i_rst_n && !w_held_r;
  assign o_csr_arready = alive_r && i_rst_n && !ar_held_r;
  assign o_csr_bvalid = bvalid_r && i_rst_n;
  assign o_csr_bresp = bresp_r;
  assign o_csr_rvalid = rvalid_r && i_rst_n;
  assign o_csr_rdata = rdata_r;
  assign o_csr_rresp = RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
      aw_held_r <= 1'b0;
      w_held_r <= 1'b0;
      bvalid_r <= 1'b0;
      ar_held_r <= 1'b0;
      rvalid_r <= 1'b0;
      table_read_s1_r <= 1'b0;
      table_read_s2_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
      if (o_csr_awready && i_csr_awvalid) begin
        aw_held_r <= 1'b1;
      end else if (write_go) begin
        aw_held_r <= 1'b0;
      end
      if (o_csr_wready && i_csr_wvalid) begin
        w_held_r <= 1'b1;
      end else if (write_go) begin
        w_held_r <= 1'b0;
      end
      if (write_go) begin
        bvalid_r <= 1'b1;
      end else if (i_csr_bready) begin
        bvalid_r <= 1'b0;
      end
      if (o_csr_arready && i_csr_arvalid) begin
        ar_held_r <= 1'b1;
      end else if (read_go) begin
        ar_held_r <= 1'b0;
      end
      table_read_s1_r <= read_go && raddr_ram;
      table_read_s2_r <= table_read_s1_r;
      if ((read_go && !raddr_ram) || table_read_s2_r) begin
        rvalid_r <= 1'b1;
      end else if (i_csr_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_csr_awready && i_csr_awvalid) begin
      aw_addr_r <= i_csr_awaddr[CSR_ADDR_W-1:2];
    end
    if (o_csr_wready && i_csr_wvalid) begin
      w_data_r <= i_csr_wdata;
    end
    if (o_csr_arready && i_csr_arvalid) begin
      ar_addr_r <= i_csr_araddr[CSR_ADDR_W-1:2];
    end
    if (write_go) begin
      bresp_r <= i_write_error ? RESP_SLVERR : RESP_OKAY;
    end
    if (table_read_s2_r) begin
      rdata_r <= i_ram_word;
    end else if (read_go) begin
      rdata_r <= i_read_word;
    end
  end

  assign o_write_go = write_go;
  assign o_read_go = read_go;
  assign o_write_waiting = aw_held_r && w_held_r && !bvalid_r;
  assign o_read_waiting = ar_held_r && !rvalid_r;
  assign o_table_busy = table_busy;
  assign o_waddr = aw_addr_r;
  assign o_wdata = w_data_r;
  assign o_raddr = ar_addr_r;

  // protection and write strobes are not used by this slave
  logic unused_inputs;
  assign unused_inputs = ^{i_csr_awprot, i_csr_arprot, i_csr_wstrb, i_csr_awaddr[1:0], i_csr_araddr[1:0]};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ))
  else $error("mth_regs_host: write response dropped or changed before bready");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csr_rvalid && !i_csr_rready |=> o_csr_rvalid && $stable(
      o_csr_rdata
  ))
  else $error("mth_regs_host: read data dropped or changed before rready");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_go && read_go))
  else $error("mth_regs_host: read and write executed in one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_read_s2_r |-> !read_go && !write_go)
  else $error("mth_regs_host: access executed during a table read");

  // cover points, registered first since the simulator samples input terms late
  logic cover_read_waits_for_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_read_waits_for_write_r <= 1'b0;
    end else begin
      cover_read_waits_for_write_r <= write_go && ar_held_r && !rvalid_r;
    end
  end

  cover_read_waits_for_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_read_waits_for_write_r);
`endif

endmodule

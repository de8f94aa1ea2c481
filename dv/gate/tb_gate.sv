`timescale 1ns / 1ps

module tb_gate
  import mth_pkg::*;
#(
    parameter bit EXPECTED_VARIANT = 1'b0,
    parameter int EXPECTED_BINS = 2048,
    parameter int EXPECTED_CODE_LOG2 = 6
);

  localparam int RESET_CLOCKS = 16;
  localparam int IDLE_CLOCKS = 64;
  localparam int WATCHDOG_CLOCKS = 100;
  localparam logic [CSR_ADDR_W-1:0] ADDR_ID = 'h0000;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CAPS = 'h0004;
  localparam logic [CSR_ADDR_W-1:0] ADDR_VERSION = 'h0030;
  localparam logic [CSR_ADDR_W-1:0] ADDR_STAGING_LASER_AVERAGE = 'h0180;
  localparam logic [CSR_ADDR_W-1:0] ADDR_ACTIVE_LASER_AVERAGE = 'h0280;
  localparam logic [CSR_DATA_W-1:0] ID_VALUE = 32'h4D54_4844;
  localparam logic [CSR_DATA_W-1:0] VERSION_VALUE = 32'h0000_0105;
  localparam logic [CSR_DATA_W-1:0] LASER_AVERAGE_VALUE = 32'd6;
  localparam logic [CSR_DATA_W-1:0] CAPS_VALUE = {
    16'(EXPECTED_BINS), 8'h00, 4'(EXPECTED_CODE_LOG2), 3'b000, EXPECTED_VARIANT
  };

  logic                                clk;
  logic                                rst_n;
  logic [LANE_COUNT-1:0][SAMPLE_W-1:0] lane;
  logic                                ref_tick;
  logic                                pps;
  logic                                code_bit;
  logic                                ao_gate;
  logic                                csr_awvalid;
  logic                                csr_awready;
  logic [CSR_ADDR_W-1:0]               csr_awaddr;
  logic                                csr_wvalid;
  logic                                csr_wready;
  logic [CSR_DATA_W-1:0]               csr_wdata;
  logic                                csr_bvalid;
  logic                                csr_bready;
  logic [           1:0]               csr_bresp;
  logic                                csr_arvalid;
  logic                                csr_arready;
  logic [CSR_ADDR_W-1:0]               csr_araddr;
  logic                                csr_rvalid;
  logic                                csr_rready;
  logic [CSR_DATA_W-1:0]               csr_rdata;
  logic [           1:0]               csr_rresp;
  logic                                mem_awvalid;
  logic                                mem_awready;
  logic [  MEM_ID_W-1:0]               mem_awid;
  logic [MEM_ADDR_W-1:0]               mem_awaddr;
  logic [           7:0]               mem_awlen;
  logic [           2:0]               mem_awsize;
  logic [           1:0]               mem_awburst;
  logic                                mem_awlock;
  logic [           3:0]               mem_awcache;
  logic [           2:0]               mem_awprot;
  logic [           3:0]               mem_awqos;
  logic                                mem_wvalid;
  logic                                mem_wready;
  logic [MEM_DATA_W-1:0]               mem_wdata;
  logic [MEM_STRB_W-1:0]               mem_wstrb;
  logic                                mem_wlast;
  logic                                mem_bvalid;
  logic                                mem_bready;
  logic                                irq;

  int                                  errors = 0;

  mth_top dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_lane(lane),
      .i_ref_tick(ref_tick),
      .i_pps(pps),
      .o_code_bit(code_bit),
      .o_ao_gate(ao_gate),
      .i_csr_awvalid(csr_awvalid),
      .o_csr_awready(csr_awready),
      .i_csr_awaddr(csr_awaddr),
      .i_csr_awprot(3'b000),
      .i_csr_wvalid(csr_wvalid),
      .o_csr_wready(csr_wready),
      .i_csr_wdata(csr_wdata),
      .i_csr_wstrb(4'hF),
      .o_csr_bvalid(csr_bvalid),
      .i_csr_bready(csr_bready),
      .o_csr_bresp(csr_bresp),
      .i_csr_arvalid(csr_arvalid),
      .o_csr_arready(csr_arready),
      .i_csr_araddr(csr_araddr),
      .i_csr_arprot(3'b000),
      .o_csr_rvalid(csr_rvalid),
      .i_csr_rready(csr_rready),
      .o_csr_rdata(csr_rdata),
      .o_csr_rresp(csr_rresp),
      .o_mem_awvalid(mem_awvalid),
      .i_mem_awready(mem_awready),
      .o_mem_awid(mem_awid),
      .o_mem_awaddr(mem_awaddr),
      .o_mem_awlen(mem_awlen),
      .o_mem_awsize(mem_awsize),
      .o_mem_awburst(mem_awburst),
      .o_mem_awlock(mem_awlock),
      .o_mem_awcache(mem_awcache),
      .o_mem_awprot(mem_awprot),
      .o_mem_awqos(mem_awqos),
      .o_mem_wvalid(mem_wvalid),
      .i_mem_wready(mem_wready),
      .o_mem_wdata(mem_wdata),
      .o_mem_wstrb(mem_wstrb),
      .o_mem_wlast(mem_wlast),
      .i_mem_bvalid(mem_bvalid),
      .o_mem_bready(mem_bready),
      .i_mem_bid('0),
      .i_mem_bresp(2'b00),
      .o_irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // control outputs, sampled just before each rising edge
  function automatic logic [10:0] controls();
    return {
      code_bit,
      ao_gate,
      irq,
      csr_awready,
      csr_wready,
      csr_bvalid,
      csr_arready,
      csr_rvalid,
      mem_awvalid,
      mem_wvalid,
      mem_bready
    };
  endfunction

  function automatic logic [4:0] handshakes();
    return {csr_awready, csr_wready, csr_bvalid, csr_arready, csr_rvalid};
  endfunction

  task automatic check_known(string phase, int clock);
    if ($isunknown(controls())) begin
      $error(
          "%s clock %0d: unknown control output, code_bit %b ao_gate %b irq %b csr %b mem %b%b%b",
          phase, clock, code_bit, ao_gate, irq, handshakes(), mem_awvalid, mem_wvalid, mem_bready);
      errors++;
    end
  endtask

  task automatic csr_read(input logic [CSR_ADDR_W-1:0] address, output logic [CSR_DATA_W-1:0] data,
                          output logic [1:0] response);
    int waited = 0;
    csr_araddr  <= address;
    csr_arvalid <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (csr_arready !== 1'b1 && waited < WATCHDOG_CLOCKS);
    csr_arvalid <= 1'b0;
    csr_rready  <= 1'b1;
    while (csr_rvalid !== 1'b1 && waited < WATCHDOG_CLOCKS) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= WATCHDOG_CLOCKS)
      $fatal(1, "read of 0x%04h: watchdog after %0d clocks", address, waited);
    data     = csr_rdata;
    response = csr_rresp;
    @(posedge clk);
    csr_rready <= 1'b0;
  endtask

  task automatic expect_register(string name, logic [CSR_ADDR_W-1:0] address,
                                 logic [CSR_DATA_W-1:0] expected);
    logic [CSR_DATA_W-1:0] data;
    logic [1:0] response;
    csr_read(address, data, response);
    $display("%s: read 0x%08h resp %b, expected 0x%08h", name, data, response, expected);
    if (data !== expected || response !== 2'b00) begin
      $error("%s: read 0x%08h resp %b, expected 0x%08h OKAY", name, data, response, expected);
      errors++;
    end
  endtask

  initial begin
    rst_n = 1'b1;
    lane = '0;
    ref_tick = 1'b0;
    pps = 1'b0;
    csr_awvalid = 1'b0;
    csr_awaddr = '0;
    csr_wvalid = 1'b0;
    csr_wdata = '0;
    csr_bready = 1'b0;
    csr_arvalid = 1'b0;
    csr_araddr = '0;
    csr_rready = 1'b0;
    mem_awready = 1'b0;
    mem_wready = 1'b0;
    mem_bvalid = 1'b0;

    // registers power up unknown; the reset gates the outputs, so look before it
    #0.5;
    $display("before reset: controls %b", controls());
    if (!$isunknown(controls())) begin
      $error("start: every control output known before reset, the run did not start from X");
      errors++;
    end
    rst_n = 1'b0;

    // in reset
    repeat (RESET_CLOCKS) @(posedge clk);
    #0.5;
    check_known("reset", RESET_CLOCKS);
    if (handshakes() !== '0 || mem_awvalid !== 1'b0 || mem_wvalid !== 1'b0 || mem_bready !== 1'b0) begin
      $error("reset: ready or valid high while i_rst_n is low, csr %b mem %b%b%b", handshakes(),
             mem_awvalid, mem_wvalid, mem_bready);
      errors++;
    end
    $display("after %0d reset clocks: code_bit %b ao_gate %b irq %b csr %b mem %b%b%b",
             RESET_CLOCKS, code_bit, ao_gate, irq, handshakes(), mem_awvalid, mem_wvalid,
             mem_bready);

    // idle after reset
    @(negedge clk);
    rst_n = 1'b1;
    for (int clock = 0; clock < IDLE_CLOCKS; clock++) begin
      @(negedge clk);
      check_known("idle", clock);
    end
    $display("%0d idle clocks after reset with every control output known: %s", IDLE_CLOCKS,
             errors == 0 ? "yes" : "no");

    // register file through the CSR port
    expect_register("ID", ADDR_ID, ID_VALUE);
    expect_register("CAPS", ADDR_CAPS, CAPS_VALUE);
    expect_register("VERSION", ADDR_VERSION, VERSION_VALUE);
    expect_register("staging LASER_AVERAGE", ADDR_STAGING_LASER_AVERAGE, LASER_AVERAGE_VALUE);
    expect_register("active LASER_AVERAGE", ADDR_ACTIVE_LASER_AVERAGE, LASER_AVERAGE_VALUE);

    if (errors != 0) $fatal(1, "gate-level reset test: %0d errors", errors);
    $display("gate-level reset test: pass");
    $finish;
  end

endmodule

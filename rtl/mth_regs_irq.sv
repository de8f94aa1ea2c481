module mth_regs_irq
  import mth_pkg::*;
  import mth_regs_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [   EV_COUNT-1:0] i_events,
    input  logic                   i_write_go,
    input  logic [WORD_ADDR_W-1:0] i_waddr,
    input  logic [   EV_COUNT-1:0] i_wdata,
    input  logic                   i_read_go,
    input  logic [WORD_ADDR_W-1:0] i_raddr,
    output logic [   EV_COUNT-1:0] o_irq_status,
    output logic [   EV_COUNT-1:0] o_irq_enable,
    output logic [   EV_COUNT-1:0] o_count_select,
    output logic [ CSR_DATA_W-1:0] o_count_word,
    output logic                   o_irq
);

  logic [  EV_COUNT-1:0] irq_status_r;
  logic [  EV_COUNT-1:0] irq_enable_r;
  logic                  irq_r;
  logic [CSR_DATA_W-1:0] count_r        [EV_COUNT];
  logic [  EV_COUNT-1:0] count_select;
  logic [  EV_COUNT-1:0] irq_status_nxt;
  logic [  EV_COUNT-1:0] irq_enable_nxt;

  // host writes
  always_comb begin
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    if (i_write_go && (i_waddr == ADDR_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_nxt & ~i_wdata;
    end
    if (i_write_go && (i_waddr == ADDR_IRQ_ENABLE)) begin
      irq_enable_nxt = i_wdata;
    end
    irq_status_nxt = irq_status_nxt | i_events;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  // event counters
  always_ff @(posedge i_clk) begin
    for (int event_index = 0; event_index < EV_COUNT; event_index++) begin
      if (!i_rst_n) begin
        count_r[event_index] <= '0;
      end else if (i_events[event_index]) begin
        count_r[event_index] <= count_r[event_index] + 1'b1;
      end
    end
  end

  // counter reads
  always_comb begin
    for (int event_index = 0; event_index < EV_COUNT; event_index++) begin
      count_select[event_index] = i_raddr == ADDR_COUNT + WORD_ADDR_W'(event_index);
    end
  end

  always_comb begin
    o_count_word = '0;
    for (int event_index = 0; event_index < EV_COUNT; event_index++) begin
      if (count_select[event_index]) begin
        o_count_word = count_r[event_index];
      end
    end
  end

  assign o_irq_status = irq_status_r;
  assign o_irq_enable = irq_enable_r;
  assign o_count_select = count_select;
  assign o_irq = irq_r && i_rst_n;

`ifndef SYNTHESIS
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_r == |(irq_status_r & irq_enable_r))
  else $error("mth_regs_irq: interrupt line differs from the enabled status");

  a_count_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(count_select))
  else $error("mth_regs_irq: more than one counter selected");

  // cover points, registered first since the simulator samples input terms late
  logic cover_irq_clear_meets_event_r;
  logic cover_count_read_meets_increment_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_irq_clear_meets_event_r <= 1'b0;
      cover_count_read_meets_increment_r <= 1'b0;
    end else begin
      cover_irq_clear_meets_event_r <= i_write_go && (i_waddr == ADDR_IRQ_STATUS) && |(i_wdata & i_events);
      cover_count_read_meets_increment_r <= i_read_go && ((count_select & i_events) != '0);
    end
  end

  cover_irq_clear_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_irq_clear_meets_event_r);
  cover_count_read_meets_increment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_count_read_meets_increment_r);
`endif

endmodule

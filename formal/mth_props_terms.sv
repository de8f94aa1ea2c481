module mth_props_terms #(
    parameter string NAME = "mth_props_terms",
    parameter int ENV_COUNT = 1,
    parameter int CHECK_COUNT = 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [  ENV_COUNT-1:0] i_env,
    input  logic [CHECK_COUNT-1:0] i_check,
    output logic [CHECK_COUNT-1:0] o_check
);

  // the simulator samples input terms late, so every term is registered first
  logic [  ENV_COUNT-1:0] env_r;
  logic [CHECK_COUNT-1:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      env_r   <= '1;
      check_r <= '1;
    end else begin
      env_r   <= i_env;
      check_r <= i_check;
    end
  end

  assign o_check = check_r;

  for (genvar term = 0; term < ENV_COUNT; term++) begin : g_env
    assume property (@(posedge i_clk) disable iff (!i_rst_n) env_r[term])
    else $error("%s: environment rule %0d broken", NAME, term);
  end

endmodule

// Proof top of the router properties. The environment's rules are assumed and
// each property is asserted on its own, so a failure names it.
module cz_rtr_prop_top #(
    parameter bit CHECK_SAFETY = 1'b1,
    parameter bit CHECK_GRANT  = 1'b1
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic [664:0]   i_links,
    input logic [ 14:0]   i_credits,
    input logic [  3:0]   i_nbr_pf,
    input logic [127:0]   i_usable
);

  logic        env_ok;
  logic [10:0] ok;
  // The proof needs one known register to mark its first cycle.
  logic        first_r = 1'b1;

  cz_rtr_prop_fv u_fv (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_links  (i_links),
      .i_credits(i_credits),
      .i_nbr_pf (i_nbr_pf),
      .i_usable (i_usable),
      .o_env_ok (env_ok),
      .o_ok     (ok)
  );

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (env_ok);
  end

  if (CHECK_SAFETY) begin : g_safety
  a_credit : assert property (@(posedge i_clk) !i_rst_n || ok[0]);
  a_fill : assert property (@(posedge i_clk) !i_rst_n || ok[1]);
  a_productive : assert property (@(posedge i_clk) !i_rst_n || ok[2]);
  a_ybit : assert property (@(posedge i_clk) !i_rst_n || ok[3]);
  a_packet : assert property (@(posedge i_clk) !i_rst_n || ok[4]);
  a_once_a : assert property (@(posedge i_clk) !i_rst_n || ok[5]);
  a_once_b : assert property (@(posedge i_clk) !i_rst_n || ok[6]);
  a_held : assert property (@(posedge i_clk) !i_rst_n || ok[7]);
  a_follow : assert property (@(posedge i_clk) !i_rst_n || ok[8]);
  a_order : assert property (@(posedge i_clk) !i_rst_n || ok[9]);
  end

  if (CHECK_GRANT) begin : g_grant
    a_grant : assert property (@(posedge i_clk) !i_rst_n || ok[10]);
  end

endmodule

// Proof top of the router properties. The environment's rules are assumed and
// each property is asserted on its own, so a failure names it.
module cz_rtr_prop_top (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic [664:0]   i_links,
    input logic [ 14:0]   i_credits,
    input logic [  3:0]   i_nbr_pf,
    input logic [127:0]   i_usable
);

  logic        env_ok;
  logic [10:0] ok;
  logic [ 9:0] inv_ok;
  logic        grant_inv_ok;
  // The proof needs one known register to mark its first cycle. Properties
  // are checked in reset cycles too, so that a reset inside an induction
  // window does not leave a step without its hypothesis.
  logic        first_r = 1'b1;

  cz_rtr_prop_fv u_fv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_links       (i_links),
      .i_credits     (i_credits),
      .i_nbr_pf      (i_nbr_pf),
      .i_usable      (i_usable),
      .o_env_ok      (env_ok),
      .o_ok          (ok),
      .o_inv_ok      (inv_ok),
      .o_grant_inv_ok(grant_inv_ok)
  );

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (env_ok);
  end

  // Immediate assertions, so that each step of an induction checks its own
  // state rather than the one before it
  always_comb begin
    if (!first_r) begin
      a_credit : assert (ok[0]);
      a_fill : assert (ok[1]);
      a_productive : assert (ok[2]);
      a_ybit : assert (ok[3]);
      a_packet : assert (ok[4]);
      a_once_a : assert (ok[5]);
      a_once_b : assert (ok[6]);
      a_held : assert (ok[7]);
      a_follow : assert (ok[8]);
      a_order : assert (ok[9]);
      a_grant : assert (ok[10]);
      a_invariant : assert (&inv_ok);
      a_grant_invariant : assert (grant_inv_ok);
    end
  end

endmodule

// Proof top of the link properties. The environment's rules are assumed and
// each property is asserted on its own, so a failure names it.
module cz_sock_link_prop_top #(
    parameter bit LONG_COVERS = 1'b0,
    parameter bit CREDITS = 1'b1,
    parameter bit FLITS = 1'b1,
    parameter bit INVARIANTS = 1'b0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [      1:0] i_enable,
    input logic [      1:0] i_train_ok,
    input logic [      1:0] i_agent_closed,
    input logic [      1:0] i_home_closed,
    input logic [      1:0] i_stall,
    input logic [      7:0] i_src_valid,
    input logic [8*130-1:0] i_src_flit,
    input logic [      1:0] i_rsph_ready,
    input logic [      1:0] i_rspa_ready,
    input logic [      1:0] i_req_ret,
    input logic [      1:0] i_snp_ret,
    input logic [      1:0] i_line_ret
);

  logic       env_ok;
  logic [8:0] ok;
  logic [1:0] covered;
  logic       inv_ok;
  logic       mark_inv_ok;
  // The proof needs one known register to mark its first cycle
  logic       first_r = 1'b1;

  cz_sock_link_prop_fv u_fv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_train_ok    (i_train_ok),
      .i_agent_closed(i_agent_closed),
      .i_home_closed (i_home_closed),
      .i_stall       (i_stall),
      .i_src_valid   (i_src_valid),
      .i_src_flit    (i_src_flit),
      .i_rsph_ready  (i_rsph_ready),
      .i_rspa_ready  (i_rspa_ready),
      .i_req_ret     (i_req_ret),
      .i_snp_ret     (i_snp_ret),
      .i_line_ret    (i_line_ret),
      .o_env_ok      (env_ok),
      .o_ok          (ok),
      .o_cover       (covered),
      .o_inv_ok      (inv_ok),
      .o_mark_inv_ok (mark_inv_ok)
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
      if (CREDITS) begin
        a_credit : assert (ok[0]);
        a_arrive : assert (ok[1]);
        a_owed : assert (ok[2]);
        a_line : assert (ok[3]);
        a_phy : assert (ok[7]);
        a_rules : assert (ok[8]);
      end
      if (INVARIANTS) a_invariant : assert (inv_ok);
      if (INVARIANTS && FLITS) a_mark_invariant : assert (mark_inv_ok);
      if (FLITS) begin
        a_once : assert (ok[4]);
        a_order : assert (ok[5]);
        a_kept : assert (ok[6]);
      end
      c_through : cover (covered[0]);
      if (LONG_COVERS) c_cycled : cover (covered[1]);
    end
  end

endmodule

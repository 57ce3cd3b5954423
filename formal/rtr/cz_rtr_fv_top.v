// Formal top: assumptions and assertions on the environment's ports.
module cz_rtr_fv_top (
    input         i_clk,
    input         i_rst_n,
    input [664:0] i_links,
    input [ 14:0] i_credits,
    input [  3:0] i_nbr_pf
);

  wire env_ok;
  wire credit_ok;
  wire fill_ok;

  cz_rtr_fv u_fv (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_links    (i_links),
      .i_credits  (i_credits),
      .i_nbr_pf   (i_nbr_pf),
      .o_env_ok   (env_ok),
      .o_credit_ok(credit_ok),
      .o_fill_ok  (fill_ok)
  );

  initial assume (!i_rst_n);

  always @* begin
    assume (env_ok);
    if (i_rst_n) begin
      assert (credit_ok);
      assert (fill_ok);
    end
  end

endmodule

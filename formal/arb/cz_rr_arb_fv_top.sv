// Proof top: every arbiter size agrees with its reference from reset on
module cz_rr_arb_fv_top (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [55:0] i_req,
    input logic        i_advance
);

  logic [5:0] grant_ok;
  logic [5:0] idx_ok;
  logic [5:0] valid_ok;
  logic [5:0] wrap;

  // The proof needs one known register to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic       first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  cz_rr_arb_pair_fv u_pair (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (i_req),
      .i_advance (i_advance),
      .o_grant_ok(grant_ok),
      .o_idx_ok  (idx_ok),
      .o_valid_ok(valid_ok),
      .o_wrap    (wrap)
  );

  // Size 1 has no wrap-around, so its cover is left out
  always_comb begin
    if (!first_r) begin
      for (int s = 0; s < 6; s++) begin
        assert (grant_ok[s]);
        assert (idx_ok[s]);
        assert (valid_ok[s]);
        if (s > 0) begin
          cover (wrap[s]);
        end
      end
    end
  end

endmodule

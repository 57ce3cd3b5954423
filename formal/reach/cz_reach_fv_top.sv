// Proof top: the fault map is symbolic and held, everything else is free
module cz_reach_fv_top #(
    parameter int unsigned K = 3
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_wave_start,
    input logic [cz_pkg::MAX_NODES-1:0] i_live,
    input logic [cz_pkg::MAX_NODES-1:0] i_junk      [K*K][4]
);

  // The map registers have no reset and load only themselves, so the solver
  // picks their value once and keeps it.
  logic [K*K-1:0] alive_r;
  logic [K*K-1:0] fault_h_r;
  logic [K*K-1:0] fault_v_r;
  // The proof needs one known register to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic           first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    alive_r   <= alive_r;
    fault_h_r <= fault_h_r;
    fault_v_r <= fault_v_r;
    first_r   <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  cz_reach_fv #(
      .K(K)
  ) u_fv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wave_start(i_wave_start),
      .i_alive     (alive_r),
      .i_fault_h   (fault_h_r),
      .i_fault_v   (fault_v_r),
      .i_live      (i_live),
      .i_junk      (i_junk)
  );

endmodule

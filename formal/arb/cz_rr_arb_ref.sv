// Round-robin arbiter reference: a plain scan from the pointer
module cz_rr_arb_ref #(
    parameter int unsigned N = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [                    N-1:0] i_req,
    input  logic                             i_advance,
    output logic [                    N-1:0] o_grant,
    output logic [$clog2(N > 1 ? N : 2)-1:0] o_grant_idx,
    output logic                             o_valid,
    output logic [$clog2(N > 1 ? N : 2)-1:0] o_pointer
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

  logic [IDX_W-1:0] pointer_r;
  logic             above;

  // Lowest request, then the lowest at or after the pointer if any
  always_comb begin
    o_valid     = 1'b0;
    o_grant_idx = '0;
    above       = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (i_req[i] && !o_valid) begin
        o_valid     = 1'b1;
        o_grant_idx = IDX_W'(i);
      end
    end
    for (int i = 0; i < N; i++) begin
      if (i_req[i] && i >= int'(pointer_r) && !above) begin
        above       = 1'b1;
        o_grant_idx = IDX_W'(i);
      end
    end
    o_grant = o_valid ? N'(1) << o_grant_idx : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (i_advance && o_valid) begin
      pointer_r <= o_grant_idx == IDX_W'(N - 1) ? '0 : o_grant_idx + 1'b1;
    end
  end

  assign o_pointer = pointer_r;

endmodule

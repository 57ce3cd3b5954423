// Round-robin arbiter. The grant is combinational from the requests, and the
// pointer moves past the winner only when i_advance is set in the same cycle.
module cz_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [                    N-1:0] i_req,
    input  logic                             i_advance,
    output logic [                    N-1:0] o_grant,
    output logic [$clog2(N > 1 ? N : 2)-1:0] o_grant_idx,
    output logic                             o_valid
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

  logic [IDX_W-1:0] ptr_r;
  logic [IDX_W-1:0] ptr_nxt;

  // Pick the first request at or after the pointer
  always_comb begin
    o_grant = '0;
    o_grant_idx = '0;
    o_valid = 1'b0;
    for (int unsigned off = 0; off < N; off++) begin
      logic [IDX_W:0] idx;
      idx = {1'b0, ptr_r} + (IDX_W + 1)'(off);
      if (idx >= (IDX_W + 1)'(N)) begin
        idx = idx - (IDX_W + 1)'(N);
      end
      if (!o_valid && i_req[idx[IDX_W-1:0]]) begin
        o_valid = 1'b1;
        o_grant[idx[IDX_W-1:0]] = 1'b1;
        o_grant_idx = idx[IDX_W-1:0];
      end
    end
  end

  always_comb begin
    ptr_nxt = ptr_r;
    if (i_advance && o_valid) begin
      ptr_nxt = (o_grant_idx == IDX_W'(N - 1)) ? '0 : o_grant_idx + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else begin
      ptr_r <= ptr_nxt;
    end
  end

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ptr_r) < N);

endmodule

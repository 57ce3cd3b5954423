// Round-robin arbiter. The grant is combinational from the requests, and the
// pointer moves past the winner only when i_advance is set in the same cycle.
// The first request at or after the pointer is found with prefix ORs, so the
// pick is of logarithmic depth in N: a scan that wraps around from the
// pointer was the slowest path of the tracker file's wake choice.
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
  logic [N-1:0] upper;
  logic [N-1:0] upper_req;

  // Requests at or after the pointer first, then the rest from the bottom
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper[i] = IDX_W'(i) >= ptr_r;
    end
  end

  assign upper_req = i_req & upper;
  assign o_grant = N'(upper_req != '0 ? cz_pkg::cz_lowest(
      cz_pkg::WIDE_MASK_W'(upper_req)
  ) : cz_pkg::cz_lowest(
      cz_pkg::WIDE_MASK_W'(i_req)
  ));
  assign o_valid = i_req != '0;

  assign o_grant_idx = IDX_W'(cz_pkg::cz_index(cz_pkg::WIDE_MASK_W'(o_grant)));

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

  if (N > cz_pkg::WIDE_MASK_W) begin : g_too_wide
    $error("cz_rr_arb: N must be at most %0d", cz_pkg::WIDE_MASK_W);
  end

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_valid_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0));
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ptr_r) < N);

endmodule

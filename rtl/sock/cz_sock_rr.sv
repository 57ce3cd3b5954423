// Round-robin pick over many requesters. It grants the first request at or
// after the pointer and moves the pointer past the grant on i_advance, as
// cz_rr_arb does, but it keeps the pointer as a mask of the requesters at or
// after it and finds the first request with prefix ORs, so the pick is of
// logarithmic depth in N.
module cz_sock_rr #(
    parameter int unsigned N = 48
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic [        N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_grant_idx,
    output logic                 o_valid
);

  localparam int unsigned IDX_W = $clog2(N);

  logic [N-1:0] upper_r;
  logic [N-1:0] upper_req;
  logic [N-1:0] upper_first;
  logic [N-1:0] all_first;
  logic [N-1:0] upper_nxt;

  // Requests at or after the pointer first, then the rest from the bottom
  assign upper_req = i_req & upper_r;
  assign upper_first = N'(cz_pkg::cz_lowest(cz_pkg::WIDE_MASK_W'(upper_req)));
  assign all_first = N'(cz_pkg::cz_lowest(cz_pkg::WIDE_MASK_W'(i_req)));
  assign o_grant = upper_req != '0 ? upper_first : all_first;
  assign o_valid = i_req != '0;

  assign o_grant_idx = IDX_W'(cz_pkg::cz_index(cz_pkg::WIDE_MASK_W'(o_grant)));

  // Pointer past the grant, back to 0 after the last requester
  always_comb begin
    upper_nxt = o_grant << 1;
    for (int unsigned step = 1; step < N; step = step * 2) begin
      upper_nxt = upper_nxt | (upper_nxt << step);
    end
    if (upper_nxt == '0) begin
      upper_nxt = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_r <= '1;
    end else if (i_advance && o_valid) begin
      upper_r <= upper_nxt;
    end
  end

  if (N > cz_pkg::WIDE_MASK_W) begin : g_too_wide
    $error("cz_sock_rr: N must be at most %0d", cz_pkg::WIDE_MASK_W);
  end

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_valid_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0));
  // The mask is a pointer: every requester at or above its lowest bit
  a_upper_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upper_r != '0 && (upper_r | (upper_r - N'(1))) == '1);

endmodule

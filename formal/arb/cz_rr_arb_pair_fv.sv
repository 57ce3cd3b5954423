// cz_rr_arb against its reference at each size, read without assertions
module cz_rr_arb_pair_fv (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [55:0] i_req,
    input  logic        i_advance,
    output logic [ 5:0] o_grant_ok,
    output logic [ 5:0] o_idx_ok,
    output logic [ 5:0] o_valid_ok,
    output logic [ 5:0] o_wrap
);

  // 56 is the home tracker count, the widest arbiter in the fabric
  localparam int unsigned SIZE[6] = '{1, 2, 3, 5, 8, 56};

  for (genvar s = 0; s < 6; s++) begin : g_size
    localparam int unsigned N = SIZE[s];
    localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

    logic [N-1:0] dut_grant;
    logic [IDX_W-1:0] dut_idx;
    logic dut_valid;
    logic [N-1:0] ref_grant;
    logic [IDX_W-1:0] ref_idx;
    logic ref_valid;
    logic [IDX_W-1:0] ref_pointer;

    cz_rr_arb #(
        .N(N)
    ) u_dut (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (i_req[N-1:0]),
        .i_advance  (i_advance),
        .o_grant    (dut_grant),
        .o_grant_idx(dut_idx),
        .o_valid    (dut_valid)
    );

    cz_rr_arb_ref #(
        .N(N)
    ) u_ref (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (i_req[N-1:0]),
        .i_advance  (i_advance),
        .o_grant    (ref_grant),
        .o_grant_idx(ref_idx),
        .o_valid    (ref_valid),
        .o_pointer  (ref_pointer)
    );

    assign o_grant_ok[s] = dut_grant == ref_grant;
    assign o_idx_ok[s]   = dut_idx == ref_idx;
    assign o_valid_ok[s] = dut_valid == ref_valid;
    assign o_wrap[s]     = ref_valid && ref_idx < ref_pointer;
  end

endmodule

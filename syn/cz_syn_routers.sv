// One tile's request and response routers, for synthesis on their own.
module cz_syn_routers #(
    parameter int unsigned K = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Node strap, as at a tile
    input cz_pkg::cz_node_t i_node,

    // Link configuration and the usable-port table
    input logic [                  3:0]      i_link_good,
    input logic [                  3:0]      i_nbr_pf,
    input logic [cz_pkg::MAX_NODES-1:0][1:0] i_usable,

    // Request network
    input  cz_pkg::cz_link_t   i_req_in_link   [cz_pkg::NUM_PORTS],
    output cz_pkg::cz_credit_t o_req_in_credit [cz_pkg::NUM_PORTS],
    output cz_pkg::cz_link_t   o_req_out_link  [cz_pkg::NUM_PORTS],
    input  cz_pkg::cz_credit_t i_req_out_credit[cz_pkg::NUM_PORTS],

    // Response network
    input  cz_pkg::cz_link_t   i_rsp_in_link   [cz_pkg::NUM_PORTS],
    output cz_pkg::cz_credit_t o_rsp_in_credit [cz_pkg::NUM_PORTS],
    output cz_pkg::cz_link_t   o_rsp_out_link  [cz_pkg::NUM_PORTS],
    input  cz_pkg::cz_credit_t i_rsp_out_credit[cz_pkg::NUM_PORTS]
);

  cz_rtr #(
      .NUM_VC(cz_pkg::REQ_VCS),
      .K     (K)
  ) u_req_rtr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_link_good (i_link_good),
      .i_in_link   (i_req_in_link),
      .o_in_credit (o_req_in_credit),
      .o_out_link  (o_req_out_link),
      .i_out_credit(i_req_out_credit),
      .i_usable    (i_usable),
      .i_nbr_pf    (i_nbr_pf)
  );

  cz_rtr #(
      .NUM_VC(cz_pkg::RSP_VCS),
      .K     (K)
  ) u_rsp_rtr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_link_good (i_link_good),
      .i_in_link   (i_rsp_in_link),
      .o_in_credit (o_rsp_in_credit),
      .o_out_link  (o_rsp_out_link),
      .i_out_credit(i_rsp_out_credit),
      .i_usable    (i_usable),
      .i_nbr_pf    (i_nbr_pf)
  );

endmodule

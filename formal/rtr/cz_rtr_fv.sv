// Formal environment of the request router: upstream senders that respect
// credits and packet order, and downstream buffers that return one credit per
// flit they hold. The checked properties come out as ports for the top.
module cz_rtr_fv (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic [cz_pkg::NUM_PORTS-1:0][  $bits(cz_pkg::cz_link_t)-1:0] i_links,
    input  logic [cz_pkg::NUM_PORTS-1:0][$bits(cz_pkg::cz_credit_t)-1:0] i_credits,
    input  logic [                  3:0]                                 i_nbr_pf,
    output logic                                                         o_env_ok,
    output logic                                                         o_credit_ok,
    output logic                                                         o_fill_ok
);

  import cz_pkg::*;

  localparam int unsigned NUM_VC = REQ_VCS;
  localparam int unsigned K = 8;
  localparam cz_node_t NODE = '{y: 3'd3, x: 3'd3};

  typedef logic [1:0] count_t;

  cz_link_t   in_link     [NUM_PORTS];
  cz_credit_t in_credit   [NUM_PORTS];
  cz_link_t   out_link    [NUM_PORTS];
  cz_credit_t out_credit  [NUM_PORTS];
  count_t     up_credits_r[NUM_PORTS] [NUM_VC];
  logic       in_packet_r [NUM_PORTS] [NUM_VC];
  count_t     down_fill_r [NUM_PORTS] [NUM_VC];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unpack
    assign in_link[p] = cz_link_t'(i_links[p]);
    assign out_credit[p] = cz_credit_t'(i_credits[p]);
  end

  cz_rtr #(
      .NUM_VC(NUM_VC),
      .K     (K)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (NODE),
      .i_link_good ('1),
      .i_in_link   (in_link),
      .o_in_credit (in_credit),
      .o_out_link  (out_link),
      .i_out_credit(out_credit),
      .i_usable    ('1),
      .i_nbr_pf    (i_nbr_pf)
  );

  // Environment state
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_env
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      logic sent;
      logic credited;
      logic received;
      logic freed;

      assign sent = in_link[p].valid && in_link[p].vc == VC_W'(v);
      assign credited = in_credit[p].valid && in_credit[p].vc == VC_W'(v);
      assign received = out_link[p].valid && out_link[p].vc == VC_W'(v);
      assign freed = out_credit[p].valid && out_credit[p].vc == VC_W'(v);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          up_credits_r[p][v] <= count_t'(VC_DEPTH);
          in_packet_r[p][v]  <= 1'b0;
          down_fill_r[p][v]  <= '0;
        end else begin
          up_credits_r[p][v] <= up_credits_r[p][v] - count_t'(sent) + count_t'(credited);
          down_fill_r[p][v]  <= down_fill_r[p][v] + count_t'(received) - count_t'(freed);
          if (sent) begin
            in_packet_r[p][v] <= !in_link[p].flit.tail;
          end
        end
      end
    end
  end

  // Legal stimulus: a flit only with a credit and in packet order, a credit
  // only for a flit the downstream buffer holds
  always_comb begin
    o_env_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (in_link[p].valid) begin
        if (in_link[p].vc >= VC_W'(NUM_VC)) begin
          o_env_ok = 1'b0;
        end else if (up_credits_r[p][in_link[p].vc[0]] == '0
                     || in_link[p].flit.head == in_packet_r[p][in_link[p].vc[0]]) begin
          o_env_ok = 1'b0;
        end
      end
      if (out_credit[p].valid) begin
        if (out_credit[p].vc >= VC_W'(NUM_VC) || down_fill_r[p][out_credit[p].vc[0]] == '0) begin
          o_env_ok = 1'b0;
        end
      end
    end
  end

  // Properties, the same as a_credit_no_overflow and a_no_write_when_full
  logic [NUM_PORTS-1:0][NUM_VC-1:0] credit_bad;
  logic [NUM_PORTS-1:0][NUM_VC-1:0] fill_bad;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      assign credit_bad[p][v] = u_dut.g_output[p].u_output.credit_in[v]
          && u_dut.g_output[p].u_output.credits_r[v] == count_t'(VC_DEPTH)
          && !u_dut.g_output[p].u_output.spend[v];
      assign fill_bad[p][v] = u_dut.g_input[p].u_input.write[v]
          && u_dut.g_input[p].u_input.count_r[v] == count_t'(VC_DEPTH);
    end
  end

  assign o_credit_ok = credit_bad == '0;
  assign o_fill_ok   = fill_bad == '0;

endmodule

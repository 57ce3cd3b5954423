// Router checker, bound into every cz_rtr. It carries the properties of the
// router proof as concurrent assertions over the ports and the allocator
// grants.
module cz_rtr_sva #(
    parameter int unsigned NUM_VC = 2,
    parameter int unsigned GRANT_BOUND = NUM_VC * cz_pkg::NUM_PORTS,
    parameter int unsigned ENTRY_BOUND = NUM_VC * (cz_pkg::NUM_PORTS + 15)
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input cz_pkg::cz_node_t                         i_node,
    input logic               [cz_pkg::NUM_PORTS-1:0] port_good,
    input cz_pkg::cz_link_t                         i_in_link   [cz_pkg::NUM_PORTS],
    input cz_pkg::cz_credit_t                       o_in_credit [cz_pkg::NUM_PORTS],
    input cz_pkg::cz_link_t                         o_out_link  [cz_pkg::NUM_PORTS],
    input cz_pkg::cz_credit_t                       i_out_credit[cz_pkg::NUM_PORTS],
    input cz_rtr_pkg::cz_ivc_status_t               status      [cz_pkg::NUM_PORTS] [NUM_VC],
    input logic [cz_pkg::NUM_PORTS-1:0][NUM_VC-1:0] credit_ok,
    input logic [cz_pkg::NUM_PORTS-1:0][NUM_VC-1:0] free,
    input logic [cz_pkg::NUM_PORTS-1:0]             sa_in_grant,
    input logic [$clog2(NUM_VC)-1:0]                sa_in_vc    [cz_pkg::NUM_PORTS],
    input logic [cz_pkg::NUM_PORTS-1:0]             sa_out_grant[cz_pkg::NUM_PORTS],
    input logic [cz_pkg::NUM_PORTS-1:0]             va_grant,
    input logic [$clog2(NUM_VC)-1:0]                va_vc       [cz_pkg::NUM_PORTS]
);

  import cz_pkg::*;
  import cz_rtr_pkg::*;

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC);
  localparam int unsigned CLASSES = NUM_VC / VCS_PER_CLASS;

  typedef logic [2:0] count_t;

  // Flit as the sender wrote it, with the router's route field cleared
  function automatic cz_flit_t plain(input cz_flit_t flit);
    cz_flit_t out;
    out = flit;
    if (flit.head) out.payload = cz_hdr_set_route(flit.payload, '0);
    return out;
  endfunction

  // Credit loop per output VC and buffer fill per input VC
  count_t   out_held_r [NUM_PORTS][NUM_VC];
  count_t   in_held_r  [NUM_PORTS][NUM_VC];
  logic     out_pkt_r  [NUM_PORTS][NUM_VC];

  // Shadow FIFO of every input VC
  cz_flit_t shadow_r   [NUM_PORTS][NUM_VC][VC_DEPTH];
  count_t   shadow_n_r [NUM_PORTS][NUM_VC];
  logic     expect_r   [NUM_PORTS];
  cz_flit_t expect_flit_r[NUM_PORTS];
  logic [VC_W-1:0] expect_class_r[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      logic sent;
      logic credited;
      logic written;
      logic freed;
      logic read;
      logic ready;
      logic granted;
      int unsigned waited_r;

      assign sent = o_out_link[p].valid && 32'(o_out_link[p].vc) == v;
      assign credited = i_out_credit[p].valid && port_good[p] && 32'(i_out_credit[p].vc) == v;
      assign written = i_in_link[p].valid && port_good[p] && 32'(i_in_link[p].vc) == v;
      assign freed = o_in_credit[p].valid && 32'(o_in_credit[p].vc) == v;
      assign read = sa_in_grant[p] && 32'(sa_in_vc[p]) == v;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          out_held_r[p][v] <= '0;
          in_held_r[p][v]  <= '0;
          out_pkt_r[p][v]  <= 1'b0;
          shadow_n_r[p][v] <= '0;
        end else begin
          out_held_r[p][v] <= out_held_r[p][v] + count_t'(sent) - count_t'(credited);
          in_held_r[p][v]  <= in_held_r[p][v] + count_t'(written) - count_t'(freed);
          if (sent) out_pkt_r[p][v] <= !o_out_link[p].flit.tail;
          // Pop at the front, push at the back
          for (int unsigned s = 0; s < VC_DEPTH; s++) begin
            automatic int unsigned from = read ? s + 1 : s;
            if (from < VC_DEPTH) shadow_r[p][v][s] <= shadow_r[p][v][from];
          end
          if (written) begin
            shadow_r[p][v][32'(shadow_n_r[p][v]) - 32'(read)] <= plain(i_in_link[p].flit);
          end
          shadow_n_r[p][v] <= shadow_n_r[p][v] + count_t'(written) - count_t'(read);
        end
      end

      // Credits never overflow: at most three flits unanswered downstream,
      // and never more credits back than flits sent
      a_credit_bound :
      assert property (@(posedge i_clk) i_rst_n |-> 32'(out_held_r[p][v]) <= VC_DEPTH);
      a_credit_known :
      assert property (@(posedge i_clk) i_rst_n && credited |-> out_held_r[p][v] != '0 || sent);
      a_fill_bound :
      assert property (@(posedge i_clk) i_rst_n |-> 32'(in_held_r[p][v]) <= VC_DEPTH);

      // Nothing is read from an input VC that holds no flit
      a_read_held :
      assert property (@(posedge i_clk) i_rst_n && read |-> shadow_n_r[p][v] != '0);

      // Grant bound: a packet holding its output VC with a flit and a credit
      // wins the switch, and a head that can use a port wins its VC (or the
      // switch, for a single flit), within the bound
      always_comb begin
        ready = status[p][v].active ? status[p][v].has_flit && held_credit(p, v)
                                    : head_can_go(p, v);
      end
      assign granted = read || va_grant[p] && 32'(va_vc[p]) == v;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !ready || granted) begin
          waited_r <= 0;
        end else begin
          waited_r <= waited_r + 1;
        end
      end

      a_grant_bound :
      assert property (@(posedge i_clk)
          i_rst_n |-> waited_r < (p == int'(PORT_LOCAL) ? ENTRY_BOUND : GRANT_BOUND));
    end

    // Every flit read from an input leaves on the output that granted it in
    // the next cycle, unchanged and in its class
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        expect_r[p] <= 1'b0;
      end else begin
        expect_r[p] <= 1'b0;
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          if (sa_out_grant[p][i]) begin
            expect_r[p] <= 1'b1;
            expect_flit_r[p] <= shadow_r[i][sa_in_vc[i]][0];
            expect_class_r[p] <= VC_W'(sa_in_vc[i]) >> 1;
          end
        end
      end
    end

    a_leaves_once :
    assert property (@(posedge i_clk) i_rst_n |-> o_out_link[p].valid == expect_r[p]);
    a_leaves_unchanged :
    assert property (@(posedge i_clk)
        i_rst_n && expect_r[p] |-> o_out_link[p].flit === expect_flit_r[p]);
    a_leaves_in_class :
    assert property (@(posedge i_clk)
        i_rst_n && expect_r[p] |-> o_out_link[p].vc >> 1 == expect_class_r[p]);

    // Routing
    a_hop_productive :
    assert property (@(posedge i_clk) i_rst_n && o_out_link[p].valid && o_out_link[p].flit.head
        |-> cz_productive(i_node, cz_hdr_dst(o_out_link[p].flit.payload), cz_port_e'(p)));
    a_y_hop_vc :
    assert property (@(posedge i_clk) i_rst_n && o_out_link[p].valid && o_out_link[p].flit.head
        && cz_is_y_port(cz_port_e'(p)) |->
        o_out_link[p].vc[0] == cz_hdr_ybit(o_out_link[p].flit.payload));

    // Packets never interleave on an output VC
    a_packet_order :
    assert property (@(posedge i_clk) i_rst_n && o_out_link[p].valid |->
        32'(o_out_link[p].vc) < NUM_VC
        && o_out_link[p].flit.head != out_pkt_r[p][o_out_link[p].vc[VC_IDX_W-1:0]]);
  end

  // Credit of the output VC that an active input VC holds
  function automatic logic held_credit(input int unsigned p, input int unsigned v);
    int unsigned out_vc;
    out_vc = (v / VCS_PER_CLASS) * VCS_PER_CLASS + 32'(status[p][v].out_sub);
    return credit_ok[status[p][v].out_port][out_vc];
  endfunction

  // Whether a waiting head has a usable port with a free output VC
  function automatic logic head_can_go(input int unsigned p, input int unsigned v);
    cz_sub_mask_t [NUM_PORTS-1:0] class_free;
    int unsigned base;
    base = (v / VCS_PER_CLASS) * VCS_PER_CLASS;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      class_free[o] = free[o][base+:VCS_PER_CLASS];
    end
    return status[p][v].has_flit && status[p][v].head && !status[p][v].active
        && cz_pick(status[p][v].route, status[p][v].ybit, class_free).ok;
  endfunction

  // The class count keeps the checker honest about its parameters
  if (CLASSES * VCS_PER_CLASS != NUM_VC) begin : g_bad_vc
    $error("cz_rtr_sva: NUM_VC must be a multiple of %0d", VCS_PER_CLASS);
  end

endmodule

bind cz_rtr cz_rtr_sva #(
    .NUM_VC(NUM_VC)
) u_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_node      (i_node),
    .port_good   (port_good),
    .i_in_link   (i_in_link),
    .o_in_credit (o_in_credit),
    .o_out_link  (o_out_link),
    .i_out_credit(i_out_credit),
    .status      (status),
    .credit_ok   (credit_ok),
    .free        (free),
    .sa_in_grant (sa_in_grant),
    .sa_in_vc    (sa_in_vc),
    .sa_out_grant(sa_out_grant),
    .va_grant    (va_grant),
    .va_vc       (va_vc)
);

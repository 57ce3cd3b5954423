// Five-port wormhole router with credit flow control and 3-flit input VCs.
// A head is routed as it enters its input VC. A multi-flit packet wins an
// output VC in stage 1 and the switch in stage 2, which loads the output link
// register, while a single-flit packet goes straight to the switch on a free
// output VC. The request network uses two VCs and the response network four,
// one pair per message class.
module cz_rtr #(
    parameter int unsigned NUM_VC = 2,
    parameter int unsigned K = 8
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  cz_pkg::cz_node_t                                i_node,
    input  logic               [                  3:0]      i_link_good,
    input  cz_pkg::cz_link_t                                i_in_link   [cz_pkg::NUM_PORTS],
    output cz_pkg::cz_credit_t                              o_in_credit [cz_pkg::NUM_PORTS],
    output cz_pkg::cz_link_t                                o_out_link  [cz_pkg::NUM_PORTS],
    input  cz_pkg::cz_credit_t                              i_out_credit[cz_pkg::NUM_PORTS],
    input  logic               [cz_pkg::MAX_NODES-1:0][1:0] i_usable,
    input  logic               [                  3:0]      i_nbr_pf
);

  import cz_pkg::*;
  import cz_rtr_pkg::*;

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC);
  localparam int unsigned NUM_CLASSES = NUM_VC / VCS_PER_CLASS;

  logic           [NUM_PORTS-1:0]             port_good;
  cz_ivc_status_t                             status        [  NUM_PORTS] [NUM_VC];

  // Output VC state
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] credit_ok;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] free;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] held;
  cz_sub_mask_t   [NUM_PORTS-1:0]             class_free    [NUM_CLASSES];

  // Allocator requests
  cz_pick_t                                   pick          [  NUM_PORTS] [NUM_VC];
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] va_req;
  cz_port_e                                   va_port       [  NUM_PORTS] [NUM_VC];
  cz_port_mask_t                              va_port_mask  [  NUM_PORTS] [NUM_VC];
  cz_sub_mask_t                               va_subs       [  NUM_PORTS] [NUM_VC];
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] sa_req;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] sa_single;
  cz_port_mask_t                              sa_port_mask  [  NUM_PORTS] [NUM_VC];
  logic                                       sa_sub        [  NUM_PORTS] [NUM_VC];

  // VC allocation results
  logic           [NUM_PORTS-1:0]             va_grant;
  logic           [ VC_IDX_W-1:0]             va_vc         [  NUM_PORTS];
  cz_port_e                                   va_out_port   [  NUM_PORTS];
  logic                                       va_out_sub    [  NUM_PORTS];
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] va_claim;

  // Switch allocation results
  logic           [ VC_IDX_W-1:0]             sa_in_vc      [  NUM_PORTS];
  logic           [   NUM_VC-1:0]             sa_in_vc_mask [  NUM_PORTS];
  logic           [NUM_PORTS-1:0]             sa_out_grant  [  NUM_PORTS];
  logic           [NUM_PORTS-1:0]             sa_in_grant;
  logic           [NUM_PORTS-1:0]             sa_out_valid;
  logic           [NUM_PORTS-1:0]             sa_in_release;
  logic           [ VC_IDX_W-1:0]             sa_out_vc     [  NUM_PORTS];
  cz_flit_t                                   sa_flit       [  NUM_PORTS];
  logic           [NUM_PORTS-1:0]             sa_release;

  // Link masks
  // Mesh edges have no neighbour, so their ports are masked whatever the
  // tile drives. The local port is always good.
  always_comb begin
    port_good = '0;
    port_good[PORT_LOCAL] = 1'b1;
    port_good[PORT_NORTH] = i_link_good[DIR_NORTH] && i_node.y != '0;
    port_good[PORT_EAST] = i_link_good[DIR_EAST] && 32'(i_node.x) != K - 1;
    port_good[PORT_SOUTH] = i_link_good[DIR_SOUTH] && 32'(i_node.y) != K - 1;
    port_good[PORT_WEST] = i_link_good[DIR_WEST] && i_node.x != '0;
  end

  // Input ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    cz_rtr_input #(
        .NUM_VC(NUM_VC)
    ) u_input (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_node      (i_node),
        .i_good      (port_good[p]),
        .i_link      (i_in_link[p]),
        .o_credit    (o_in_credit[p]),
        .i_usable    (i_usable),
        .i_nbr_pf    (i_nbr_pf),
        .o_status    (status[p]),
        .i_va_grant  (va_grant[p]),
        .i_va_vc     (va_vc[p]),
        .i_va_port   (va_out_port[p]),
        .i_va_sub    (va_out_sub[p]),
        .i_sa_vc     (sa_in_vc[p]),
        .i_sa_vc_mask(sa_in_vc_mask[p]),
        .i_sa_grant  (sa_in_grant[p]),
        .o_sa_release(sa_in_release[p]),
        .o_sa_flit   (sa_flit[p])
    );
  end

  // Output VCs by class
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        class_free[c][o] = free[o][c*VCS_PER_CLASS+:VCS_PER_CLASS];
      end
    end
  end

  // VC selection and allocator requests
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_request
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      localparam int unsigned CLASS = v / VCS_PER_CLASS;
      localparam logic [VC_IDX_W-1:0] VC_BASE = VC_IDX_W'(CLASS * VCS_PER_CLASS);

      logic                          waiting;
      logic           [VC_IDX_W-1:0] held_vc;
      logic                          held_credit;
      cz_ivc_status_t                s;

      assign s = status[p][v];
      assign pick[p][v] = cz_pick(s.route, s.ybit, class_free[CLASS]);
      assign waiting = s.has_flit && s.head && !s.active && pick[p][v].ok;
      assign held_vc = VC_BASE | VC_IDX_W'(s.out_sub);

      assign va_req[p][v] = waiting && !s.tail;
      assign va_port[p][v] = pick[p][v].port;
      assign va_port_mask[p][v] = pick[p][v].port_mask;
      assign va_subs[p][v] = pick[p][v].subs;

      assign sa_single[p][v] = !s.active;
      always_comb begin
        held_credit = 1'b0;
        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          if (s.out_port == cz_port_e'(o)) held_credit = credit_ok[o][held_vc];
        end
      end

      assign sa_req[p][v] = s.active ? s.has_flit && held_credit : waiting && s.tail;
      assign sa_port_mask[p][v] = s.active ? cz_port_mask_t'(1) << s.out_port
                                           : pick[p][v].port_mask;
      assign sa_sub[p][v] = s.out_sub;
    end
  end

  cz_rtr_valloc #(
      .NUM_VC(NUM_VC)
  ) u_valloc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (va_req),
      .i_port (va_port),
      .i_port_mask(va_port_mask),
      .i_subs (va_subs),
      .o_grant(va_grant),
      .o_vc   (va_vc),
      .o_port (va_out_port),
      .o_sub  (va_out_sub),
      .o_claim(va_claim)
  );

  cz_rtr_salloc #(
      .NUM_VC(NUM_VC)
  ) u_salloc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (sa_req),
      .i_single    (sa_single),
      .i_port_mask (sa_port_mask),
      .i_subs      (va_subs),
      .i_sub       (sa_sub),
      .o_in_vc     (sa_in_vc),
      .o_in_vc_mask(sa_in_vc_mask),
      .o_in_grant  (sa_in_grant),
      .o_out_valid (sa_out_valid),
      .o_out_grant (sa_out_grant),
      .o_out_vc    (sa_out_vc)
  );

  // Crossbar and output ports
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    cz_flit_t flit;

    always_comb begin
      flit = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (sa_out_grant[o][p]) begin
          flit |= sa_flit[p];
        end
      end
    end

    assign sa_release[o] = |(sa_out_grant[o] & sa_in_release);

    cz_rtr_output #(
        .NUM_VC(NUM_VC)
    ) u_output (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_good     (port_good[o]),
        .i_credit   (i_out_credit[o]),
        .o_credit_ok(credit_ok[o]),
        .o_free     (free[o]),
        .o_held     (held[o]),
        .i_claim    (va_claim[o]),
        .i_send     (sa_out_valid[o]),
        .i_send_vc  (sa_out_vc[o]),
        .i_release  (sa_release[o]),
        .i_flit     (flit),
        .o_link     (o_out_link[o])
    );
  end

  // Assertions
  // Reset is sampled like any other input rather than used in disable iff.
  // The edge that ends reset would otherwise check inputs driven during it.

  if (NUM_VC != REQ_VCS && NUM_VC != RSP_VCS) begin : g_bad_num_vc
    $error("cz_rtr: NUM_VC must be %0d or %0d", REQ_VCS, RSP_VCS);
  end

  // Routing
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output_checks
    localparam cz_port_e PORT = cz_port_e'(o);
    localparam bit Y_PORT = cz_is_y_port(PORT);

    logic     out_head;
    cz_node_t out_dst;
    logic     out_ybit;

    assign out_head = o_out_link[o].valid && o_out_link[o].flit.head;
    assign out_dst  = cz_hdr_dst(o_out_link[o].flit.payload);
    assign out_ybit = cz_hdr_ybit(o_out_link[o].flit.payload);

    a_hop_productive :
    assert property (@(posedge i_clk) i_rst_n && out_head |-> cz_productive(i_node, out_dst, PORT));
    a_y_hop_vc :
    assert property (@(posedge i_clk) i_rst_n && out_head && Y_PORT |-> o_out_link[o].vc[0] == out_ybit);
    a_port_good :
    assert property (@(posedge i_clk) i_rst_n && o_out_link[o].valid |-> port_good[o]);
  end

  // Allocation
  // Every held output VC has exactly one input VC that holds it.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_alloc_checks
    for (genvar u = 0; u < NUM_VC; u++) begin : g_vc
      logic [NUM_PORTS-1:0][NUM_VC-1:0] holders;
      logic                             holder_ok;

      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
        for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
          assign holders[p][v] = status[p][v].active && status[p][v].out_port == cz_port_e'(o)
              && g_request[p].g_vc[v].held_vc == VC_IDX_W'(u);
        end
      end

      assign holder_ok = (holders & (holders - 1'b1)) == '0 && (holders != '0) == held[o][u];

      a_one_holder :
      assert property (@(posedge i_clk) i_rst_n |-> holder_ok);
    end
  end

endmodule

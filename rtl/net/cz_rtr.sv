// Five-port wormhole router with credit flow control and 3-flit input VCs.
// A head is routed as it enters its input VC. A multi-flit packet wins an
// output VC in stage 1 and the switch in stage 2, which loads the output link
// register, while a single-flit packet goes straight to the switch on a free
// output VC. The request network uses two VCs and the response network four,
// one pair per message class. A head from the local port yields the last
// credit of an output VC to traffic already in the mesh. Two free-running
// phase counters give one input VC a cycle first place in both allocators,
// which bounds how long a ready VC can wait.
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
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned NUM_CLASSES = NUM_VC / VCS_PER_CLASS;
  localparam int unsigned ENTRY_WAIT_W = 4;

  typedef logic [ENTRY_WAIT_W-1:0] entry_wait_t;
  typedef logic [PORT_IDX_W-1:0] port_phase_t;
  typedef logic [VC_IDX_W-1:0] vc_phase_t;

  logic           [NUM_PORTS-1:0]             port_good;
  cz_ivc_status_t                             status        [  NUM_PORTS] [NUM_VC];

  // Output VC state
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] credit_ok;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] free;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] spare;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] held;
  cz_sub_mask_t   [NUM_PORTS-1:0]             class_free    [NUM_CLASSES];
  cz_sub_mask_t   [NUM_PORTS-1:0]             class_spare   [NUM_CLASSES];

  // Allocator requests
  cz_pick_t                                   pick          [  NUM_PORTS] [NUM_VC];
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] va_req;
  cz_port_e                                   va_port       [  NUM_PORTS] [NUM_VC];
  cz_port_mask_t                              va_port_mask  [  NUM_PORTS] [NUM_VC];
  cz_sub_mask_t                               va_subs       [  NUM_PORTS] [NUM_VC];
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] sa_bid;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] sa_req;
  logic           [NUM_PORTS-1:0][NUM_VC-1:0] sa_single;
  cz_port_mask_t                              sa_port_mask  [  NUM_PORTS] [NUM_VC];
  logic                                       sa_sub        [  NUM_PORTS] [NUM_VC];
  cz_sub_mask_t                               sa_subs       [  NUM_PORTS] [NUM_VC];

  // Entry into the mesh
  cz_port_mask_t                              through_bid;
  logic           [   NUM_VC-1:0]             entry_due;

  // Arbitration order
  port_phase_t                                port_phase_r;
  vc_phase_t                                  vc_phase_r;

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
        class_free[c][o]  = free[o][c*VCS_PER_CLASS+:VCS_PER_CLASS];
        class_spare[c][o] = spare[o][c*VCS_PER_CLASS+:VCS_PER_CLASS];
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
      logic                          last_credit;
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

      // Entry into the mesh
      // A local head that would take the last credit of its output VC waits
      // while another input bids for that output, until its VC has bid for
      // 15 cycles. Otherwise injection fills the slots that packets already
      // in the mesh need, and at saturation the mesh backs up.
      if (cz_port_e'(p) == PORT_LOCAL) begin : g_entry
        logic         held_spare;
        cz_sub_mask_t pick_spare;
        entry_wait_t  entry_wait_r;

        always_comb begin
          held_spare = 1'b0;
          pick_spare = '0;
          for (int unsigned o = 0; o < NUM_PORTS; o++) begin
            if (s.out_port == cz_port_e'(o)) held_spare = spare[o][held_vc];
            if (pick[p][v].port_mask[o]) pick_spare = pick[p][v].subs & class_spare[CLASS][o];
          end
        end

        assign last_credit   = s.head && (s.active ? !held_spare : pick_spare == '0);
        assign sa_subs[p][v] = pick_spare != '0 ? pick_spare : pick[p][v].subs;

        // Cycles the waiting head has bid without winning the switch
        // The count is kept through cycles in which the head cannot bid. Next
        // to a hot spot a credit comes back only now and then, so a count of
        // unbroken bids never ran out there and the local head starved.
        assign entry_due[v]  = entry_wait_r == '1;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            entry_wait_r <= '0;
          end else if (!(s.has_flit && s.head)
              || sa_in_grant[p] && sa_in_vc[p] == VC_IDX_W'(v)) begin
            entry_wait_r <= '0;
          end else if (sa_bid[p][v] && !entry_due[v]) begin
            entry_wait_r <= entry_wait_r + 1'b1;
          end
        end
      end else begin : g_through
        assign last_credit   = 1'b0;
        assign sa_subs[p][v] = pick[p][v].subs;
      end

      assign sa_bid[p][v] = s.active ? s.has_flit && held_credit : waiting && s.tail;
      assign sa_req[p][v] = sa_bid[p][v] &&
          !(last_credit && !entry_due[v] && (through_bid & sa_port_mask[p][v]) != '0);
      assign sa_port_mask[p][v] = s.active ? cz_port_mask_t'(1) << s.out_port
                                           : pick[p][v].port_mask;
      assign sa_sub[p][v] = s.out_sub;
    end
  end

  // Bids for the mesh outputs from every input but the local one
  always_comb begin
    through_bid = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        if (cz_port_e'(p) != PORT_LOCAL && sa_bid[p][v]) through_bid |= sa_port_mask[p][v];
      end
    end
    through_bid[PORT_LOCAL] = 1'b0;
  end

  // Arbitration order
  // Both counters step every cycle. Five and the VC count share no factor,
  // so each pair of input port and VC has its turn once in 5 * NUM_VC
  // cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_phase_r <= '0;
      vc_phase_r   <= '0;
    end else begin
      port_phase_r <= (port_phase_r == port_phase_t'(NUM_PORTS - 1)) ? '0 : port_phase_r + 1'b1;
      vc_phase_r   <= vc_phase_r + 1'b1;
    end
  end

  cz_rtr_valloc #(
      .NUM_VC(NUM_VC)
  ) u_valloc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_port_phase(port_phase_r),
      .i_vc_phase(vc_phase_r),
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
      .i_port_phase(port_phase_r),
      .i_vc_phase  (vc_phase_r),
      .i_req       (sa_req),
      .i_single    (sa_single),
      .i_port_mask (sa_port_mask),
      .i_subs      (sa_subs),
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
        .o_spare    (spare[o]),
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

  a_port_phase_range :
  assert property (@(posedge i_clk) i_rst_n |-> 32'(port_phase_r) < NUM_PORTS);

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
    assert property (@(posedge i_clk)
        i_rst_n && out_head && Y_PORT |-> o_out_link[o].vc[0] == out_ybit);
    a_port_good :
    assert property (@(posedge i_clk) i_rst_n && o_out_link[o].valid |-> port_good[o]);
  end

  // Entry into the mesh
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_entry_checks
    if (cz_port_e'(o) != PORT_LOCAL) begin : g_mesh
      a_entry_yields :
      assert property (@(posedge i_clk)
          i_rst_n && sa_out_grant[o][PORT_LOCAL] && sa_flit[PORT_LOCAL].head &&
          !spare[o][sa_out_vc[o]] |-> !through_bid[o] || entry_due[sa_in_vc[PORT_LOCAL]]);
    end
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

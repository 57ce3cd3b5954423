// Router testbench: one router between five upstream drivers and five sinks.
module tb_rtr_env #(
    parameter int unsigned NUM_VC = 2
) ();

  import cz_pkg::*;
  import tb_rtr_pkg::*;

  localparam int unsigned K = 8;
  localparam int unsigned NO_PORT = NUM_PORTS;
  localparam longint WATCHDOG_CYCLES = 400_000;

  typedef struct packed {
    longint          ready;
    logic [VC_W-1:0] vc;
  } credit_due_t;

  // Clock and reset
  logic                             clk;
  logic                             rst_n;

  // Router ports
  cz_node_t                         node;
  logic        [          3:0]      link_good;
  cz_link_t                         in_link           [NUM_PORTS];
  cz_credit_t                       in_credit         [NUM_PORTS];
  cz_link_t                         out_link          [NUM_PORTS];
  cz_credit_t                       out_credit        [NUM_PORTS];
  logic        [MAX_NODES-1:0][1:0] usable;
  logic        [          3:0]      nbr_pf;

  // Test knobs
  string                            test_name;
  int unsigned                      gen_pct;
  int unsigned                      inject_pct;
  int unsigned                      max_delay;
  bit                               generating;
  bit                               faults;
  bit                               route_check;
  bit                               tie_check;
  bit                               garbage_in_reset;
  logic        [          3:0]      dead;
  int unsigned                      reset_left;
  int unsigned                      lengths           [        4] = '{1, 2, 5, 6};
  bit                               flit_after_reset;

  // Upstream drivers
  tb_rtr_pkt                        pend              [NUM_PORTS]                 [NUM_VC] [$];
  int unsigned                      flit_idx          [NUM_PORTS]                 [NUM_VC];
  int unsigned                      up_credits        [NUM_PORTS]                 [NUM_VC];
  int unsigned                      next_seq          [NUM_PORTS]                 [NUM_VC];
  int unsigned                      next_id;

  // Scoreboard
  tb_rtr_pkt                        inflight          [int unsigned];
  int unsigned                      expect_seq        [NUM_PORTS]                 [NUM_VC];
  tb_rtr_pkt                        out_pkt           [NUM_PORTS]                 [NUM_VC];
  int unsigned                      out_idx           [NUM_PORTS]                 [NUM_VC];
  int                               last_tie          [NUM_PORTS];
  int unsigned                      tie_count         [NUM_PORTS];
  int unsigned                      first_ties;
  int unsigned                      delivered;
  int unsigned                      delivered_from    [NUM_PORTS];
  int unsigned                      heads_out         [NUM_PORTS]                 [NUM_VC];
  int unsigned                      ties;
  int unsigned                      fallbacks;
  int unsigned                      flits_out;
  int unsigned                      errors;
  longint                           last_head_latency;
  longint                           last_head_cycle;
  longint                           last_tail_cycle;
  int unsigned                      after_reset_ids   [        $];
  longint                           out_cycles        [        $];

  // Downstream sinks
  int unsigned                      down_count        [NUM_PORTS]                 [NUM_VC];
  credit_due_t                      due               [NUM_PORTS]                 [     $];

  longint                           cycle;
  bit                               was_reset;

  cz_rtr #(
      .NUM_VC(NUM_VC),
      .K     (K)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_node      (node),
      .i_link_good (link_good),
      .i_in_link   (in_link),
      .o_in_credit (in_credit),
      .o_out_link  (out_link),
      .i_out_credit(out_credit),
      .i_usable    (usable),
      .i_nbr_pf    (nbr_pf)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Mesh geometry

  function automatic bit present(int unsigned port);
    unique case (port)
      PORT_NORTH: return node.y != 0;
      PORT_SOUTH: return node.y != K - 1;
      PORT_WEST: return node.x != 0;
      PORT_EAST: return node.x != K - 1;
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit alive(int unsigned port);
    return present(port) && (port == PORT_LOCAL || !dead[port-1]);
  endfunction

  function automatic int unsigned x_port(cz_node_t dst);
    if (dst.x > node.x) return PORT_EAST;
    if (dst.x < node.x) return PORT_WEST;
    return NO_PORT;
  endfunction

  function automatic int unsigned y_port(cz_node_t dst);
    if (dst.y > node.y) return PORT_SOUTH;
    if (dst.y < node.y) return PORT_NORTH;
    return NO_PORT;
  endfunction

  function automatic bit is_y(int unsigned port);
    return port == PORT_NORTH || port == PORT_SOUTH;
  endfunction

  function automatic bit productive(cz_node_t dst, int unsigned port);
    if (port == PORT_LOCAL) return dst == node;
    return port == x_port(dst) || port == y_port(dst);
  endfunction

  // Whether a port can be taken toward dst: usable bit in the fault-tolerant
  // build, and alive in both.
  function automatic bit port_ok(cz_node_t dst, int unsigned port);
    if (port == NO_PORT || !alive(port)) return 1'b0;
`ifndef CZ_NO_FT
    return usable[dst][is_y(port)];
`else
    return 1'b1;
`endif
  endfunction

  // A destination that the router can reach without a dead or unusable port
  function automatic bit routable(cz_node_t dst);
    int unsigned xp = x_port(dst);
    int unsigned yp = y_port(dst);
    if (dst == node) return 1'b1;
`ifndef CZ_NO_FT
    return port_ok(dst, xp) || port_ok(dst, yp);
`else
    return (xp == NO_PORT || port_ok(dst, xp)) && (yp == NO_PORT || port_ok(dst, yp));
`endif
  endfunction

  // Usable-port table and PF bits. Random faults keep at least one usable
  // productive port for each destination. Dead ports are never usable.
  function automatic void build_tables();
    usable = '1;
    nbr_pf = faults ? 4'($urandom) : '0;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      cz_node_t    dst = cz_node_t'(n);
      int unsigned xp = x_port(dst);
      int unsigned yp = y_port(dst);
      if (faults && xp != NO_PORT && yp != NO_PORT) begin
        usable[n] = 2'($urandom_range(3, 1));
      end
      if (xp != NO_PORT && !alive(xp)) usable[n][0] = 1'b0;
      if (yp != NO_PORT && !alive(yp)) usable[n][1] = 1'b0;
    end
  endfunction

  // Expected MinFT choice at zero load, from the rules as the paper states
  // them. Returns NO_PORT for a tie, which the router breaks by rotation.
  function automatic int unsigned expected_port(cz_node_t dst, output int unsigned tie_a,
                                                output int unsigned tie_b);
    int unsigned xp = x_port(dst);
    int unsigned yp = y_port(dst);
    bit x_ok = port_ok(dst, xp);
    bit y_ok = port_ok(dst, yp);
    bit x_axis, y_axis, x_pf, y_pf;
    tie_a = xp;
    tie_b = yp;
    if (dst == node) return PORT_LOCAL;
`ifdef CZ_NO_FT
    x_ok = xp != NO_PORT;
    y_ok = yp != NO_PORT;
    if (x_ok && y_ok) return NO_PORT;
`endif
    if (!x_ok) return yp;
    if (!y_ok) return xp;
    x_axis = (xp == PORT_EAST ? node.x + 1 : node.x - 1) == dst.x;
    y_axis = (yp == PORT_SOUTH ? node.y + 1 : node.y - 1) == dst.y;
    x_pf   = nbr_pf[xp-1];
    y_pf   = nbr_pf[yp-1];
    if (x_pf == y_pf) begin
      // Neither or both PF: steer off the destination's axis
      if (x_axis == y_axis) return NO_PORT;
      return x_axis ? yp : xp;
    end
    // One PF: the other wins unless it sits on the axis and the PF one does not
    if (x_pf) return (y_axis && !x_axis) ? xp : yp;
    return (x_axis && !y_axis) ? yp : xp;
  endfunction

  // Packet generation

  // A destination and Y-channel bit that a packet arriving on this port and
  // VC could carry under minimal routing and the double-Y rule.
  function automatic bit pick_dst(int unsigned port, int unsigned vc, output cz_node_t dst,
                                  output bit ybit);
    for (int attempt = 0; attempt < 32; attempt++) begin
      int unsigned x_lo = 0, x_hi = K - 1, y_lo = 0, y_hi = K - 1;
      unique case (port)
        PORT_WEST: x_lo = node.x;
        PORT_EAST: x_hi = node.x;
        PORT_NORTH: y_lo = node.y;
        PORT_SOUTH: y_hi = node.y;
        default: ;
      endcase
      if (is_y(port)) begin
        if (vc % 2 == 0) x_lo = node.x;
        else x_hi = node.x;
      end
      dst.x = COORD_W'($urandom_range(x_hi, x_lo));
      dst.y = COORD_W'($urandom_range(y_hi, y_lo));
      unique case (port)
        PORT_WEST: ybit = 1'b0;
        PORT_EAST: ybit = 1'b1;
        PORT_NORTH, PORT_SOUTH: ybit = vc % 2;
        default: ybit = dst.x > node.x ? 1'b0 : dst.x < node.x ? 1'b1 : 1'($urandom);
      endcase
      if (routable(dst)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void gen_packet(int unsigned port, int unsigned vc);
    cz_node_t    dst;
    bit          ybit;
    cz_node_t    src;
    int unsigned len;
    tb_rtr_pkt   pkt;
    if (!pick_dst(port, vc, dst, ybit)) return;
    len = lengths[$urandom_range(3, 0)];
    src = cz_node_t'($urandom);
    pkt = new(next_id, port, vc, next_seq[port][vc], src, dst, ybit, len);
    next_id++;
    next_seq[port][vc]++;
    pend[port][vc].push_back(pkt);
    inflight[pkt.id] = pkt;
  endfunction

  // Queue one packet with a chosen destination
  function automatic void send_to(int unsigned port, int unsigned vc, cz_node_t dst, bit ybit,
                                  int unsigned len);
    tb_rtr_pkt pkt;
    cz_node_t  src;
    // The random source goes through a variable because Verilator passes a
    // size cast into a constructor unmasked.
    src = cz_node_t'($urandom);
    pkt = new(next_id, port, vc, next_seq[port][vc], src, dst, ybit, len);
    next_id++;
    next_seq[port][vc]++;
    pend[port][vc].push_back(pkt);
    inflight[pkt.id] = pkt;
  endfunction

  // Testbench state after a reset of the router

  function automatic void clear_state();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        pend[p][v].delete();
        flit_idx[p][v] = 0;
        up_credits[p][v] = VC_DEPTH;
        expect_seq[p][v] = next_seq[p][v];
        out_pkt[p][v] = null;
        out_idx[p][v] = 0;
        down_count[p][v] = 0;
      end
      due[p].delete();
      last_tie[p]  = -1;
      tie_count[p] = 0;
    end
    inflight.delete();
  endfunction

  // Output checks

  function automatic void check_head(int unsigned port, int unsigned vc, cz_flit_t flit);
    int unsigned id = tb_rtr_pkt::head_id(flit);
    tb_rtr_pkt   pkt;
    int unsigned tie_a, tie_b, want;
    if (!inflight.exists(id)) begin
      fail($sformatf("port %0d vc %0d: head of unknown packet %0d", port, vc, id));
      return;
    end
    pkt = inflight[id];
    if (pkt.sent_cycle < 0) fail($sformatf("packet %0d left before it was sent", id));
    if (pkt.seq != expect_seq[pkt.in_port][pkt.in_vc]) begin
      fail($sformatf("packet %0d out of order on input %0d vc %0d", id, pkt.in_port, pkt.in_vc));
    end
    expect_seq[pkt.in_port][pkt.in_vc] = pkt.seq + 1;
    if (vc / 2 != pkt.in_vc / 2) fail($sformatf("packet %0d left its class", id));
    if (!productive(pkt.dst, port))
      fail($sformatf("packet %0d: port %0d not productive", id, port));
    if (is_y(port) && vc % 2 != pkt.ybit) fail($sformatf("packet %0d: Y hop on vc %0d", id, vc));
    if (!port_ok(pkt.dst, port)) fail($sformatf("packet %0d: port %0d not usable", id, port));
    want = expected_port(pkt.dst, tie_a, tie_b);
    heads_out[port][vc]++;
    if (want == NO_PORT) ties++;
    else if (port != want) fallbacks++;
    if (route_check) begin
      if (want == NO_PORT) begin
        if (port != tie_a && port != tie_b)
          fail($sformatf("packet %0d: tie left on %0d", id, port));
        if (last_tie[pkt.in_port] == int'(port)) begin
          fail($sformatf("packet %0d: tie did not rotate at input %0d", id, pkt.in_port));
        end
        last_tie[pkt.in_port] = port;
      end else if (port != want) begin
        fail($sformatf("packet %0d: took port %0d, expected %0d", id, port, want));
      end
    end
    if (tie_check && want == NO_PORT) begin
      // Reset clears the tie bit, so ties at one input go X, Y, X from reset
      int unsigned tie_port = tie_count[pkt.in_port] % 2 == 0 ? tie_a : tie_b;
      if (port != tie_port) begin
        fail($sformatf(
             "packet %0d: tie %0d at input %0d left on %0d, expected %0d",
             id,
             tie_count[pkt.in_port],
             pkt.in_port,
             port,
             tie_port
             ));
      end
      if (tie_count[pkt.in_port] == 0) first_ties++;
      tie_count[pkt.in_port]++;
    end
    last_head_latency = cycle - pkt.sent_cycle;
    last_head_cycle   = cycle;
    out_pkt[port][vc] = pkt;
    out_idx[port][vc] = 0;
  endfunction

  function automatic void check_flit(int unsigned port, int unsigned vc, cz_flit_t flit);
    tb_rtr_pkt pkt;
    if (vc >= NUM_VC) begin
      fail($sformatf("port %0d: vc %0d out of range", port, vc));
      return;
    end
    if (!alive(port)) fail($sformatf("flit sent to dead port %0d", port));
    down_count[port][vc]++;
    if (down_count[port][vc] > VC_DEPTH) fail($sformatf("port %0d vc %0d overflowed", port, vc));
    due[port].push_back('{ready: cycle + 2 + longint'($urandom_range(max_delay, 0)), vc: VC_W'(vc)
                        });
    flits_out++;
    out_cycles.push_back(cycle);

    if (flit.head) begin
      if (out_pkt[port][vc] != null)
        fail($sformatf("port %0d vc %0d: packets interleaved", port, vc));
      check_head(port, vc, flit);
    end
    pkt = out_pkt[port][vc];
    if (pkt == null) begin
      fail($sformatf("port %0d vc %0d: data flit outside a packet", port, vc));
      return;
    end
    if (out_idx[port][vc] >= pkt.len || flit !== pkt.flits[out_idx[port][vc]]) begin
      fail($sformatf("packet %0d flit %0d corrupted or misplaced", pkt.id, out_idx[port][vc]));
    end
    out_idx[port][vc]++;
    if (flit.tail) begin
      if (out_idx[port][vc] != pkt.len) fail($sformatf("packet %0d ended early", pkt.id));
      inflight.delete(pkt.id);
      out_pkt[port][vc] = null;
      delivered++;
      delivered_from[pkt.in_port]++;
      last_tail_cycle = cycle;
    end
  endfunction

  // Per-cycle model
  // At each edge the outputs of the cycle that just ended are checked, and the
  // inputs for the next cycle are driven.
  always @(posedge clk) begin
    bit next_reset;

    if (!rst_n) begin
      if (was_reset) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (out_link[p].valid !== 1'b0) fail($sformatf("port %0d sends in reset", p));
          if (in_credit[p].valid !== 1'b0) fail($sformatf("port %0d credits in reset", p));
        end
      end
      clear_state();
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if ($isunknown(out_link[p].valid) || $isunknown(in_credit[p].valid)) begin
          fail($sformatf("port %0d: unknown valid", p));
        end
        if (out_link[p].valid) check_flit(p, out_link[p].vc, out_link[p].flit);
        if (in_credit[p].valid) begin
          if (!alive(p)) fail($sformatf("credit returned on dead port %0d", p));
          else if (in_credit[p].vc >= NUM_VC) fail($sformatf("credit vc out of range on %0d", p));
          else if (up_credits[p][in_credit[p].vc] == VC_DEPTH) begin
            fail($sformatf("port %0d vc %0d: credit overflow", p, in_credit[p].vc));
          end else begin
            up_credits[p][in_credit[p].vc]++;
          end
        end
      end
    end
    was_reset  = !rst_n;

    next_reset = reset_left != 0;
    if (next_reset) reset_left--;
    rst_n <= !next_reset;

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic       [159:0] noise;
      cz_link_t           link;
      cz_credit_t         credit;
      noise  = {$urandom, $urandom, $urandom, $urandom, $urandom};
      link   = cz_link_t'(noise[$bits(cz_link_t)-1:0]);
      credit = cz_credit_t'(noise[$bits(cz_credit_t)-1:0]);

      if (!alive(p)) begin
        // Dead or missing neighbour: random values, and X every third cycle
        if (cycle % 3 == 0) begin
          link   = 'x;
          credit = 'x;
        end
      end else if (next_reset) begin
        link.valid   = garbage_in_reset && link.valid;
        credit.valid = garbage_in_reset && credit.valid;
      end else begin
        int unsigned ready[$];

        // New packets, and one at once on every port as reset ends
        if (flit_after_reset && !rst_n) begin
          gen_packet(p, $urandom_range(NUM_VC - 1, 0));
          after_reset_ids.push_back(next_id - 1);
        end
        if (generating) begin
          for (int unsigned v = 0; v < NUM_VC; v++) begin
            if (pend[p][v].size() < 2 && $urandom_range(99, 0) < gen_pct) gen_packet(p, v);
          end
        end

        // Upstream: one flit from a VC with a packet and a credit
        ready.delete();
        for (int unsigned v = 0; v < NUM_VC; v++) begin
          if (pend[p][v].size() != 0 && up_credits[p][v] != 0) ready.push_back(v);
        end
        link.valid = 1'b0;
        if (ready.size() != 0 && ($urandom_range(99, 0) < inject_pct || !rst_n)) begin
          int unsigned v;
          tb_rtr_pkt   pkt;
          v = ready[$urandom_range(ready.size()-1, 0)];
          pkt = pend[p][v][0];
          link.valid = 1'b1;
          link.vc = VC_W'(v);
          link.flit = pkt.flits[flit_idx[p][v]];
          if (flit_idx[p][v] == 0) pkt.sent_cycle = cycle + 1;
          up_credits[p][v]--;
          flit_idx[p][v]++;
          if (flit_idx[p][v] == pkt.len) begin
            flit_idx[p][v] = 0;
            void'(pend[p][v].pop_front());
          end
        end

        // Downstream: one credit a cycle, the first that is due
        credit.valid = 1'b0;
        for (int i = 0; i < due[p].size(); i++) begin
          if (due[p][i].ready <= cycle + 1) begin
            credit.valid = 1'b1;
            credit.vc = due[p][i].vc;
            down_count[p][due[p][i].vc]--;
            due[p].delete(i);
            break;
          end
        end
      end

      in_link[p] <= link;
      out_credit[p] <= credit;
    end

    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Test sequences

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // The node, link masks and tables change only while the router is in
  // reset, as straps and the fault map do.
  task automatic enter_reset();
    reset_left = 6;
    do @(posedge clk); while (rst_n);
  endtask

  task automatic leave_reset();
    while (reset_left != 0 || !rst_n) @(posedge clk);
    wait_cycles(2);
  endtask

  function automatic bit idle();
    foreach (pend[p, v]) begin
      if (pend[p][v].size() != 0) return 1'b0;
    end
    foreach (due[p]) begin
      if (due[p].size() != 0) return 1'b0;
    end
    return inflight.size() == 0;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    generating = 1'b0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    // Credits settle a few cycles after the last flit
    wait_cycles(4);
    if (!idle()) fail($sformatf("%0d packets not delivered", inflight.size()));
    foreach (up_credits[p, v]) begin
      if (alive(p) && up_credits[p][v] != VC_DEPTH) begin
        fail($sformatf("input %0d vc %0d: %0d credits back", p, v, up_credits[p][v]));
      end
    end
  endtask

  task automatic run_random(int unsigned cycles);
    generating = 1'b1;
    wait_cycles(cycles);
    drain(5000);
  endtask

  // Zero-load hop latency and full-rate streaming
  task automatic run_latency();
    cz_node_t dst;
    max_delay  = 0;
    inject_pct = 100;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!alive(p)) continue;
      foreach (lengths[i]) begin
        for (int unsigned v = 0; v < NUM_VC; v++) begin
          bit ybit;
          if (!pick_dst(p, v, dst, ybit)) continue;
          send_to(p, v, dst, ybit, lengths[i]);
          drain(100);
          if (last_head_latency != (lengths[i] == 1 ? 2 : 3)) begin
            fail($sformatf(
                 "zero-load hop of a %0d-flit packet took %0d cycles", lengths[i], last_head_latency
                 ));
          end
          if (last_tail_cycle - last_head_cycle != longint'(lengths[i]) - 1) begin
            fail($sformatf("a %0d-flit packet did not stream at one flit a cycle", lengths[i]));
          end
        end
      end
    end

    // One VC streams single-flit packets to one output at full rate
    dst = node;
    out_cycles.delete();
    for (int unsigned n = 0; n < 24; n++) send_to(PORT_LOCAL, 0, dst, 1'b0, 1);
    drain(200);
    for (int unsigned n = 1; n < out_cycles.size(); n++) begin
      if (out_cycles[n] != out_cycles[n-1] + 1) fail("single-flit stream has a bubble");
    end
    $display("latency: zero-load hops checked, %0d-flit stream without bubbles", out_cycles.size());
  endtask

  // Through traffic from the west input and the local input's packets
  // compete for one east output whose credits come back slowly, so the
  // output mostly has one credit left. The local input must still get its
  // share once its head has waited out the entry count.
  task automatic run_entry(int unsigned cycles);
    cz_node_t    dst;
    int unsigned total;
    max_delay = 30;
    inject_pct = 100;
    dst.y = node.y;
    dst.x = COORD_W'(K - 1);
    foreach (delivered_from[p]) delivered_from[p] = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (pend[PORT_WEST][0].size() < 2) send_to(PORT_WEST, 0, dst, 1'b0, 1);
      if (pend[PORT_LOCAL][0].size() < 2) send_to(PORT_LOCAL, 0, dst, 1'b0, 1);
    end
    total = delivered_from[PORT_WEST] + delivered_from[PORT_LOCAL];
    $display("entry: %0d packets from the west input and %0d from the local input",
             delivered_from[PORT_WEST], delivered_from[PORT_LOCAL]);
    if (delivered_from[PORT_LOCAL] * 25 < total) begin
      fail($sformatf("local input got %0d of %0d packets", delivered_from[PORT_LOCAL], total));
    end
    drain(2000);
  endtask

  function automatic bit after_reset_done();
    foreach (after_reset_ids[i]) begin
      if (inflight.exists(after_reset_ids[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_reset(int unsigned rounds);
    garbage_in_reset = 1'b1;
    flit_after_reset = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      generating = 1'b1;
      wait_cycles($urandom_range(600, 100));
      // Reset lands in mid-traffic, and traffic resumes in the first cycle after
      after_reset_ids.delete();
      reset_left = $urandom_range(4, 1);
      do @(posedge clk); while (reset_left != 0 || !rst_n);
      if (after_reset_ids.size() == 0) fail("no flit in the first cycle after reset");
      for (int unsigned waited = 0; waited < 2000 && !after_reset_done(); waited++) begin
        @(posedge clk);
      end
      if (!after_reset_done()) fail("a flit sent right after reset was not delivered");
    end
    drain(5000);
  endtask

  task automatic run_deadlink(int unsigned cycles);
    for (int unsigned round = 0; round < 3; round++) begin
      enter_reset();
      dead = 4'($urandom) & 4'($urandom);
      if (dead == '0) dead[$urandom_range(3, 0)] = 1'b1;
      link_good = ~dead;
      build_tables();
      leave_reset();
      generating = 1'b1;
      wait_cycles(cycles);
      drain(5000);
    end
  endtask

  // Route choice of lone packets over random tables and positions
  task automatic run_route(int unsigned packets);
    route_check = 1'b1;
    faults = 1'b1;
    inject_pct = 100;
    max_delay = 0;
    for (int unsigned n = 0; n < packets; n++) begin
      int unsigned p;
      int unsigned v;
      if (n % 16 == 0) begin
        enter_reset();
        node = cz_node_t'({3'($urandom_range(K - 1, 0)), 3'($urandom_range(K - 1, 0))});
        build_tables();
        leave_reset();
      end
      do p = $urandom_range(NUM_PORTS - 1, 0); while (!alive(p));
      v = $urandom_range(NUM_VC - 1, 0);
      gen_packet(p, v);
      drain(100);
    end
  endtask

  // A destination that ties at this input, or one that does not
  function automatic bit pick_tie(int unsigned port, int unsigned vc, bit tie, output cz_node_t dst,
                                  output bit ybit);
    int unsigned tie_a, tie_b;
    for (int attempt = 0; attempt < 64; attempt++) begin
      if (!pick_dst(port, vc, dst, ybit)) continue;
      if ((expected_port(dst, tie_a, tie_b) == NO_PORT) == tie) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lone heads, ties among them, checked for the X, Y, X order from each
  // reset. Resets often land while an input's tie bit is set.
  task automatic run_tie(int unsigned rounds);
    route_check = 1'b1;
    tie_check   = 1'b1;
    inject_pct  = 100;
    max_delay   = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned order[$];
      int unsigned sent;

      // The first round runs on the tables of the reset at start-up
      if (round != 0) begin
        enter_reset();
        faults = round[0];
        node   = cz_node_t'({3'($urandom_range(K - 1, 0)), 3'($urandom_range(K - 1, 0))});
        build_tables();
        leave_reset();
      end

      // One to five ties and up to three other heads per input, shuffled.
      // Entry 2p + 1 is a tie at input p and 2p is a head that does not tie.
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (!alive(p)) continue;
        repeat ($urandom_range(5, 1)) order.push_back(2 * p + 1);
        repeat ($urandom_range(3, 0)) order.push_back(2 * p);
      end
      order.shuffle();

      sent = 0;
      foreach (order[i]) begin
        int unsigned p = order[i] / 2;
        int unsigned v = $urandom_range(NUM_VC - 1, 0);
        cz_node_t    dst;
        bit          ybit;
        if (!pick_tie(p, v, order[i] % 2, dst, ybit)) continue;
        send_to(p, v, dst, ybit, lengths[$urandom_range(3, 0)]);
        drain(100);
        sent++;
      end
      $display("round %0d at node (%0d,%0d): %0d heads, ties by input %0d %0d %0d %0d %0d", round,
               node.y, node.x, sent, tie_count[0], tie_count[1], tie_count[2], tie_count[3],
               tie_count[4]);
    end
    if (first_ties < rounds) fail($sformatf("only %0d first ties after reset", first_ties));
  endtask

  initial begin
    int unsigned node_number;
    int unsigned cycles;

    rst_n = 1'b0;
    reset_left = 3;
    cycle = 0;
    was_reset = 1'b0;
    next_id = 0;
    delivered = 0;
    flits_out = 0;
    errors = 0;
    generating = 1'b0;
    route_check = 1'b0;
    tie_check = 1'b0;
    first_ties = 0;
    garbage_in_reset = 1'b0;
    flit_after_reset = 1'b0;
    dead = '0;
    link_good = '1;
    gen_pct = 20;
    inject_pct = 80;
    max_delay = 12;
    foreach (next_seq[p, v]) next_seq[p][v] = 0;
    foreach (heads_out[p, v]) heads_out[p][v] = 0;
    ties = 0;
    fallbacks = 0;
    foreach (in_link[p]) in_link[p] = '0;
    foreach (out_credit[p]) out_credit[p] = '0;
    void'($value$plusargs("faults=%d", faults));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 3000;
    if ($value$plusargs("node=%d", node_number)) node = cz_node_t'(node_number);
    else node = cz_node_t'({3'($urandom_range(K - 1, 0)), 3'($urandom_range(K - 1, 0))});
    void'($value$plusargs("gen=%d", gen_pct));
    void'($value$plusargs("delay=%d", max_delay));
    build_tables();
    wait_cycles(5);

    $display("test %s, NUM_VC %0d, node (%0d,%0d)", test_name, NUM_VC, node.y, node.x);
    unique case (test_name)
      "random": run_random(cycles);
      "latency": run_latency();
      "reset": run_reset(8);
      "deadlink": run_deadlink(cycles);
      "route": run_route(cycles);
      "tie": run_tie(cycles);
      "entry": run_entry(cycles);
      default: fail($sformatf("no test %s", test_name));
    endcase

    $display("%0d packets and %0d flits delivered, %0d errors", delivered, flits_out, errors);
    $display("%0d heads were ties, %0d took the second choice", ties, fallbacks);
    foreach (heads_out[p]) begin
      string counts;
      counts = "";
      foreach (heads_out[p][v]) counts = {counts, $sformatf(" %0d", heads_out[p][v])};
      $display("heads out of port %0d by vc:%s", p, counts);
    end
    if (delivered == 0) fail("no packet delivered");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule

// Fault-routing mesh: per tile a request router, a response router and a
// cz_reach, with packet sources and sinks of the testbench on the local ports.
// Failed links and dead tiles carry junk. The test is chosen with +test=NAME.
module tb_ft #(
    parameter int K = 7
);

  import cz_pkg::*;
  import ft_tb_pkg::*;

  localparam int TILES = K * K;
  localparam int NETS = 2;
  localparam int NET_REQ = 0;
  localparam int NET_RSP = 1;
  localparam int MAX_VCS = RSP_VCS;
  localparam int ROUNDS = 2 * (K - 1);

  typedef struct {
    int      id;
    int      net;
    int      src;
    int      dst;
    int      cls;
    int      len;
    int      hops;
    cz_hdr_t hdr;
    string   pattern;
  } packet_t;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic                                wave_start = 1'b0;
  int                                  cycle = 0;

  // Configuration
  cz_tile_links_t                      links               [TILES];
  logic           [MAX_NODES-1:0]      live;

  // Reachability
  logic           [MAX_NODES-1:0]      reach               [TILES];
  logic           [MAX_NODES-1:0][1:0] usable              [TILES];
  logic                                busy                [TILES];
  logic           [MAX_NODES-1:0]      unreach             [TILES];
  logic           [MAX_NODES-1:0]      nbr_reach           [TILES]  [    4];
  logic           [MAX_NODES-1:0]      junk_reach          [TILES]  [    4];

  // Router ports, index [net][tile][port]
  cz_link_t                            in_link             [ NETS]  [TILES] [NUM_PORTS];
  cz_credit_t                          in_credit           [ NETS]  [TILES] [NUM_PORTS];
  cz_link_t                            out_link            [ NETS]  [TILES] [NUM_PORTS];
  cz_credit_t                          out_credit          [ NETS]  [TILES] [NUM_PORTS];
  cz_link_t                            junk_link           [ NETS]  [TILES] [NUM_PORTS];
  cz_credit_t                          junk_credit         [ NETS]  [TILES] [NUM_PORTS];
  cz_link_t                            src_link            [ NETS]  [TILES];
  cz_credit_t                          sink_credit         [ NETS]  [TILES];

  // Test state
  ft_fault_map                         map;
  ft_path_model                        model;
  packet_t                             packets             [int];
  int                                  src_queue           [ NETS]  [TILES] [        $];
  int                                  next_id = 1;
  bit                                  inject_en = 1'b0;
  int                                  inject_pct = 60;
  int                                  sink_pct = 70;
  int                                  max_cycles = 300000;
  int                                  last_progress = 0;
  string                               test = "paper";

  // Source and sink state
  int                                  src_credits         [ NETS]  [TILES] [  MAX_VCS];
  int                                  src_id              [ NETS]  [TILES];
  int                                  src_seq             [ NETS]  [TILES];
  int                                  src_vc              [ NETS]  [TILES];
  cz_flit_t                            sink_buf            [ NETS]  [TILES] [  MAX_VCS] [$];
  int                                  sink_id             [ NETS]  [TILES] [  MAX_VCS];
  int                                  sink_seq            [ NETS]  [TILES] [  MAX_VCS];

  // Statistics
  int                                  sent                [string];
  int                                  delivered = 0;
  int                                  flits_delivered = 0;
  int                                  hop_total = 0;
  int                                  trap_hops = 0;
  int                                  chain_trap_hops = 0;
  int                                  waves = 0;
  int                                  junk_x_cycles = 0;
  int                                  errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int node_of(int t);
    return 8 * (t / K) + t % K;
  endfunction

  function automatic int tile_of(int n);
    return K * (n / 8) + n % 8;
  endfunction

  function automatic int vcs_of(int net);
    return net == NET_REQ ? REQ_VCS : RSP_VCS;
  endfunction

  // Mesh
  for (genvar t = 0; t < TILES; t++) begin : g_tile
    localparam int X = t % K;
    localparam int Y = t / K;
    localparam cz_node_t NODE = cz_node_t'(8 * Y + X);

    // Neighbour wiring: a link that is not good, or has no far end, carries
    // junk into this tile
    for (genvar dir = 0; dir < 4; dir++) begin : g_dir
      localparam int P = dir + 1;
      localparam int Q = (dir + 2) % 4 + 1;
      localparam int NBR =
          dir == DIR_NORTH ? (Y == 0 ? -1 : t - K) :
          dir == DIR_EAST ? (X == K - 1 ? -1 : t + 1) :
          dir == DIR_SOUTH ? (Y == K - 1 ? -1 : t + K) : (X == 0 ? -1 : t - 1);

      if (NBR < 0) begin : g_edge
        for (genvar n = 0; n < NETS; n++) begin : g_net
          assign in_link[n][t][P] = junk_link[n][t][P];
          assign out_credit[n][t][P] = junk_credit[n][t][P];
        end
        assign nbr_reach[t][dir] = junk_reach[t][dir];
      end else begin : g_link
        for (genvar n = 0; n < NETS; n++) begin : g_net
          assign in_link[n][t][P] =
              links[t].link_good[dir] ? out_link[n][NBR][Q] : junk_link[n][t][P];
          assign out_credit[n][t][P] =
              links[t].link_good[dir] ? in_credit[n][NBR][Q] : junk_credit[n][t][P];
        end
        assign nbr_reach[t][dir] = links[t].link_good[dir] ? reach[NBR] : junk_reach[t][dir];
      end
    end

    for (genvar n = 0; n < NETS; n++) begin : g_local
      assign in_link[n][t][PORT_LOCAL] = src_link[n][t];
      assign out_credit[n][t][PORT_LOCAL] = sink_credit[n][t];
    end

    cz_rtr #(
        .NUM_VC(REQ_VCS),
        .K     (K)
    ) u_req_rtr (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_node      (NODE),
        .i_link_good (links[t].link_good),
        .i_in_link   (in_link[NET_REQ][t]),
        .o_in_credit (in_credit[NET_REQ][t]),
        .o_out_link  (out_link[NET_REQ][t]),
        .i_out_credit(out_credit[NET_REQ][t]),
        .i_usable    (usable[t]),
        .i_nbr_pf    (links[t].nbr_pf)
    );

    cz_rtr #(
        .NUM_VC(RSP_VCS),
        .K     (K)
    ) u_rsp_rtr (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_node      (NODE),
        .i_link_good (links[t].link_good),
        .i_in_link   (in_link[NET_RSP][t]),
        .o_in_credit (in_credit[NET_RSP][t]),
        .o_out_link  (out_link[NET_RSP][t]),
        .i_out_credit(out_credit[NET_RSP][t]),
        .i_usable    (usable[t]),
        .i_nbr_pf    (links[t].nbr_pf)
    );

    cz_reach #(
        .K(K)
    ) u_reach (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_node      (NODE),
        .i_links     (links[t]),
        .i_live      (live),
        .i_wave_start(wave_start),
        .i_nbr_reach (nbr_reach[t]),
        .o_reach     (reach[t]),
        .o_usable    (usable[t]),
        .o_busy      (busy[t]),
        .o_unreach   (unreach[t])
    );
  end

  // Junk on every wire that crosses a link that is not good
  // Half the cycles drive random values and half drive X.
  always @(negedge clk) begin
    bit make_x;
    make_x = $urandom_range(1) == 1;
    junk_x_cycles += make_x;
    for (int t = 0; t < TILES; t++) begin
      for (int dir = 0; dir < 4; dir++) begin
        if (links[t].link_good[dir]) begin
          continue;
        end
        for (int n = 0; n < NETS; n++) begin
          if (make_x) begin
            junk_link[n][t][dir+1]   = 'x;
            junk_credit[n][t][dir+1] = 'x;
          end else begin
            junk_link[n][t][dir+1] = cz_link_t'({
              $urandom, $urandom, $urandom, $urandom, 5'($urandom)
            });
            junk_credit[n][t][dir+1] = cz_credit_t'($urandom);
          end
        end
        junk_reach[t][dir] = make_x ? 'x : {$urandom, $urandom};
      end
    end
  end

  // Packet construction
  function automatic cz_payload_t body(int id, int seq);
    logic [31:0] mix;
    mix = id * 32'h9E37_79B9 ^ seq * 32'h85EB_CA6B;
    return {id[31:0], 8'(seq), 24'h5A_C3E1, mix, ~mix};
  endfunction

  function automatic void add_packet(int net, int src, int dst, string pattern);
    packet_t pkt;
    cz_hdr_t hdr;
    int      cls;
    cls = net == NET_REQ ? 0 : $urandom_range(1);
    hdr = cz_hdr_t'({$urandom, $urandom, $urandom, $urandom});
    hdr.dst = cz_node_t'(dst);
    hdr.src = cz_node_t'(src);
    hdr.msg = net == NET_REQ ? MSG_GETS : cls == 0 ? MSG_INV : MSG_DATA;
    hdr.route = '0;
    hdr.rsvd = '0;
    hdr.line[31:0] = next_id;
    // Within a column either Y channel is allowed, as long as it stays fixed
    hdr.ybit = src % 8 == dst % 8 ? 1'($urandom_range(1)) : cz_ybit(3'(src % 8), 3'(dst % 8));
    pkt = '{
        id: next_id,
        net: net,
        src: src,
        dst: dst,
        cls: cls,
        len: $urandom_range(MAX_PKT_FLITS, 1),
        hops: 0,
        hdr: hdr,
        pattern: pattern
    };
    packets[next_id] = pkt;
    src_queue[net][tile_of(src)].push_back(next_id);
    if (!sent.exists(pattern)) begin
      sent[pattern] = 0;
    end
    sent[pattern]++;
    next_id++;
  endfunction

  function automatic bit pair_ok(int s, int d);
    return map.live[s] && map.live[d] && model.reachable(s, d);
  endfunction

  // Sources
  always @(posedge clk) begin
    for (int n = 0; n < NETS; n++) begin
      for (int t = 0; t < TILES; t++) begin
        cz_link_t link;
        link = '0;
        if (!rst_n) begin
          for (int v = 0; v < MAX_VCS; v++) begin
            src_credits[n][t][v] = VC_DEPTH;
          end
          src_id[n][t] = 0;
        end else begin
          if (in_credit[n][t][PORT_LOCAL].valid) begin
            src_credits[n][t][in_credit[n][t][PORT_LOCAL].vc]++;
            if (src_credits[n][t][in_credit[n][t][PORT_LOCAL].vc] > VC_DEPTH) begin
              fail($sformatf("net %0d tile %0d: local credit overflow", n, t));
            end
          end
          if (src_id[n][t] == 0 && inject_en && src_queue[n][t].size() != 0 && $urandom_range(
                  99
              ) < inject_pct) begin
            int id;
            int base;
            int vc;
            id   = src_queue[n][t][0];
            base = 2 * packets[id].cls;
            vc   = base + $urandom_range(1);
            if (src_credits[n][t][vc] == 0) begin
              vc = vc ^ 1;
            end
            if (src_credits[n][t][vc] != 0) begin
              void'(src_queue[n][t].pop_front());
              src_id[n][t]  = id;
              src_seq[n][t] = 0;
              src_vc[n][t]  = vc;
            end
          end
          if (src_id[n][t] != 0 && src_credits[n][t][src_vc[n][t]] != 0) begin
            packet_t pkt;
            pkt = packets[src_id[n][t]];
            link.valid = 1'b1;
            link.vc = VC_W'(src_vc[n][t]);
            link.flit.head = src_seq[n][t] == 0;
            link.flit.tail = src_seq[n][t] == pkt.len - 1;
            link.flit.payload = src_seq[n][t] == 0 ? cz_payload_t'(pkt.hdr) :
                body(pkt.id, src_seq[n][t]);
            src_credits[n][t][src_vc[n][t]]--;
            src_seq[n][t]++;
            if (link.flit.tail) begin
              src_id[n][t] = 0;
            end
          end
        end
        src_link[n][t] <= link;
      end
    end
  end

  // Sinks
  // Each sink buffers three flits per VC, as its credits allow, and drains
  // at most one flit a cycle at a random rate.
  always @(posedge clk) begin
    for (int n = 0; n < NETS; n++) begin
      for (int t = 0; t < TILES; t++) begin
        cz_credit_t credit;
        cz_link_t   link;
        credit = '0;
        link   = out_link[n][t][PORT_LOCAL];
        if (!rst_n) begin
          for (int v = 0; v < MAX_VCS; v++) begin
            sink_buf[n][t][v].delete();
            sink_id[n][t][v] = 0;
          end
        end else begin
          if (link.valid) begin
            if (32'(link.vc) >= vcs_of(n)) begin
              fail($sformatf("net %0d tile %0d: ejection on VC %0d", n, t, link.vc));
            end else if (sink_buf[n][t][link.vc].size() >= VC_DEPTH) begin
              fail($sformatf("net %0d tile %0d: ejection VC %0d overflows", n, t, link.vc));
            end else begin
              sink_buf[n][t][link.vc].push_back(link.flit);
            end
          end
          if ($urandom_range(99) < sink_pct) begin
            int first;
            first = $urandom_range(vcs_of(n) - 1);
            for (int i = 0; i < vcs_of(n); i++) begin
              int v;
              v = (first + i) % vcs_of(n);
              if (sink_buf[n][t][v].size() != 0) begin
                consume(n, t, v, sink_buf[n][t][v].pop_front());
                credit = '{valid: 1'b1, vc: VC_W'(v)};
                break;
              end
            end
          end
        end
        sink_credit[n][t] <= credit;
      end
    end
  end

  function automatic void consume(int n, int t, int v, cz_flit_t flit);
    int id;
    int node;
    node = node_of(t);
    flits_delivered++;
    last_progress = cycle;
    if (flit.head) begin
      cz_hdr_t hdr;
      hdr = cz_hdr_t'(flit.payload);
      id  = int'(hdr.line[31:0]);
      if (sink_id[n][t][v] != 0) begin
        fail($sformatf(
             "net %0d node %0d VC %0d: head inside packet %0d", n, node, v, sink_id[n][t][v]));
      end
      if (!packets.exists(id)) begin
        fail($sformatf("net %0d node %0d: unknown or duplicate packet %0d", n, node, id));
        return;
      end
      if (packets[id].net != n || int'(hdr.dst) != node || packets[id].dst != node) begin
        fail($sformatf(
             "packet %0d for node %0d on net %0d arrived at node %0d on net %0d",
             id,
             packets[id].dst,
             packets[id].net,
             node,
             n
             ));
      end
      if (hdr != packets[id].hdr) begin
        fail($sformatf("packet %0d: header changed on the way", id));
      end
      if (n == NET_RSP && v / 2 != packets[id].cls) begin
        fail($sformatf("packet %0d of class %0d ejected on VC %0d", id, packets[id].cls, v));
      end
      sink_id[n][t][v]  = id;
      sink_seq[n][t][v] = 0;
    end else begin
      id = sink_id[n][t][v];
      if (id == 0) begin
        fail($sformatf("net %0d node %0d VC %0d: body flit without a head", n, node, v));
        return;
      end
      if (flit.payload != body(id, sink_seq[n][t][v])) begin
        fail($sformatf("packet %0d: flit %0d corrupted", id, sink_seq[n][t][v]));
      end
    end
    if (flit.tail != (sink_seq[n][t][v] == packets[id].len - 1)) begin
      fail($sformatf("packet %0d: tail on flit %0d of %0d", id, sink_seq[n][t][v], packets[id].len
           ));
    end
    sink_seq[n][t][v]++;
    if (flit.tail) begin
      int expected;
      expected = ft_path_model::distance(packets[id].src, packets[id].dst);
      if (packets[id].hops != expected) begin
        fail($sformatf(
             "packet %0d from %0d to %0d took %0d hops, expected %0d",
             id,
             packets[id].src,
             packets[id].dst,
             packets[id].hops,
             expected
             ));
      end
      hop_total += packets[id].hops;
      packets.delete(id);
      sink_id[n][t][v] = 0;
      delivered++;
    end
  endfunction

  // Link monitor
  // Nothing leaves on a link that is not good. Every head hop is counted
  // and must leave by a port from which a fault-free minimal path continues.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NETS; n++) begin
        for (int t = 0; t < TILES; t++) begin
          for (int dir = 0; dir < 4; dir++) begin
            cz_link_t link;
            link = out_link[n][t][dir+1];
            if (in_credit[n][t][dir+1].valid && !links[t].link_good[dir]) begin
              fail($sformatf(
                   "net %0d node %0d: credit sent on a failed link, direction %0d",
                   n,
                   node_of(
                       t
                   ),
                   dir
                   ));
            end
            if (!link.valid) begin
              continue;
            end
            if (!links[t].link_good[dir]) begin
              fail($sformatf(
                   "net %0d node %0d: flit sent on a failed link, direction %0d", n, node_of(t), dir
                   ));
            end
            if (link.flit.head) begin
              count_hop(n, t, dir, cz_hdr_t'(link.flit.payload));
            end
          end
        end
      end
    end
  end

  function automatic void count_hop(int n, int t, int dir, cz_hdr_t hdr);
    int id;
    int node;
    int dst;
    int axis;
    id   = int'(hdr.line[31:0]);
    node = node_of(t);
    dst  = int'(hdr.dst);
    axis = dir == DIR_EAST || dir == DIR_WEST ? 0 : 1;
    if (!packets.exists(id)) begin
      fail($sformatf("net %0d node %0d: head of unknown packet %0d", n, node, id));
      return;
    end
    packets[id].hops++;
    if (!model.usable(node, dst, axis)) begin
      fail($sformatf(
           "packet %0d left node %0d toward %0d by a port with no path onward", id, node, dst));
    end
    if (model.trap(node, dst, 0) || model.trap(node, dst, 1)) begin
      trap_hops++;
    end
    if (model.chain_trap(node, dst, 0) || model.chain_trap(node, dst, 1)) begin
      chain_trap_hops++;
    end
  endfunction

  // Watchdogs
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles, %0d packets outstanding", cycle, packets.num());
    end
    if (packets.num() != 0 && inject_en && cycle - last_progress > 4000) begin
      $fatal(1, "watchdog: nothing delivered for 4000 cycles, %0d packets outstanding",
             packets.num());
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Configuration, as a commit would deliver it
  task automatic apply_map(ft_fault_map next);
    if (packets.num() != 0) begin
      $fatal(1, "fault map changed with packets in flight");
    end
    map   = next;
    model = new(map);
    for (int t = 0; t < TILES; t++) begin
      links[t] = map.record(node_of(t));
    end
    for (int n = 0; n < MAX_NODES; n++) begin
      live[n] = map.live[n];
    end
  endtask

  task automatic reset();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  // Wave with the fabric idle, timed on every tile
  task automatic run_wave();
    int busy_cycles[TILES];
    if (packets.num() != 0) begin
      $fatal(1, "wave started with packets in flight");
    end
    inject_en  = 1'b0;
    wave_start = 1'b1;
    wait_cycles(1);
    wave_start = 1'b0;
    for (int t = 0; t < TILES; t++) begin
      busy_cycles[t] = 0;
    end
    for (int c = 0; c < ROUNDS + 4; c++) begin
      for (int t = 0; t < TILES; t++) begin
        busy_cycles[t] += busy[t];
        if (c >= ROUNDS && busy[t]) begin
          fail($sformatf("node %0d still busy %0d cycles after the start", node_of(t), c + 1));
        end
        if (c < ROUNDS && !busy[t]) begin
          fail($sformatf("node %0d not busy %0d cycles after the start", node_of(t), c + 1));
        end
      end
      wait_cycles(1);
    end
    for (int t = 0; t < TILES; t++) begin
      if (busy_cycles[t] != ROUNDS) begin
        fail($sformatf(
             "node %0d busy for %0d cycles, expected %0d", node_of(t), busy_cycles[t], ROUNDS));
      end
    end
    waves++;
    inject_en = 1'b1;
  endtask

  // Tables against the path-count model
  task automatic check_tables();
    int reachable_pairs;
    int live_pairs;
    int mismatches;
    reachable_pairs = 0;
    live_pairs = 0;
    mismatches = 0;
    for (int s = 0; s < MAX_NODES; s++) begin
      for (int d = 0; d < MAX_NODES; d++) begin
        if (model.count[s][d] != model.grid[s][d]) begin
          fail($sformatf(
               "model: %0d to %0d has %0d paths by formula and %0d by grid",
               s,
               d,
               model.count[s][d],
               model.grid[s][d]
               ));
        end
      end
    end
    for (int t = 0; t < TILES; t++) begin
      int s;
      logic [MAX_NODES-1:0] unreach_exp;
      s = node_of(t);
      unreach_exp = '0;
      for (int d = 0; d < MAX_NODES; d++) begin
        bit ok;
        ok = model.reachable(s, d);
        if (map.live[s] && map.live[d]) begin
          live_pairs++;
          reachable_pairs += ok;
        end
        if (reach[t][d] !== ok) begin
          mismatches++;
          if (mismatches < 20) begin
            fail($sformatf(
                 "node %0d: R[%0d] = %b but the model counts %0d paths",
                 s,
                 d,
                 reach[t][d],
                 model.count[s][d]
                 ));
          end
        end
        for (int axis = 0; axis < 2; axis++) begin
          if (usable[t][d][axis] !== model.usable(s, d, axis)) begin
            mismatches++;
            if (mismatches < 20) begin
              fail($sformatf(
                   "node %0d: usable[%0d][%0d] = %b, expected %b",
                   s,
                   d,
                   axis,
                   usable[t][d][axis],
                   model.usable(
                       s, d, axis
                   )
                   ));
            end
          end
        end
        unreach_exp[d] = map.alive[s] && map.live[d] && !ok;
      end
      if (unreach[t] !== unreach_exp) begin
        fail($sformatf("node %0d: unreachable report %h, expected %h", s, unreach[t], unreach_exp));
      end
    end
    $display("tables: map %s, %0d failed links, %0d of %0d live pairs reachable, %0d terms",
             map.name, map.failed_links(), reachable_pairs, live_pairs, model.terms);
  endtask

  // Reset value: every productive port usable and every mesh node reachable
  task automatic check_reset_tables();
    for (int t = 0; t < TILES; t++) begin
      int s;
      s = node_of(t);
      for (int d = 0; d < MAX_NODES; d++) begin
        bit in_mesh;
        in_mesh = d % 8 < K && d / 8 < K;
        if (reach[t][d] !== in_mesh) begin
          fail($sformatf("node %0d: reset R[%0d] = %b", s, d, reach[t][d]));
        end
        for (int axis = 0; axis < 2; axis++) begin
          bit productive;
          productive = in_mesh && ft_path_model::productive_dir(s, d, axis) >= 0;
          if (usable[t][d][axis] !== productive) begin
            fail($sformatf("node %0d: reset usable[%0d][%0d] = %b", s, d, axis, usable[t][d][axis]
                 ));
          end
        end
      end
      if (unreach[t] !== '0) begin
        fail($sformatf("node %0d: unreachable report %h after reset", s, unreach[t]));
      end
    end
  endtask

  // Traffic patterns between live, minimally connected pairs
  task automatic all_pairs();
    for (int s = 0; s < MAX_NODES; s++) begin
      for (int d = 0; d < MAX_NODES; d++) begin
        if (pair_ok(s, d)) begin
          for (int n = 0; n < NETS; n++) begin
            add_packet(n, s, d, "all pairs");
          end
        end
      end
    end
  endtask

  task automatic random_traffic(int per_source);
    int targets[$];
    for (int s = 0; s < MAX_NODES; s++) begin
      targets.delete();
      for (int d = 0; d < MAX_NODES; d++) begin
        if (d != s && pair_ok(s, d)) begin
          targets.push_back(d);
        end
      end
      if (targets.size() == 0) begin
        continue;
      end
      for (int i = 0; i < per_source; i++) begin
        for (int n = 0; n < NETS; n++) begin
          add_packet(n, s, targets[$urandom_range(targets.size()-1)], "random");
        end
      end
    end
  endtask

  task automatic transpose_traffic(int per_source);
    int skipped;
    skipped = 0;
    for (int s = 0; s < MAX_NODES; s++) begin
      int d;
      if (!map.in_mesh(s) || s % 8 == s / 8) begin
        continue;
      end
      d = 8 * (s % 8) + s / 8;
      if (!pair_ok(s, d)) begin
        skipped += map.live[s] && map.live[d];
        continue;
      end
      for (int i = 0; i < per_source; i++) begin
        for (int n = 0; n < NETS; n++) begin
          add_packet(n, s, d, "transpose");
        end
      end
    end
    if (skipped != 0) begin
      $display("transpose: %0d live pairs have no minimal path and are left out", skipped);
    end
  endtask

  // Traffic into one destination from every node of its bounding boxes
  task automatic toward(int d, int per_source);
    for (int s = 0; s < MAX_NODES; s++) begin
      if (s != d && pair_ok(s, d)) begin
        for (int i = 0; i < per_source; i++) begin
          for (int n = 0; n < NETS; n++) begin
            add_packet(n, s, d, "directed");
          end
        end
      end
    end
  endtask

  task automatic drain();
    inject_en = 1'b1;
    last_progress = cycle;
    while (packets.num() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(10);
  endtask

  task automatic report();
    foreach (sent[pattern]) begin
      $display("sent %0d packets of %s traffic", sent[pattern], pattern);
    end
    $display("delivered %0d packets, %0d flits, %0d hops in %0d cycles", delivered,
             flits_delivered, hop_total, cycle);
    $display("heads that passed a node with a trap port: %0d, with a fault chain: %0d", trap_hops,
             chain_trap_hops);
    $display("waves %0d, junk was X in %0d cycles", waves, junk_x_cycles);
  endtask

  initial begin
    ft_fault_map next;
    int per_source;
    int maps;

    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("inject_pct=%d", inject_pct));
    void'($value$plusargs("sink_pct=%d", sink_pct));
    per_source = 20;
    void'($value$plusargs("per_source=%d", per_source));
    maps = 3;
    void'($value$plusargs("maps=%d", maps));

    next = new(K);
    apply_map(next);
    reset();
    check_reset_tables();

    case (test)
      // The paper's 7 by 7 fault set
      "paper": begin
        next = new(K);
        next.set_paper();
        apply_map(next);
        run_wave();
        check_tables();
        all_pairs();
        drain();
        random_traffic(per_source);
        drain();
        transpose_traffic(per_source);
        drain();
        run_wave();
        check_tables();
        random_traffic(per_source);
        transpose_traffic(per_source / 2);
        drain();
      end

      // Destinations behind fault chains on their axes
      "chain": begin
        next = new(K);
        next.set_chain();
        apply_map(next);
        run_wave();
        check_tables();
        all_pairs();
        drain();
        toward(next.node_at(5, 5), per_source);
        toward(next.node_at(4, 5), per_source / 2);
        toward(next.node_at(5, 4), per_source / 2);
        drain();
        run_wave();
        check_tables();
        toward(next.node_at(5, 5), per_source);
        random_traffic(per_source);
        drain();
        if (chain_trap_hops == 0) begin
          fail($sformatf("no packet passed a node next to a fault chain"));
        end
      end

      // No faults: traffic from the first cycle after reset, then a wave
      // that must reproduce the reset table
      "none": begin
        rst_n = 1'b0;
        random_traffic(per_source);
        inject_en = 1'b1;
        wait_cycles(2);
        rst_n = 1'b1;
        drain();
        run_wave();
        check_reset_tables();
        check_tables();
        all_pairs();
        transpose_traffic(per_source);
        drain();
      end

      // Random fault maps one after another, each with its own wave
      "random": begin
        for (int i = 0; i < maps; i++) begin
          next = new(K);
          next.set_random(8, 12, 10);
          apply_map(next);
          run_wave();
          check_tables();
          all_pairs();
          random_traffic(per_source);
          transpose_traffic(per_source / 2);
          drain();
        end
      end

      default: $fatal(1, "unknown test %s", test);
    endcase

    if (packets.num() != 0) begin
      fail($sformatf("%0d packets never arrived", packets.num()));
    end
    report();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

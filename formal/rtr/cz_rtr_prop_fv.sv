// Formal environment and properties of one router at the centre of a 3 by 3
// mesh. The senders and the downstream buffers are free inputs held to the
// link protocol. Two flits, A and then the next flit on the same input VC,
// carry marker bits in payload[1:0] that nothing else in the router reads.
module cz_rtr_prop_fv #(
    parameter int unsigned NUM_VC = 2,
    parameter int unsigned K = 3,
    parameter int unsigned GRANT_BOUND = NUM_VC * cz_pkg::NUM_PORTS,
    parameter int unsigned ENTRY_BOUND = NUM_VC * (cz_pkg::NUM_PORTS + 15)
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic [cz_pkg::NUM_PORTS-1:0][  $bits(cz_pkg::cz_link_t)-1:0] i_links,
    input  logic [cz_pkg::NUM_PORTS-1:0][$bits(cz_pkg::cz_credit_t)-1:0] i_credits,
    input  logic [                  3:0]                                 i_nbr_pf,
    input  logic [ cz_pkg::MAX_NODES-1:0][1:0]                           i_usable,
    output logic                                                         o_env_ok,
    output logic [                 10:0]                                 o_ok,
    output logic [                  9:0]                                 o_inv_ok,
    output logic                                                         o_grant_inv_ok
);

  import cz_pkg::*;
  import cz_rtr_pkg::*;

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC);
  localparam cz_node_t NODE = '{y: 3'd1, x: 3'd1};
  localparam int unsigned WAIT_W = 7;

  typedef logic [1:0] count_t;
  typedef logic [1:0] mark_t;
  typedef logic [WAIT_W-1:0] wait_t;

  localparam mark_t MARK_NONE = 2'b00;
  localparam mark_t MARK_A = 2'b01;
  localparam mark_t MARK_B = 2'b10;

  cz_link_t   in_link       [NUM_PORTS];
  cz_credit_t in_credit     [NUM_PORTS];
  cz_link_t   out_link      [NUM_PORTS];
  cz_credit_t out_credit    [NUM_PORTS];
  count_t     up_credits_r  [NUM_PORTS] [NUM_VC];
  logic       in_packet_r   [NUM_PORTS] [NUM_VC];
  count_t     down_fill_r   [NUM_PORTS] [NUM_VC];
  logic       out_packet_r  [NUM_PORTS] [NUM_VC];

  // Payload bits the router reads, and the markers
  // Every other payload bit is held at zero. The router only carries those
  // bits, and without them the input buffers shrink from 130 to 15 bits a
  // slot, which is what lets the unbounded proofs finish.
  function automatic cz_payload_t kept_bits();
    cz_hdr_t hdr;
    hdr = '0;
    hdr.dst = '1;
    hdr.ybit = 1'b1;
    hdr.route = '1;
    return cz_payload_t'(hdr) | cz_payload_t'(2'b11);
  endfunction

  localparam cz_payload_t KEPT = kept_bits();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unpack
    always_comb begin
      in_link[p] = cz_link_t'(i_links[p]);
      in_link[p].flit.payload &= KEPT;
    end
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
      .i_usable    (i_usable),
      .i_nbr_pf    (i_nbr_pf)
  );

  // Link protocol state per port and VC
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
          out_packet_r[p][v] <= 1'b0;
        end else begin
          up_credits_r[p][v] <= up_credits_r[p][v] - count_t'(sent) + count_t'(credited);
          down_fill_r[p][v]  <= down_fill_r[p][v] + count_t'(received) - count_t'(freed);
          if (sent) begin
            in_packet_r[p][v] <= !in_link[p].flit.tail;
          end
          if (received) begin
            out_packet_r[p][v] <= !out_link[p].flit.tail;
          end
        end
      end
    end
  end

  // Router state the properties read
  count_t vc_count   [NUM_PORTS][NUM_VC];
  logic   vc_read    [NUM_PORTS][NUM_VC];
  logic   vc_write   [NUM_PORTS][NUM_VC];
  logic   credit_in  [NUM_PORTS][NUM_VC];
  logic   spend      [NUM_PORTS][NUM_VC];
  count_t credits    [NUM_PORTS][NUM_VC];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_probe
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      assign vc_count[p][v] = u_dut.g_input[p].u_input.count_r[v];
      assign vc_read[p][v] = u_dut.g_input[p].u_input.read[v];
      assign vc_write[p][v] = u_dut.g_input[p].u_input.write[v];
      assign credit_in[p][v] = u_dut.g_output[p].u_output.credit_in[v];
      assign spend[p][v] = u_dut.g_output[p].u_output.spend[v];
      assign credits[p][v] = u_dut.g_output[p].u_output.credits_r[v];
    end
  end

  // Tracked flits
  logic               a_in_r;
  logic               a_out_r;
  logic               b_in_r;
  logic               b_out_r;
  logic               after_a_r;
  cz_port_e           a_port_r;
  logic [VC_W-1:0]    a_vc_r;
  logic               a_head_r;
  logic               a_tail_r;
  cz_node_t           a_dst_r;
  logic [VC_W-1:0]    a_out_vc_r;
  cz_port_e           a_out_port_r;
  logic [2:0]         a_pos_r;
  logic [2:0]         b_pos_r;
  logic               a_buf_r;
  logic               a_read_r;
  logic               b_buf_r;
  logic               b_read_r;
  logic               between_r;

  mark_t    [NUM_PORTS-1:0] in_mark;
  mark_t    [NUM_PORTS-1:0] out_mark;
  logic                     a_enters;
  logic                     b_enters;
  logic                     a_vc_write;
  logic                     a_vc_read;
  logic     [NUM_PORTS-1:0] a_seen;
  logic     [NUM_PORTS-1:0] b_seen;
  cz_port_e                 a_seen_port;
  logic     [VC_W-1:0]      a_seen_vc;

  always_comb begin
    a_enters = 1'b0;
    b_enters = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      in_mark[p]  = mark_t'(in_link[p].flit.payload[1:0]);
      out_mark[p] = mark_t'(out_link[p].flit.payload[1:0]);
      a_seen[p]   = out_link[p].valid && out_mark[p] == MARK_A;
      b_seen[p]   = out_link[p].valid && out_mark[p] == MARK_B;
      if (in_link[p].valid && in_mark[p] == MARK_A) a_enters = 1'b1;
      if (in_link[p].valid && in_mark[p] == MARK_B) b_enters = 1'b1;
    end
    a_seen_port = PORT_LOCAL;
    a_seen_vc = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (a_seen[p]) begin
        a_seen_port = cz_port_e'(p);
        a_seen_vc = out_link[p].vc;
      end
    end
  end

  // Writes and reads of A's input VC
  always_comb begin
    a_vc_write = 1'b0;
    a_vc_read  = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (cz_port_e'(p) == a_port_r) begin
        a_vc_write = in_link[p].valid && in_link[p].vc == a_vc_r;
        a_vc_read  = u_dut.sa_in_grant[p] && VC_W'(u_dut.sa_in_vc[p]) == a_vc_r;
      end
    end
  end

  // Position of A and B in their input VC, counted from the front
  logic [2:0] a_vc_count;

  always_comb begin
    a_vc_count = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        if (cz_port_e'(p) == a_port_r && a_vc_r == VC_W'(v)) begin
          a_vc_count = 3'(vc_count[p][v]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_in_r <= 1'b0;
      a_out_r <= 1'b0;
      b_in_r <= 1'b0;
      b_out_r <= 1'b0;
      after_a_r <= 1'b0;
      a_pos_r <= '0;
      b_pos_r <= '0;
      between_r <= 1'b0;
      a_port_r <= PORT_LOCAL;
      a_vc_r <= '0;
      a_head_r <= 1'b0;
      a_tail_r <= 1'b0;
      a_dst_r <= '0;
      a_out_vc_r <= '0;
      a_out_port_r <= PORT_LOCAL;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (in_link[p].valid && in_mark[p] == MARK_A) begin
          a_in_r <= 1'b1;
          after_a_r <= 1'b1;
          a_port_r <= cz_port_e'(p);
          a_vc_r <= in_link[p].vc;
          a_head_r <= in_link[p].flit.head;
          a_tail_r <= in_link[p].flit.tail;
          a_dst_r <= cz_hdr_dst(in_link[p].flit.payload);
          a_pos_r <= 3'(vc_count[p][in_link[p].vc[VC_IDX_W-1:0]])
              - 3'(vc_read[p][in_link[p].vc[VC_IDX_W-1:0]]);
        end
      end
      if (a_buf_r && a_vc_read) begin
        a_pos_r <= a_pos_r - 1'b1;
      end
      if (b_enters) begin
        b_in_r <= 1'b1;
        b_pos_r <= a_vc_count - 3'(a_vc_read);
      end else if (b_buf_r && a_vc_read) begin
        b_pos_r <= b_pos_r - 1'b1;
      end
      // B must be the next flit after A on A's input VC
      if (after_a_r && a_vc_write) begin
        after_a_r <= 1'b0;
      end
      if (a_seen != '0) begin
        a_out_r <= 1'b1;
        a_out_vc_r <= a_seen_vc;
        a_out_port_r <= a_seen_port;
        between_r <= 1'b1;
      end
      if (b_seen != '0) begin
        b_out_r <= 1'b1;
        between_r <= 1'b0;
      end
      if (between_r) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (out_link[p].valid && cz_port_e'(p) == a_out_port_r && out_link[p].vc == a_out_vc_r
              && out_mark[p] != MARK_B) begin
            between_r <= 1'b0;
          end
        end
      end
    end
  end

  // Legal stimulus
  logic [NUM_PORTS-1:0] a_marked;

  always_comb begin
    o_env_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      a_marked[p] = in_link[p].valid && in_mark[p] == MARK_A;
    end
    if ((a_marked & (a_marked - 1'b1)) != '0) o_env_ok = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (in_link[p].valid) begin
        if (32'(in_link[p].vc) >= NUM_VC) begin
          o_env_ok = 1'b0;
        end else if (up_credits_r[p][in_link[p].vc[VC_IDX_W-1:0]] == '0
                     || in_link[p].flit.head == in_packet_r[p][in_link[p].vc[VC_IDX_W-1:0]]) begin
          o_env_ok = 1'b0;
        end
        // Destinations inside the mesh, route field clear as a sender leaves it
        if (in_link[p].flit.head) begin
          if (32'(cz_hdr_dst(in_link[p].flit.payload).x) >= K
              || 32'(cz_hdr_dst(in_link[p].flit.payload).y) >= K
              || cz_hdr_route(in_link[p].flit.payload) != '0) begin
            o_env_ok = 1'b0;
          end
        end
        // Markers: A once, B once as the flit right after A on its input VC
        if (in_mark[p] == 2'b11) o_env_ok = 1'b0;
        if (in_mark[p] == MARK_A && a_in_r) o_env_ok = 1'b0;
        if (in_mark[p] == MARK_B && (!after_a_r || b_in_r || cz_port_e'(p) != a_port_r
                                     || in_link[p].vc != a_vc_r)) begin
          o_env_ok = 1'b0;
        end
      end else if (in_link[p].flit.payload[1:0] != '0) begin
        o_env_ok = 1'b0;
      end
      if (out_credit[p].valid) begin
        if (32'(out_credit[p].vc) >= NUM_VC || down_fill_r[p][out_credit[p].vc[VC_IDX_W-1:0]] == '0) begin
          o_env_ok = 1'b0;
        end
      end
    end
  end

  // Properties
  // 0 credits never overflow, 1 no write into a full input VC
  logic credit_ok;
  logic fill_ok;

  always_comb begin
    credit_ok = 1'b1;
    fill_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        if (credit_in[p][v] && credits[p][v] == 2'(VC_DEPTH) && !spend[p][v]) begin
          credit_ok = 1'b0;
        end
        if (vc_write[p][v] && vc_count[p][v] == 2'(VC_DEPTH)) begin
          fill_ok = 1'b0;
        end
      end
    end
  end

  // 2 every head leaves on a productive port, 3 on a Y port on its ybit VC,
  // 4 packets never interleave on an output VC
  logic productive_ok;
  logic ybit_ok;
  logic packet_ok;

  always_comb begin
    productive_ok = 1'b1;
    ybit_ok = 1'b1;
    packet_ok = 1'b1;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      if (out_link[o].valid) begin
        if (out_link[o].flit.head) begin
          if (!cz_productive(NODE, cz_hdr_dst(out_link[o].flit.payload), cz_port_e'(o))) begin
            productive_ok = 1'b0;
          end
          if (cz_is_y_port(cz_port_e'(o))
              && out_link[o].vc[0] != cz_hdr_ybit(out_link[o].flit.payload)) begin
            ybit_ok = 1'b0;
          end
        end
        if (32'(out_link[o].vc) >= NUM_VC
            || out_link[o].flit.head == out_packet_r[o][out_link[o].vc[VC_IDX_W-1:0]]) begin
          packet_ok = 1'b0;
        end
      end
    end
  end

  // 5 A leaves at most once and in one place, with its head, tail, class
  // and destination, 6 likewise B, never before A
  logic a_ok;
  logic b_ok;

  always_comb begin
    a_ok = 1'b1;
    b_ok = 1'b1;
    if (a_seen != '0) begin
      if (!a_in_r || a_out_r || (a_seen & (a_seen - 1'b1)) != '0) a_ok = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (a_seen[o]) begin
          if (out_link[o].flit.head != a_head_r || out_link[o].flit.tail != a_tail_r) a_ok = 1'b0;
          if (a_head_r && cz_hdr_dst(out_link[o].flit.payload) != a_dst_r) a_ok = 1'b0;
          if (NUM_VC > 2 && out_link[o].vc[1] != a_vc_r[1]) a_ok = 1'b0;
        end
      end
    end
    if (b_seen != '0) begin
      if (!b_in_r || b_out_r || !a_out_r || (b_seen & (b_seen - 1'b1)) != '0) b_ok = 1'b0;
    end
  end

  // 7 A and B stay in their input VC, in order, until A is read at the front
  // 8 A is on an output link exactly in the cycle after that read
  logic hold_ok;
  logic follow_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_buf_r  <= 1'b0;
      a_read_r <= 1'b0;
      b_buf_r  <= 1'b0;
      b_read_r <= 1'b0;
    end else begin
      b_read_r <= b_buf_r && b_pos_r == '0 && a_vc_read;
      if (b_enters) begin
        b_buf_r <= 1'b1;
      end else if (b_buf_r && b_pos_r == '0 && a_vc_read) begin
        b_buf_r <= 1'b0;
      end
      a_read_r <= a_buf_r && a_pos_r == '0 && a_vc_read;
      if (a_enters) begin
        a_buf_r <= 1'b1;
      end else if (a_buf_r && a_pos_r == '0 && a_vc_read) begin
        a_buf_r <= 1'b0;
      end
    end
  end

  always_comb begin
    hold_ok = 1'b1;
    if (a_buf_r && a_pos_r >= a_vc_count) hold_ok = 1'b0;
    if (b_buf_r && a_buf_r && b_pos_r != a_pos_r + 1'b1) hold_ok = 1'b0;
    if (b_buf_r && b_pos_r >= a_vc_count) hold_ok = 1'b0;
  end

  assign follow_ok = a_read_r == (a_seen != '0) && b_read_r == (b_seen != '0);

  // 9 inside a packet, B follows A on A's output VC with nothing between
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    if (b_seen != '0 && !a_tail_r) begin
      if (!between_r) order_ok = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (b_seen[o] && (cz_port_e'(o) != a_out_port_r || out_link[o].vc != a_out_vc_r)) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // 10 an input VC with a flit and a credit wins within the bound: the
  // switch for a packet that holds its output VC or is a single flit, the
  // VC allocator for a multi-flit head
  wait_t wait_r[NUM_PORTS][NUM_VC];
  logic  grant_ok;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wait

    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      logic ready;
      logic granted;

      assign ready = u_dut.status[p][v].active
          ? u_dut.status[p][v].has_flit && u_dut.g_request[p].g_vc[v].held_credit
          : u_dut.g_request[p].g_vc[v].waiting;
      assign granted = u_dut.sa_in_grant[p] && u_dut.sa_in_vc[p] == VC_IDX_W'(v)
          || u_dut.va_grant[p] && u_dut.va_vc[p] == VC_IDX_W'(v);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !ready || granted) begin
          wait_r[p][v] <= '0;
        end else if (wait_r[p][v] != '1) begin
          wait_r[p][v] <= wait_r[p][v] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    grant_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        if (32'(wait_r[p][v]) >= (cz_port_e'(p) == PORT_LOCAL ? ENTRY_BOUND : GRANT_BOUND)) begin
          grant_ok = 1'b0;
        end
      end
    end
  end

  // Invariants of the grant bound
  // A VC that is ready in its turn is granted, so its wait and the cycles
  // until its next turn add up to less than one turn. A local VC in the
  // switch allocator counts its wait in the router's own entry counter, and
  // its turns count only once that counter has run out.
  localparam int unsigned TURN = NUM_PORTS * NUM_VC;
  localparam int unsigned ENTRY_WAIT = 15;

  function automatic int unsigned turn_distance(input int unsigned port_phase,
                                                input int unsigned vc_phase, input int unsigned p,
                                                input int unsigned v);
    for (int unsigned k = 0; k < TURN; k++) begin
      if ((port_phase + k) % NUM_PORTS == p && (vc_phase + k) % NUM_VC == v) return k;
    end
    return TURN;
  endfunction

  logic [NUM_PORTS-1:0][NUM_VC-1:0] grant_inv;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_grant_inv
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      int unsigned distance;
      int unsigned waited;
      logic        switch_mode;

      always_comb begin
        distance = TURN;
        for (int unsigned a = 0; a < NUM_PORTS; a++) begin
          for (int unsigned b = 0; b < NUM_VC; b++) begin
            if (32'(u_dut.port_phase_r) == a && 32'(u_dut.vc_phase_r) == b) begin
              distance = turn_distance(a, b, p, v);
            end
          end
        end
      end

      assign waited = 32'(wait_r[p][v]);
      assign switch_mode = u_dut.status[p][v].active || u_dut.status[p][v].tail;

      if (cz_port_e'(p) == PORT_LOCAL) begin : g_local
        int unsigned entry_wait;
        logic        entry_due;
        logic        ready;
        logic        granted;
        int unsigned due_wait_r;

        assign entry_wait = 32'(u_dut.g_request[p].g_vc[v].g_entry.entry_wait_r);
        assign entry_due = entry_wait == ENTRY_WAIT;
        assign ready = u_dut.status[p][v].active
            ? u_dut.status[p][v].has_flit && u_dut.g_request[p].g_vc[v].held_credit
            : u_dut.g_request[p].g_vc[v].waiting;
        assign granted = u_dut.sa_in_grant[p] && u_dut.sa_in_vc[p] == VC_IDX_W'(v)
            || u_dut.va_grant[p] && u_dut.va_vc[p] == VC_IDX_W'(v);

        // Ready cycles in a row since the entry counter ran out. The router's
        // counter also counts bids from before the last cycle the VC was not
        // ready, so only this count gives the VC's place in its turns.
        always_ff @(posedge i_clk) begin
          if (!i_rst_n || !ready || granted) begin
            due_wait_r <= 0;
          end else if (entry_due && due_wait_r < TURN) begin
            due_wait_r <= due_wait_r + 1;
          end
        end

        always_comb begin
          grant_inv[p][v] = 1'b1;
          if (entry_wait != 0) begin
            if (!switch_mode || !u_dut.status[p][v].has_flit || !u_dut.status[p][v].head) begin
              grant_inv[p][v] = 1'b0;
            end
          end
          if (waited != 0 && !u_dut.status[p][v].has_flit) grant_inv[p][v] = 1'b0;
          if (due_wait_r > waited || due_wait_r != 0 && !entry_due) grant_inv[p][v] = 1'b0;
          if (switch_mode && u_dut.status[p][v].head) begin
            if (waited > due_wait_r + entry_wait) grant_inv[p][v] = 1'b0;
            if (due_wait_r + distance >= TURN) grant_inv[p][v] = 1'b0;
          end else if (waited != 0 && waited + distance >= TURN) begin
            grant_inv[p][v] = 1'b0;
          end
        end
      end else begin : g_mesh
        always_comb begin
          grant_inv[p][v] = 1'b1;
          if (waited != 0 && !u_dut.status[p][v].has_flit) grant_inv[p][v] = 1'b0;
          if (waited + distance >= TURN) grant_inv[p][v] = 1'b0;
        end
      end
    end
  end

  assign o_grant_inv_ok = &grant_inv && 32'(u_dut.port_phase_r) < NUM_PORTS;

  // Invariants for induction
  // They hold in every state that reset leads to, and the k-induction tasks
  // assert them beside the properties so that the induction step starts
  // only from such states. Each ties the harness's own counters, flags and
  // marker positions to the router's buffers, credits and held VCs.
  cz_flit_t            vc_slot     [NUM_PORTS][NUM_VC][VC_DEPTH];
  logic     [1:0]      vc_rd       [NUM_PORTS][NUM_VC];
  logic                vc_active   [NUM_PORTS][NUM_VC];
  cz_port_e            vc_out_port [NUM_PORTS][NUM_VC];
  logic     [VC_W-1:0] vc_held_vc  [NUM_PORTS][NUM_VC];
  logic                held        [NUM_PORTS][NUM_VC];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_state
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      assign vc_rd[p][v] = u_dut.g_input[p].u_input.rd_ptr_r[v];
      assign vc_active[p][v] = u_dut.g_input[p].u_input.active_r[v];
      assign vc_out_port[p][v] = u_dut.g_input[p].u_input.out_port_r[v];
      assign vc_held_vc[p][v] = VC_W'(u_dut.g_request[p].g_vc[v].held_vc);
      assign held[p][v] = u_dut.g_output[p].u_output.held_r[v];
      for (genvar s = 0; s < VC_DEPTH; s++) begin : g_slot
        assign vc_slot[p][v][s] = u_dut.g_input[p].u_input.slots_r[v][s];
      end
    end
  end

  // Round-robin pointers of the five-way arbiters inside their range
  logic [NUM_PORTS-1:0] sa_ptr_ok;
  logic [NUM_PORTS-1:0][NUM_VC-1:0] va_ptr_ok;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_ptr
    assign sa_ptr_ok[o] = 32'(u_dut.u_salloc.g_out[o].u_arb.ptr_r) < NUM_PORTS;
    for (genvar u = 0; u < NUM_VC; u++) begin : g_vc
      assign va_ptr_ok[o][u] = 32'(u_dut.u_valloc.g_out_port[o].g_out_vc[u].u_arb.ptr_r) < NUM_PORTS;
    end
  end

  // Flit at a position of an input VC, counted from the front
  function automatic cz_flit_t flit_at(input cz_flit_t slots[VC_DEPTH], input logic [1:0] rd,
                                       input int unsigned pos);
    int unsigned index;
    index = 32'(rd) + pos;
    if (index >= VC_DEPTH) index = index - VC_DEPTH;
    return slots[index];
  endfunction

  // Whether the downstream buffer of an output VC is inside a packet, with
  // the flit in the link register counted
  function automatic logic open_at(input cz_link_t link, input logic out_open,
                                   input logic [VC_W-1:0] vc);
    return link.valid && link.vc == vc ? !link.flit.tail : out_open;
  endfunction

  logic [9:0] inv;

  always_comb begin
    inv = '1;

    // Input VCs
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        automatic int unsigned count = 32'(vc_count[p][v]);
        automatic logic pending = in_credit[p].valid && in_credit[p].vc == VC_W'(v);
        automatic logic here = a_port_r == cz_port_e'(p) && a_vc_r == VC_W'(v);
        automatic cz_flit_t front = flit_at(vc_slot[p][v], vc_rd[p][v], 0);

        if (vc_rd[p][v] >= 2'(VC_DEPTH) || count > VC_DEPTH) inv[0] = 1'b0;
        if (32'(up_credits_r[p][v]) + count + 32'(pending) != VC_DEPTH) inv[0] = 1'b0;

        for (int unsigned k = 0; k < VC_DEPTH; k++) begin
          automatic cz_flit_t flit = flit_at(vc_slot[p][v], vc_rd[p][v], k);
          automatic cz_route_t route = cz_hdr_route(flit.payload);
          automatic cz_node_t dst = cz_hdr_dst(flit.payload);
          automatic mark_t mark = mark_t'(flit.payload[1:0]);
          automatic logic is_a = a_buf_r && here && 32'(a_pos_r) == k;
          automatic logic is_b = b_buf_r && here && 32'(b_pos_r) == k;
          if (k < count) begin
            if (k + 1 < count && flit.tail != flit_at(vc_slot[p][v], vc_rd[p][v], k + 1).head) begin
              inv[1] = 1'b0;
            end
            if (k + 1 == count && flit.tail == in_packet_r[p][v]) inv[1] = 1'b0;
            if (flit.head && (32'(route.pref) >= NUM_PORTS || 32'(route.alt) >= NUM_PORTS
                              || !cz_productive(NODE, dst, route.pref)
                              || !cz_productive(NODE, dst, route.alt))) begin
              inv[2] = 1'b0;
            end
            if (mark == 2'b11 || (mark == MARK_A) != is_a || (mark == MARK_B) != is_b) begin
              inv[3] = 1'b0;
            end
            if (is_a && (flit.head != a_head_r || flit.tail != a_tail_r
                         || a_head_r && dst != a_dst_r)) begin
              inv[3] = 1'b0;
            end
          end
        end

        if (count == 0 && in_packet_r[p][v] != vc_active[p][v]) inv[1] = 1'b0;
        if (count != 0 && !vc_active[p][v] && !front.head) inv[1] = 1'b0;

        // A held output VC is open exactly once the holder's head has left
        if (vc_active[p][v]) begin
          automatic cz_port_e o = vc_out_port[p][v];
          automatic logic [VC_W-1:0] u = vc_held_vc[p][v];
          automatic logic head_left = !(count != 0 && front.head);
          if (count != 0 && front.head && front.tail) inv[4] = 1'b0;
          if (32'(o) >= NUM_PORTS || !held[o][u[VC_IDX_W-1:0]]) inv[4] = 1'b0;
          if (open_at(out_link[o], out_packet_r[o][u[VC_IDX_W-1:0]], u) != head_left) begin
            inv[4] = 1'b0;
          end
          if (!head_left && (!cz_productive(NODE, cz_hdr_dst(front.payload), o)
                             || cz_is_y_port(o) && u[0] != cz_hdr_ybit(front.payload))) begin
            inv[4] = 1'b0;
          end
        end
      end
    end

    if (!(&sa_ptr_ok) || !(&va_ptr_ok) || 32'(u_dut.port_phase_r) >= NUM_PORTS) inv[5] = 1'b0;

    // Output VCs and their holders
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      if (out_link[o].valid && 32'(out_link[o].vc) >= NUM_VC) inv[5] = 1'b0;
      for (int unsigned u = 0; u < NUM_VC; u++) begin
        automatic int unsigned holders = 0;
        automatic logic in_link = out_link[o].valid && out_link[o].vc == VC_W'(u);
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          for (int unsigned v = 0; v < NUM_VC; v++) begin
            if (vc_active[p][v] && vc_out_port[p][v] == cz_port_e'(o)
                && vc_held_vc[p][v] == VC_W'(u)) begin
              holders++;
            end
          end
        end
        if (holders > 1 || (holders == 1) != held[o][u]) inv[5] = 1'b0;
        if (open_at(out_link[o], out_packet_r[o][u], VC_W'(u)) && !held[o][u]) inv[6] = 1'b0;
        if (32'(credits[o][u]) + 32'(down_fill_r[o][u]) + 32'(in_link) != VC_DEPTH) inv[7] = 1'b0;
      end
    end

    // Tracked flits
    if (!a_in_r && (after_a_r || a_buf_r || a_read_r || a_out_r || b_in_r)) inv[8] = 1'b0;
    if (a_in_r && !a_out_r && a_buf_r == a_read_r) inv[8] = 1'b0;
    if (a_out_r && (a_buf_r || a_read_r)) inv[8] = 1'b0;
    if (!b_in_r && (b_buf_r || b_read_r || b_out_r)) inv[8] = 1'b0;
    if (b_in_r && !b_out_r && b_buf_r == b_read_r) inv[8] = 1'b0;
    if (b_out_r && (b_buf_r || b_read_r || !a_out_r)) inv[8] = 1'b0;
    if (b_read_r && !a_out_r) inv[8] = 1'b0;
    if (b_buf_r && !a_buf_r && b_pos_r != '0) inv[8] = 1'b0;
    if (after_a_r && (b_in_r || (a_buf_r ? a_pos_r + 1'b1 != a_vc_count : a_vc_count != '0))) begin
      inv[8] = 1'b0;
    end
    if (between_r && (!a_out_r || b_out_r)) inv[8] = 1'b0;
    if (a_in_r && (32'(a_vc_r) >= NUM_VC || 32'(a_port_r) >= NUM_PORTS)) inv[8] = 1'b0;
    if (a_out_r && (32'(a_out_vc_r) >= NUM_VC || 32'(a_out_port_r) >= NUM_PORTS)) inv[8] = 1'b0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      if (between_r && !a_tail_r && (after_a_r || b_in_r) && cz_port_e'(o) == a_out_port_r
          && out_link[o].valid
          && out_link[o].vc == a_out_vc_r && out_mark[o] != MARK_B) begin
        inv[9] = 1'b0;
      end
    end

    // Inside a packet, A's input VC keeps A's output VC until B has left
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        if (a_port_r == cz_port_e'(p) && a_vc_r == VC_W'(v) && !a_tail_r) begin
          if (a_out_r && !b_out_r && (after_a_r || b_in_r) && !between_r) inv[9] = 1'b0;
          if (a_out_r && (after_a_r || b_buf_r)
              && (!vc_active[p][v] || vc_out_port[p][v] != a_out_port_r
                  || vc_held_vc[p][v] != a_out_vc_r)) begin
            inv[9] = 1'b0;
          end
          if (a_read_r && (!vc_active[p][v] || !a_seen[vc_out_port[p][v]]
                           || out_link[vc_out_port[p][v]].vc != vc_held_vc[p][v])) begin
            inv[9] = 1'b0;
          end
        end
      end
    end
  end

  assign o_inv_ok = inv;

  assign o_ok = {
    grant_ok, order_ok, follow_ok, hold_ok, b_ok, a_ok, packet_ok, ybit_ok, productive_ok, fill_ok,
    credit_ok
  };

endmodule

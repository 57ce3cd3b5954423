// K by K mesh of cz_reach instances checked against path existence. The
// expected bits come from enumerating every minimal path of every pair, not
// from a wave, so the check does not share the design's recursion.
module cz_reach_fv #(
    parameter int unsigned K = 3
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_wave_start,
    input logic [              K*K-1:0] i_alive,
    input logic [              K*K-1:0] i_fault_h,
    input logic [              K*K-1:0] i_fault_v,
    input logic [cz_pkg::MAX_NODES-1:0] i_live,
    input logic [cz_pkg::MAX_NODES-1:0] i_junk      [K*K][4]
);

  import cz_pkg::*;

  localparam int unsigned TILES = K * K;
  localparam int unsigned ROUNDS = 2 * (K - 1);
  localparam int unsigned ROUND_W = $clog2(ROUNDS + 1);
  localparam int unsigned MAX_ORDER = 1 << ROUNDS;

  typedef logic [ROUND_W-1:0] round_t;

  // Mesh helpers
  function automatic int unsigned node_of(input int unsigned t);
    return 8 * (t / K) + (t % K);
  endfunction

  function automatic int unsigned distance(input int unsigned a, input int unsigned b);
    int unsigned ax, ay, bx, by;
    ax = a % K;
    ay = a / K;
    bx = b % K;
    by = b / K;
    return (ax > bx ? ax - bx : bx - ax) + (ay > by ? ay - by : by - ay);
  endfunction

  // Tile one step away in a direction, or TILES off the edge
  function automatic int unsigned neighbour(input int unsigned t, input int unsigned dir);
    int unsigned x, y;
    x = t % K;
    y = t / K;
    unique case (dir)
      DIR_NORTH: return y == 0 ? TILES : t - K;
      DIR_EAST:  return x == K - 1 ? TILES : t + 1;
      DIR_SOUTH: return y == K - 1 ? TILES : t + K;
      default:   return x == 0 ? TILES : t - 1;
    endcase
  endfunction

  // Link from t in a direction, as the register block rates it
  function automatic logic good(input logic [TILES-1:0] alive, input logic [TILES-1:0] fault_h,
                                input logic [TILES-1:0] fault_v, input int unsigned t,
                                input int unsigned dir);
    int unsigned n;
    logic failed;
    n = neighbour(t, dir);
    if (n == TILES) begin
      return 1'b0;
    end
    unique case (dir)
      DIR_NORTH: failed = fault_v[n];
      DIR_EAST:  failed = fault_h[t];
      DIR_SOUTH: failed = fault_v[t];
      default:   failed = fault_h[n];
    endcase
    return alive[t] && alive[n] && !failed;
  endfunction

  // Whether some minimal path from s to d has every link good. Bit i of an
  // order says whether step i moves along X.
  function automatic logic path_exists(
      input logic [TILES-1:0] alive, input logic [TILES-1:0] fault_h,
      input logic [TILES-1:0] fault_v, input int unsigned s, input int unsigned d);
    int unsigned steps_x, steps_y, x_dir, y_dir;
    logic found;
    steps_x = (s % K > d % K) ? s % K - d % K : d % K - s % K;
    steps_y = (s / K > d / K) ? s / K - d / K : d / K - s / K;
    x_dir   = (d % K > s % K) ? DIR_EAST : DIR_WEST;
    y_dir   = (d / K > s / K) ? DIR_SOUTH : DIR_NORTH;
    found   = 1'b0;
    for (int unsigned order = 0; order < MAX_ORDER; order++) begin
      int unsigned at;
      logic ok;
      if ($countones(order) == steps_x && (order >> (steps_x + steps_y)) == 0) begin
        at = s;
        ok = alive[s];
        for (int unsigned step = 0; step < steps_x + steps_y; step++) begin
          int unsigned dir;
          dir = order[step] ? x_dir : y_dir;
          ok  = ok && good(alive, fault_h, fault_v, at, dir);
          at  = neighbour(at, dir);
        end
        found = found || ok;
      end
    end
    return found;
  endfunction

  // Link records
  cz_tile_links_t links[TILES];

  always_comb begin
    for (int unsigned t = 0; t < TILES; t++) begin
      links[t] = '0;
      links[t].alive = i_alive[t];
      for (int unsigned dir = 0; dir < 4; dir++) begin
        links[t].link_good[dir] = good(i_alive, i_fault_h, i_fault_v, t, dir);
        if (neighbour(t, dir) != TILES && !links[t].link_good[dir]) begin
          links[t].pf = i_alive[t];
        end
      end
    end
    for (int unsigned t = 0; t < TILES; t++) begin
      for (int unsigned dir = 0; dir < 4; dir++) begin
        if (neighbour(t, dir) != TILES) begin
          links[t].nbr_pf[dir] = links[neighbour(t, dir)].pf;
        end
      end
    end
  end

  // Expected path existence by tile pair
  logic [TILES-1:0] exists[TILES];

  always_comb begin
    for (int unsigned s = 0; s < TILES; s++) begin
      for (int unsigned d = 0; d < TILES; d++) begin
        exists[s][d] = path_exists(i_alive, i_fault_h, i_fault_v, s, d);
      end
    end
  end

  // Wave progress as the harness counts it
  logic   waved_r;
  round_t rounds_r;
  logic   running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waved_r  <= 1'b0;
      rounds_r <= '0;
    end else if (i_wave_start) begin
      waved_r  <= 1'b1;
      rounds_r <= '0;
    end else if (running) begin
      rounds_r <= rounds_r + 1'b1;
    end
  end

  assign running = waved_r && 32'(rounds_r) < ROUNDS;

  // Mesh
  logic [MAX_NODES-1:0]      reach    [TILES];
  logic [MAX_NODES-1:0][1:0] usable   [TILES];
  logic                      busy     [TILES];
  logic [MAX_NODES-1:0]      unreach  [TILES];
  logic [MAX_NODES-1:0]      nbr_reach[TILES] [4];

  for (genvar t = 0; t < TILES; t++) begin : g_tile
    localparam cz_node_t NODE = cz_node_t'(node_of(t));

    // A link that is not good carries junk
    for (genvar dir = 0; dir < 4; dir++) begin : g_dir
      localparam int unsigned NBR = neighbour(t, dir);
      if (NBR == TILES) begin : g_edge
        assign nbr_reach[t][dir] = i_junk[t][dir];
      end else begin : g_link
        assign nbr_reach[t][dir] = links[t].link_good[dir] ? reach[NBR] : i_junk[t][dir];
      end
    end

    cz_reach #(
        .K(K)
    ) u_reach (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_node      (NODE),
        .i_links     (links[t]),
        .i_live      (i_live),
        .i_wave_start(i_wave_start),
        .i_nbr_reach (nbr_reach[t]),
        .o_reach     (reach[t]),
        .o_usable    (usable[t]),
        .o_busy      (busy[t]),
        .o_unreach   (unreach[t])
    );

    // Expected table
    // Before any wave it is the fault-free answer. During a wave, after r
    // rounds, a bit is set for the pairs whose path is at most r long. Once
    // the wave has run 2(K-1) rounds that is every pair with a path.
    logic [MAX_NODES-1:0]      reach_exp;
    logic [MAX_NODES-1:0][1:0] usable_exp;
    logic [MAX_NODES-1:0]      unreach_exp;

    always_comb begin
      reach_exp   = '0;
      usable_exp  = '0;
      unreach_exp = '0;
      for (int unsigned d = 0; d < TILES; d++) begin
        int unsigned x_dir, y_dir, x_nbr, y_nbr;
        logic x_productive, y_productive;
        x_productive = d % K != t % K;
        y_productive = d / K != t / K;
        x_dir = (d % K > t % K) ? DIR_EAST : DIR_WEST;
        y_dir = (d / K > t / K) ? DIR_SOUTH : DIR_NORTH;
        x_nbr = neighbour(t, x_dir);
        y_nbr = neighbour(t, y_dir);
        if (!waved_r) begin
          reach_exp[node_of(d)]  = 1'b1;
          usable_exp[node_of(d)] = {y_productive, x_productive};
        end else begin
          reach_exp[node_of(d)] = exists[t][d] && distance(t, d) <= 32'(rounds_r);
          if (x_productive && x_nbr != TILES) begin
            usable_exp[node_of(d)][0] = good(i_alive, i_fault_h, i_fault_v, t, x_dir) &&
                exists[x_nbr][d] && distance(x_nbr, d) < 32'(rounds_r);
          end
          if (y_productive && y_nbr != TILES) begin
            usable_exp[node_of(d)][1] = good(i_alive, i_fault_h, i_fault_v, t, y_dir) &&
                exists[y_nbr][d] && distance(y_nbr, d) < 32'(rounds_r);
          end
        end
        unreach_exp[node_of(d)] = i_alive[t] && waved_r && !running && i_live[node_of(d)] &&
            !exists[t][d];
      end
    end

    // Properties
    a_reach :
    assert property (@(posedge i_clk) !i_rst_n || reach[t] == reach_exp);
    a_usable :
    assert property (@(posedge i_clk) !i_rst_n || usable[t] == usable_exp);
    a_busy :
    assert property (@(posedge i_clk) !i_rst_n || busy[t] == running);
    a_unreach :
    assert property (@(posedge i_clk) !i_rst_n || unreach[t] == unreach_exp);
  end

  // Settled table, the property the proof is for
  logic settled_ok;

  always_comb begin
    settled_ok = 1'b1;
    for (int unsigned t = 0; t < TILES; t++) begin
      for (int unsigned d = 0; d < TILES; d++) begin
        settled_ok = settled_ok && reach[t][node_of(d)] == exists[t][d];
      end
    end
  end

  a_settled :
  assert property (@(posedge i_clk) !i_rst_n || !waved_r || running || settled_ok);

  c_settled :
  cover property (@(posedge i_clk) i_rst_n && waved_r && !running);

endmodule

// Reachability wave and usable-port table of one tile. A start pulse clears
// the reach vector R to the own bit, and then every cycle each destination
// bit is recomputed from the four neighbours' registered vectors, masked with
// our own link-good bits. After 2(K-1) rounds R and the table hold exactly the
// ports from which a fault-free minimal path continues, and busy drops. All
// 64 destinations are computed in parallel.
module cz_reach #(
    parameter int unsigned K = 8
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  cz_pkg::cz_node_t                                    i_node,
    input  cz_pkg::cz_tile_links_t                              i_links,
    input  logic                   [cz_pkg::MAX_NODES-1:0]      i_live,
    input  logic                                                i_wave_start,
    input  logic                   [cz_pkg::MAX_NODES-1:0]      i_nbr_reach [4],
    output logic                   [cz_pkg::MAX_NODES-1:0]      o_reach,
    output logic                   [cz_pkg::MAX_NODES-1:0][1:0] o_usable,
    output logic                                                o_busy,
    output logic                   [cz_pkg::MAX_NODES-1:0]      o_unreach
);

  import cz_pkg::*;

  localparam int unsigned ROUNDS = 2 * (K - 1);
  localparam int unsigned ROUND_W = $clog2(ROUNDS + 1);
  localparam int unsigned USABLE_X = 0;
  localparam int unsigned USABLE_Y = 1;

  typedef logic [ROUND_W-1:0] round_t;

  // Nodes inside the K by K mesh.
  // It runs only at elaboration, so coverage leaves it out.
  /* verilator coverage_off */
  function automatic logic [MAX_NODES-1:0] mesh_nodes();
    logic [MAX_NODES-1:0] nodes;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      cz_node_t node;
      node = cz_node_t'(n);
      nodes[n] = 32'(node.x) < K && 32'(node.y) < K;
    end
    return nodes;
  endfunction
  /* verilator coverage_on */

  localparam logic [MAX_NODES-1:0] MESH_NODES = mesh_nodes();

  logic   [          3:0]      link_ok;
  logic   [MAX_NODES-1:0]      nbr_reach  [4];
  logic   [MAX_NODES-1:0]      own_bit;
  logic   [MAX_NODES-1:0][1:0] productive;
  logic   [MAX_NODES-1:0][1:0] usable_nxt;
  logic   [MAX_NODES-1:0]      reach_nxt;

  logic   [MAX_NODES-1:0]      reach_r;
  logic   [MAX_NODES-1:0][1:0] usable_r;
  logic                        busy_r;
  round_t                      round_r;

  // Receiver isolation
  // A dead neighbour or a failed link may drive anything, so every incoming
  // vector is masked with the link-good bit, and edge ports are masked
  // whatever the record says.
  always_comb begin
    link_ok[DIR_NORTH] = i_links.link_good[DIR_NORTH] && i_node.y != '0;
    link_ok[DIR_EAST] = i_links.link_good[DIR_EAST] && 32'(i_node.x) != K - 1;
    link_ok[DIR_SOUTH] = i_links.link_good[DIR_SOUTH] && 32'(i_node.y) != K - 1;
    link_ok[DIR_WEST] = i_links.link_good[DIR_WEST] && i_node.x != '0;
    link_ok = i_links.alive ? link_ok : '0;
    for (int unsigned dir = 0; dir < 4; dir++) begin
      nbr_reach[dir] = link_ok[dir] ? i_nbr_reach[dir] : '0;
    end
  end

  // One round for every destination
  always_comb begin
    for (int unsigned d = 0; d < MAX_NODES; d++) begin
      cz_node_t dst;
      logic east;
      logic west;
      logic south;
      logic north;

      dst = cz_node_t'(d);
      east = dst.x > i_node.x;
      west = dst.x < i_node.x;
      south = dst.y > i_node.y;
      north = dst.y < i_node.y;

      own_bit[d] = dst == i_node && i_links.alive;
      productive[d][USABLE_X] = (east || west) && MESH_NODES[d];
      productive[d][USABLE_Y] = (south || north) && MESH_NODES[d];

      usable_nxt[d][USABLE_X] = productive[d][USABLE_X]
          && (east ? nbr_reach[DIR_EAST][d] : nbr_reach[DIR_WEST][d]);
      usable_nxt[d][USABLE_Y] = productive[d][USABLE_Y]
          && (south ? nbr_reach[DIR_SOUTH][d] : nbr_reach[DIR_NORTH][d]);
      reach_nxt[d] = own_bit[d] || usable_nxt[d] != '0;
    end
  end

  // Wave control
  // Reset gives the fault-free answer, which is also what the reset fault map
  // yields, so traffic may flow before any wave. A start during a wave
  // restarts it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      round_r  <= '0;
      reach_r  <= MESH_NODES;
      usable_r <= productive;
    end else if (i_wave_start) begin
      busy_r   <= 1'b1;
      round_r  <= '0;
      reach_r  <= own_bit;
      usable_r <= '0;
    end else if (busy_r) begin
      busy_r   <= round_r != round_t'(ROUNDS - 1);
      round_r  <= round_r + 1'b1;
      reach_r  <= reach_nxt;
      usable_r <= usable_nxt;
    end
  end

  assign o_reach = reach_r;
  assign o_usable = usable_r;
  assign o_busy = busy_r;
  assign o_unreach = (busy_r || !i_links.alive) ? '0 : i_live & MESH_NODES & ~reach_r;

  // Assertions
  // The properties are single expressions so that the proof reads them too.
  // start_history_r shifts in the start pulses of the last ROUNDS cycles.

  logic           [   ROUNDS-1:0] start_history_r;
  logic           [MAX_NODES-1:0] reach_past_r;
  logic                           round_past_r;
  cz_tile_links_t                 links_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_history_r <= '0;
      round_past_r    <= 1'b0;
    end else begin
      start_history_r <= {start_history_r[ROUNDS-2:0], i_wave_start};
      round_past_r    <= busy_r && !i_wave_start;
    end
    reach_past_r <= reach_r;
    links_past_r <= i_links;
  end

  a_usable_productive :
  assert property (@(posedge i_clk) !i_rst_n || (usable_r & ~productive) == '0);
  a_busy_rounds :
  assert property (@(posedge i_clk) !i_rst_n || busy_r == (start_history_r != '0));
  a_round_range :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r || 32'(round_r) < ROUNDS);
  a_links_held :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r || i_links == links_past_r);
  a_reach_grows :
  assert property (@(posedge i_clk) !i_rst_n || !round_past_r || (reach_past_r & ~reach_r) == '0);
  a_reach_mesh :
  assert property (@(posedge i_clk) !i_rst_n || (reach_r & ~MESH_NODES) == '0);

endmodule

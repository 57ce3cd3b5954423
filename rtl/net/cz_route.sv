// Route computation for a head flit entering an input port. It finds the
// productive ports toward the destination and puts them in order of
// preference. With fault tolerance, ports that are not usable are dropped and
// the rest are ranked by the MinFT rules of M. Ahmed, V. Laxmi, M. S. Gaur,
// "Performance analysis of minimal path fault tolerant routing in NoC",
// Journal of Electronics (China) 28(4/5/6), 2011, section III.2. Ties, and
// every two-port case in the plain build, alternate on i_tie_flip.
module cz_route (
    input  cz_pkg::cz_node_t                                   i_node,
    input  cz_pkg::cz_node_t                                   i_dst,
    input  logic                  [cz_pkg::MAX_NODES-1:0][1:0] i_usable,
    input  logic                  [                  3:0]      i_nbr_pf,
    input  logic                                               i_tie_flip,
    output cz_rtr_pkg::cz_route_t                              o_route,
    output logic                                               o_tie,
    output logic                                               o_unroutable
);

  import cz_pkg::*;

  logic     east;
  logic     west;
  logic     south;
  logic     north;
  logic     x_productive;
  logic     y_productive;
  cz_port_e x_port;
  cz_port_e y_port;
  logic     x_ok;
  logic     y_ok;
  logic     x_first;

  // Productive directions
  assign east = i_dst.x > i_node.x;
  assign west = i_dst.x < i_node.x;
  assign south = i_dst.y > i_node.y;
  assign north = i_dst.y < i_node.y;
  assign x_productive = east || west;
  assign y_productive = south || north;
  assign x_port = east ? PORT_EAST : PORT_WEST;
  assign y_port = south ? PORT_SOUTH : PORT_NORTH;

`ifndef CZ_NO_FT

  logic [1:0] usable;
  cz_coord_t x_next;
  cz_coord_t y_next;
  logic [1:0] x_rank;
  logic [1:0] y_rank;

  // Usable-port gating
  assign usable = i_usable[i_dst];
  assign x_ok = x_productive && usable[0];
  assign y_ok = y_productive && usable[1];

  // MinFT rank, axis bit above PF bit, lower wins
  assign x_next = east ? i_node.x + 1'b1 : i_node.x - 1'b1;
  assign y_next = south ? i_node.y + 1'b1 : i_node.y - 1'b1;
  assign x_rank = {x_next == i_dst.x, i_nbr_pf[east?DIR_EAST : DIR_WEST]};
  assign y_rank = {y_next == i_dst.y, i_nbr_pf[south?DIR_SOUTH : DIR_NORTH]};

  assign o_tie = x_ok && y_ok && x_rank == y_rank;
  assign x_first = o_tie ? !i_tie_flip : x_rank < y_rank;
  assign o_unroutable = (x_productive || y_productive) && !x_ok && !y_ok;

`else

  logic unused_fault_inputs;

  assign unused_fault_inputs = ^{i_usable, i_nbr_pf};
  assign x_ok = x_productive;
  assign y_ok = y_productive;
  assign o_tie = x_ok && y_ok;
  assign x_first = !i_tie_flip;
  assign o_unroutable = 1'b0;

`endif

  // Preferred and fallback ports
  // An unroutable head keeps its ungated productive ports, so it still moves
  // and the router's assertion names it.
  always_comb begin
    o_route.pref = PORT_LOCAL;
    o_route.alt  = PORT_LOCAL;
    if (x_ok && y_ok) begin
      o_route.pref = x_first ? x_port : y_port;
      o_route.alt  = x_first ? y_port : x_port;
    end else if (x_ok) begin
      o_route.pref = x_port;
      o_route.alt  = x_port;
    end else if (y_ok) begin
      o_route.pref = y_port;
      o_route.alt  = y_port;
    end else if (x_productive) begin
      o_route.pref = x_port;
      o_route.alt  = y_productive ? y_port : x_port;
    end else if (y_productive) begin
      o_route.pref = y_port;
      o_route.alt  = y_port;
    end
  end

endmodule

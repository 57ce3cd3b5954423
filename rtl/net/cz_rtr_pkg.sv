// Router-private types and helpers.
package cz_rtr_pkg;

  // Route field of a buffered head
  // The VC allocator tries the preferred port first and falls back to the
  // other one. Both name the same port when only one is productive.
  typedef struct packed {
    cz_pkg::cz_port_e alt;
    cz_pkg::cz_port_e pref;
  } cz_route_t;

  // VCs come in pairs, one pair per message class
  localparam int unsigned VCS_PER_CLASS = 2;

  typedef logic [VCS_PER_CLASS-1:0] cz_sub_mask_t;

  // Head of one input VC as the allocators see it
  typedef struct packed {
    logic             has_flit;
    logic             head;
    logic             tail;
    logic             ybit;
    cz_route_t        route;
    logic             active;
    cz_pkg::cz_port_e out_port;
    logic             out_sub;
  } cz_ivc_status_t;

  function automatic logic cz_is_y_port(input cz_pkg::cz_port_e port);
    return port == cz_pkg::PORT_NORTH || port == cz_pkg::PORT_SOUTH;
  endfunction

  // Whether a port brings a packet closer to its destination. Only the local
  // port does once the packet has arrived.
  function automatic logic cz_productive(input cz_pkg::cz_node_t node, input cz_pkg::cz_node_t dst,
                                         input cz_pkg::cz_port_e port);
    unique case (port)
      cz_pkg::PORT_EAST: return dst.x > node.x;
      cz_pkg::PORT_WEST: return dst.x < node.x;
      cz_pkg::PORT_SOUTH: return dst.y > node.y;
      cz_pkg::PORT_NORTH: return dst.y < node.y;
      default: return dst == node;
    endcase
  endfunction

  // Header fields the router reads
  // Each accessor reads one field of the whole header, so the rest is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cz_pkg::cz_node_t cz_hdr_dst(input cz_pkg::cz_payload_t payload);
    cz_pkg::cz_hdr_t hdr;
    hdr = cz_pkg::cz_hdr_t'(payload);
    return hdr.dst;
  endfunction

  function automatic logic cz_hdr_ybit(input cz_pkg::cz_payload_t payload);
    cz_pkg::cz_hdr_t hdr;
    hdr = cz_pkg::cz_hdr_t'(payload);
    return hdr.ybit;
  endfunction

  function automatic cz_route_t cz_hdr_route(input cz_pkg::cz_payload_t payload);
    cz_pkg::cz_hdr_t hdr;
    hdr = cz_pkg::cz_hdr_t'(payload);
    return hdr.route;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Header with its route field replaced
  function automatic cz_pkg::cz_payload_t cz_hdr_set_route(input cz_pkg::cz_payload_t payload,
                                                           input cz_route_t route);
    cz_pkg::cz_hdr_t hdr;
    hdr = cz_pkg::cz_hdr_t'(payload);
    hdr.route = route;
    return cz_pkg::cz_payload_t'(hdr);
  endfunction

  // VCs of a class that a hop may use: Y hops are held to the ybit VC
  function automatic cz_sub_mask_t cz_allowed_subs(input cz_pkg::cz_port_e port, input logic ybit);
    if (cz_is_y_port(port)) begin
      return ybit ? 2'b10 : 2'b01;
    end
    return 2'b11;
  endfunction

  // Output port and VCs a head can take this cycle
  typedef logic [cz_pkg::NUM_PORTS-1:0] cz_port_mask_t;

  typedef struct packed {
    logic             ok;
    cz_pkg::cz_port_e port;
    cz_port_mask_t    port_mask;
    cz_sub_mask_t     subs;
  } cz_pick_t;

  // The preferred port wins when one of its allowed VCs is free and has a
  // credit, else the fallback port under the same test.
  function automatic cz_pick_t cz_pick(input cz_route_t route, input logic ybit,
                                       input cz_sub_mask_t [cz_pkg::NUM_PORTS-1:0] free);
    cz_pick_t     pick;
    cz_sub_mask_t pref_subs;
    cz_sub_mask_t alt_subs;
    pref_subs = '0;
    alt_subs  = '0;
    for (int unsigned port = 0; port < cz_pkg::NUM_PORTS; port++) begin
      if (route.pref == cz_pkg::cz_port_e'(port)) pref_subs = free[port];
      if (route.alt == cz_pkg::cz_port_e'(port)) alt_subs = free[port];
    end
    pref_subs &= cz_allowed_subs(route.pref, ybit);
    alt_subs &= cz_allowed_subs(route.alt, ybit);
    pick.ok = 1'b1;
    pick.port = route.pref;
    pick.port_mask = cz_port_mask_t'(1) << route.pref;
    pick.subs = pref_subs;
    if (pref_subs == '0) begin
      pick.ok = alt_subs != '0;
      pick.port = route.alt;
      pick.port_mask = cz_port_mask_t'(1) << route.alt;
      pick.subs = alt_subs;
    end
    return pick;
  endfunction

endpackage

// Controls and counters shared by the tests and the module-level monitors
// of tb_top, by node number

// Routers whose link, credit and reach outputs are forced to random values
// and X, and tiles whose readback and summary wires are
logic [63:0] junk_nodes = '0;
logic [63:0] junk_summary_nodes = '0;
longint unsigned junk_seen = 0;

// Fault map seen by the hop monitor
logic [63:0] mon_router_dead = '0;
logic [63:0] mon_east_failed = '0;
logic [63:0] mon_south_failed = '0;

// Hop monitor: head flits on mesh links and at ejection
bit hop_check_on = 1'b0;
longint unsigned hop_count = 0;
longint unsigned hop_distance = 0;
longint unsigned hop_heads = 0;
int unsigned hop_errors = 0;
string hop_first_error = "";

function automatic int node_distance(cz_node_t a, cz_node_t b);
  int dx;
  int dy;
  dx = int'(a.x) - int'(b.x);
  dy = int'(a.y) - int'(b.y);
  return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
endfunction

function automatic void hop_error(string msg);
  if (hop_errors == 0) hop_first_error = msg;
  hop_errors++;
endfunction

function automatic void hop_reset();
  hop_count = 0;
  hop_distance = 0;
  hop_heads = 0;
  hop_errors = 0;
  hop_first_error = "";
endfunction

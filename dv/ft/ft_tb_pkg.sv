// Fault maps and the minimal-path count model of the fault-routing testbench.
package ft_tb_pkg;

  import cz_pkg::*;

  localparam int NO_NODE = -1;

  // Fault map by node number, with the link records the register block
  // derives from it at a commit
  class ft_fault_map;
    int unsigned k;
    bit alive[MAX_NODES];
    bit live[MAX_NODES];
    bit fault_h[MAX_NODES];
    bit fault_v[MAX_NODES];
    string name;

    function new(int unsigned k);
      this.k = k;
      clear();
    endfunction

    function void clear();
      name = "none";
      for (int n = 0; n < MAX_NODES; n++) begin
        alive[n] = in_mesh(n);
        live[n] = in_mesh(n);
        fault_h[n] = 1'b0;
        fault_v[n] = 1'b0;
      end
    endfunction

    function bit in_mesh(int n);
      return n >= 0 && n < MAX_NODES && n % 8 < k && n / 8 < k;
    endfunction

    function int node_at(int x, int y);
      return 8 * y + x;
    endfunction

    function int neighbour(int n, int dir);
      int x = n % 8;
      int y = n / 8;
      case (dir)
        DIR_NORTH: return y == 0 ? NO_NODE : n - 8;
        DIR_EAST:  return x == k - 1 ? NO_NODE : n + 1;
        DIR_SOUTH: return y == k - 1 ? NO_NODE : n + 8;
        default:   return x == 0 ? NO_NODE : n - 1;
      endcase
    endfunction

    // A link is good when both ends exist and are alive and it is not failed
    function bit link_good(int n, int dir);
      int m = neighbour(n, dir);
      bit failed;
      if (!in_mesh(n) || m == NO_NODE) begin
        return 1'b0;
      end
      case (dir)
        DIR_NORTH: failed = fault_v[m];
        DIR_EAST:  failed = fault_h[n];
        DIR_SOUTH: failed = fault_v[n];
        default:   failed = fault_h[m];
      endcase
      return alive[n] && alive[m] && !failed;
    endfunction

    function bit pf(int n);
      if (!in_mesh(n) || !alive[n]) begin
        return 1'b0;
      end
      for (int dir = 0; dir < 4; dir++) begin
        if (neighbour(n, dir) != NO_NODE && !link_good(n, dir)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function cz_tile_links_t record(int n);
      cz_tile_links_t rec;
      rec = '0;
      rec.alive = alive[n];
      rec.pf = pf(n);
      for (int dir = 0; dir < 4; dir++) begin
        rec.link_good[dir] = link_good(n, dir);
        if (neighbour(n, dir) != NO_NODE) begin
          rec.nbr_pf[dir] = pf(neighbour(n, dir));
        end
      end
      return rec;
    endfunction

    function void fail_link(int a, int b);
      int low = a < b ? a : b;
      int high = a < b ? b : a;
      if (high - low == 1 && low / 8 == high / 8) begin
        fault_h[low] = 1'b1;
      end else if (high - low == 8) begin
        fault_v[low] = 1'b1;
      end else begin
        $fatal(1, "nodes %0d and %0d are not adjacent", a, b);
      end
    endfunction

    function void kill(int n);
      alive[n] = 1'b0;
      live[n]  = 1'b0;
    endfunction

    // The 7 by 7 experiment of Ahmed, Laxmi and Gaur, "Performance analysis
    // of minimal path fault tolerant routing in NoC", Journal of Electronics
    // (China) 28(4/5/6), 2011, section IV. The paper numbers nodes row-major
    // on the 7-wide mesh, so node p is at x = p mod 7, y = p div 7.
    function void set_paper();
      int pairs[14][2] = '{
          '{3, 4},
          '{8, 15},
          '{9, 16},
          '{11, 12},
          '{11, 18},
          '{17, 24},
          '{23, 24},
          '{24, 31},
          '{24, 25},
          '{30, 37},
          '{32, 39},
          '{33, 40},
          '{36, 37},
          '{44, 45}
      };
      if (k != 7) begin
        $fatal(1, "the paper's fault set needs K = 7");
      end
      clear();
      name = "paper";
      foreach (pairs[i]) begin
        fail_link(paper_node(pairs[i][0]), paper_node(pairs[i][1]));
      end
      kill(paper_node(24));
    endfunction

    function int paper_node(int p);
      return node_at(p % 7, p / 7);
    endfunction

    // Fault chains on the axes of node (5,5): three failed links on its
    // column north of it and two on its row west of it, plus a failed link
    // that makes a tie between two PF neighbours north-west of it.
    function void set_chain();
      if (k < 7) begin
        $fatal(1, "the chain map needs K >= 7");
      end
      clear();
      name = "chain";
      fail_link(node_at(5, 2), node_at(5, 3));
      fail_link(node_at(5, 3), node_at(5, 4));
      fail_link(node_at(5, 4), node_at(5, 5));
      fail_link(node_at(2, 5), node_at(3, 5));
      fail_link(node_at(3, 5), node_at(4, 5));
      fail_link(node_at(3, 3), node_at(3, 2));
      fail_link(node_at(4, 1), node_at(4, 0));
    endfunction

    function void set_random(int dead_pct, int fault_pct, int unlive_pct);
      clear();
      name = "random";
      for (int n = 0; n < MAX_NODES; n++) begin
        if (!in_mesh(n)) begin
          continue;
        end
        if ($urandom_range(99) < dead_pct) begin
          kill(n);
        end else if ($urandom_range(99) < unlive_pct) begin
          live[n] = 1'b0;
        end
        if (n % 8 < k - 1 && $urandom_range(99) < fault_pct) begin
          fault_h[n] = 1'b1;
        end
        if (n / 8 < k - 1 && $urandom_range(99) < fault_pct) begin
          fault_v[n] = 1'b1;
        end
      end
    endfunction

    function int failed_links();
      int count = 0;
      for (int n = 0; n < MAX_NODES; n++) begin
        if (in_mesh(n)) begin
          count += (neighbour(n, DIR_EAST) != NO_NODE && !link_good(n, DIR_EAST));
          count += (neighbour(n, DIR_SOUTH) != NO_NODE && !link_good(n, DIR_SOUTH));
        end
      end
      return count;
    endfunction
  endclass

  // Minimal fault-free path counts for every pair. The formula follows
  // section III.1 of the same paper: the binomial count of minimal paths
  // (1), less the union of the paths through failed links (2) to (4), taken
  // by inclusion-exclusion over the failed links that meet the boundary
  // condition. A dead node fails every link it has. Only chains of links that
  // one minimal path can visit in order give nonzero terms, so the sum walks
  // those chains and skips the zero terms. A grid count over the bounding
  // box cross-checks every pair.
  class ft_path_model;
    ft_fault_map map;
    longint count[MAX_NODES][MAX_NODES];
    longint grid[MAX_NODES][MAX_NODES];
    int terms;

    typedef struct {
      int a;
      int b;
      int step;
    } failed_link_t;

    function new(ft_fault_map map);
      this.map = map;
      terms = 0;
      for (int s = 0; s < MAX_NODES; s++) begin
        for (int d = 0; d < MAX_NODES; d++) begin
          count[s][d] = formula_count(s, d);
          grid[s][d]  = grid_count(s, d);
        end
      end
    endfunction

    static function longint binomial(int n, int r);
      longint value = 1;
      if (r < 0 || r > n) begin
        return 0;
      end
      for (longint i = 1; i <= r; i++) begin
        value = value * (longint'(n - r) + i) / i;
      end
      return value;
    endfunction

    static function int distance(int a, int b);
      int dx = a % 8 - b % 8;
      int dy = a / 8 - b / 8;
      return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
    endfunction

    // Minimal paths from a to b that move only along sx and sy, formula (1)
    static function longint paths(int a, int b, int sx, int sy);
      int dx = (b % 8 - a % 8) * sx;
      int dy = (b / 8 - a / 8) * sy;
      if (dx < 0 || dy < 0) begin
        return 0;
      end
      return binomial(dx + dy, dx);
    endfunction

    function bit in_box(int n, int s, int d);
      int lo_x = s % 8 < d % 8 ? s % 8 : d % 8;
      int hi_x = s % 8 < d % 8 ? d % 8 : s % 8;
      int lo_y = s / 8 < d / 8 ? s / 8 : d / 8;
      int hi_y = s / 8 < d / 8 ? d / 8 : s / 8;
      return n % 8 >= lo_x && n % 8 <= hi_x && n / 8 >= lo_y && n / 8 <= hi_y;
    endfunction

    function longint formula_count(int s, int d);
      int sx, sy;
      longint union_paths;
      failed_link_t links[$];
      if (!map.in_mesh(s) || !map.in_mesh(d) || !map.alive[s] || !map.alive[d]) begin
        return 0;
      end
      sx = d % 8 >= s % 8 ? 1 : -1;
      sy = d / 8 >= s / 8 ? 1 : -1;

      // Failed links inside the boundary, each oriented along the travel
      // and sorted by its distance from the source
      for (int n = 0; n < MAX_NODES; n++) begin
        if (!map.in_mesh(n)) begin
          continue;
        end
        for (int dir = DIR_EAST; dir <= DIR_SOUTH; dir++) begin
          int m = map.neighbour(n, dir);
          if (m != NO_NODE && !map.link_good(n, dir) && in_box(n, s, d) && in_box(m, s, d)) begin
            failed_link_t link;
            if (distance(s, n) < distance(s, m)) begin
              link = '{a: n, b: m, step: distance(s, n)};
            end else begin
              link = '{a: m, b: n, step: distance(s, m)};
            end
            links.push_back(link);
          end
        end
      end
      links.sort() with (item.step);

      union_paths = 0;
      add_chains(links, d, sx, sy, s, 1, 1, 0, union_paths);
      return paths(s, d, sx, sy) - union_paths;
    endfunction

    // Adds the inclusion-exclusion terms of every chain that extends the
    // current one (ending at node last) with links from index first on
    function void add_chains(ref failed_link_t links[$], input int d, input int sx, input int sy,
                             input int last, input longint sign, input longint prefix,
                             input int first, ref longint union_paths);
      for (int j = first; j < links.size(); j++) begin
        longint reach = paths(last, links[j].a, sx, sy);
        longint through;
        if (reach == 0) begin
          continue;
        end
        through = prefix * reach;
        terms++;
        union_paths += sign * through * paths(links[j].b, d, sx, sy);
        add_chains(links, d, sx, sy, links[j].b, -sign, through, j + 1, union_paths);
      end
    endfunction

    // Independent count: paths from every node of the box, nearest to the
    // destination first
    function longint grid_count(int s, int d);
      longint ways[MAX_NODES];
      if (!map.in_mesh(s) || !map.in_mesh(d) || !map.alive[s] || !map.alive[d]) begin
        return 0;
      end
      for (int n = 0; n < MAX_NODES; n++) begin
        ways[n] = 0;
      end
      ways[d] = 1;
      for (int span = 1; span <= distance(s, d); span++) begin
        for (int n = 0; n < MAX_NODES; n++) begin
          if (map.in_mesh(n) && in_box(n, s, d) && distance(n, d) == span) begin
            for (int axis = 0; axis < 2; axis++) begin
              int dir = productive_dir(n, d, axis);
              if (dir >= 0 && map.link_good(n, dir)) begin
                ways[n] += ways[map.neighbour(n, dir)];
              end
            end
          end
        end
      end
      return ways[s];
    endfunction

    // Productive direction on an axis (0 X, 1 Y), or -1
    static function int productive_dir(int n, int d, int axis);
      if (axis == 0) begin
        return d % 8 > n % 8 ? DIR_EAST : d % 8 < n % 8 ? DIR_WEST : -1;
      end
      return d / 8 > n / 8 ? DIR_SOUTH : d / 8 < n / 8 ? DIR_NORTH : -1;
    endfunction

    function bit reachable(int s, int d);
      return count[s][d] != 0;
    endfunction

    // A port from which a fault-free minimal path continues
    function bit usable(int n, int d, int axis);
      int dir = productive_dir(n, d, axis);
      return map.in_mesh(
          d
      ) && dir >= 0 && map.link_good(
          n, dir
      ) && reachable(
          map.neighbour(n, dir), d
      );
    endfunction

    // A good productive link that leads where the destination is lost
    function bit trap(int n, int d, int axis);
      int dir = productive_dir(n, d, axis);
      return dir >= 0 && reachable(n, d) && map.link_good(n, dir) && !usable(n, d, axis);
    endfunction

    // A trap whose neighbour sits on the destination's row or column, which
    // is a fault chain on its axis
    function bit chain_trap(int n, int d, int axis);
      int m;
      if (!trap(n, d, axis)) begin
        return 1'b0;
      end
      m = map.neighbour(n, productive_dir(n, d, axis));
      return m % 8 == d % 8 || m / 8 == d / 8;
    endfunction
  endclass

endpackage

// Minimal fault-free path counts between mesh nodes
class cz_tb_paths;
  int unsigned k;
  bit node_dead[MAX_NODES];
  bit east_failed[MAX_NODES];
  bit south_failed[MAX_NODES];

  typedef struct {
    int ax;
    int ay;
    int bx;
    int by;
  } hop_t;

  function new(int unsigned k);
    this.k = k;
  endfunction

  function int node_of(int x, int y);
    return 8 * y + x;
  endfunction

  // A failed link between two neighbours, by coordinates
  function void fail_link(int x1, int y1, int x2, int y2);
    if (y1 == y2) east_failed[node_of(x1<x2?x1 : x2, y1)] = 1'b1;
    else south_failed[node_of(x1, y1<y2?y1 : y2)] = 1'b1;
  endfunction

  // A hop is usable when both ends are alive and the link has not failed
  function bit hop_ok(int x1, int y1, int x2, int y2);
    if (node_dead[node_of(x1, y1)] || node_dead[node_of(x2, y2)]) return 1'b0;
    if (y1 == y2) return !east_failed[node_of(x1<x2?x1 : x2, y1)];
    return !south_failed[node_of(x1, y1<y2?y1 : y2)];
  endfunction

  static function longint binomial(int n, int r);
    longint value;
    if (r < 0 || r > n) return 0;
    value = 1;
    for (int i = 1; i <= r; i++) value = value * (n - r + i) / i;
    return value;
  endfunction

  // Monotone lattice paths from one point to another toward the destination
  function longint lattice(int ux, int uy, int vx, int vy, int step_x, int step_y);
    int dx;
    int dy;
    dx = (vx - ux) * step_x;
    dy = (vy - uy) * step_y;
    if (dx < 0 || dy < 0) return 0;
    return binomial(dx + dy, dx);
  endfunction

  // The reference paper's count: every minimal path less those through a
  // failed hop, taking each path at its first failed hop
  function longint count_formula(int sx, int sy, int dx, int dy);
    int step_x;
    int step_y;
    hop_t hops[$];
    hop_t sorted[$];
    longint first[$];
    longint total;
    step_x = dx >= sx ? 1 : -1;
    step_y = dy >= sy ? 1 : -1;
    for (int x = sx; x != dx + step_x; x += step_x) begin
      for (int y = sy; y != dy + step_y; y += step_y) begin
        hop_t hop;
        hop.ax = x;
        hop.ay = y;
        if (x != dx && !hop_ok(x, y, x + step_x, y)) begin
          hop.bx = x + step_x;
          hop.by = y;
          hops.push_back(hop);
        end
        if (y != dy && !hop_ok(x, y, x, y + step_y)) begin
          hop.bx = x;
          hop.by = y + step_y;
          hops.push_back(hop);
        end
      end
    end
    // Order by distance from the source so that earlier hops come first
    for (int distance = 0; distance <= (dx - sx) * step_x + (dy - sy) * step_y; distance++) begin
      foreach (hops[i]) begin
        if ((hops[i].ax - sx) * step_x + (hops[i].ay - sy) * step_y == distance) begin
          sorted.push_back(hops[i]);
        end
      end
    end
    total = lattice(sx, sy, dx, dy, step_x, step_y);
    foreach (sorted[i]) begin
      longint paths;
      paths = lattice(sx, sy, sorted[i].ax, sorted[i].ay, step_x, step_y);
      for (int j = 0; j < i; j++) begin
        paths -= first[j] *
            lattice(sorted[j].bx, sorted[j].by, sorted[i].ax, sorted[i].ay, step_x, step_y);
      end
      first.push_back(paths);
      total -= paths * lattice(sorted[i].bx, sorted[i].by, dx, dy, step_x, step_y);
    end
    return total;
  endfunction

  // The same count taken hop by hop, as an independent check
  function longint count_direct(int sx, int sy, int dx, int dy);
    longint ways[8][8];
    int step_x;
    int step_y;
    step_x = dx >= sx ? 1 : -1;
    step_y = dy >= sy ? 1 : -1;
    foreach (ways[i, j]) ways[i][j] = 0;
    for (int x = sx; x != dx + step_x; x += step_x) begin
      for (int y = sy; y != dy + step_y; y += step_y) begin
        if (x == sx && y == sy) begin
          ways[x][y] = node_dead[node_of(x, y)] ? 0 : 1;
          continue;
        end
        if (x != sx && hop_ok(x - step_x, y, x, y)) ways[x][y] += ways[x-step_x][y];
        if (y != sy && hop_ok(x, y - step_y, x, y)) ways[x][y] += ways[x][y-step_y];
      end
    end
    return ways[dx][dy];
  endfunction
endclass

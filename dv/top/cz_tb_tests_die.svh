// Included in cz_tb_tests: harvested dies, fault chains and error summaries

task run_die(string name, output bit found);
  found = 1'b1;
  case (name)
    "die56": t_die56();
    "die56_reset": t_die56_reset();
    "die56_errors": t_die56_errors();
    "chain_hops": t_chain_hops();
    default: found = 1'b0;
  endcase
endtask

localparam logic [11:0] REG_UNREACH_PENDING_LO = 12'h068;
localparam logic [11:0] REG_UNREACH_PENDING_HI = 12'h06c;
localparam logic [11:0] REG_ERR_LOST_LO = 12'h078;
localparam logic [11:0] REG_ERR_LOST_HI = 12'h07c;
localparam int unsigned STATUS_UNREACH = 4;
localparam int unsigned STATUS_ERR_LOST = 5;

// Fault map for the hop monitor and the junk drivers
function void die_monitor_map();
  mon_router_dead  = env.router_dead;
  mon_east_failed  = env.east_failed;
  mon_south_failed = env.south_failed;
  junk_nodes       = env.router_dead;
endfunction

function cz_tb_paths die_paths();
  cz_tb_paths paths;
  paths = new(env.k);
  for (int n = 0; n < 64; n++) begin
    paths.node_dead[n]    = env.router_dead[n];
    paths.east_failed[n]  = env.east_failed[n];
    paths.south_failed[n] = env.south_failed[n];
  end
  return paths;
endfunction

// Live destinations each alive node cannot reach on a minimal path
function void unreachable_map(cz_tb_paths paths, ref logic [63:0] unreach[64]);
  foreach (unreach[n]) unreach[n] = '0;
  for (int s = 0; s < int'(env.tiles); s++) begin
    cz_node_t source;
    source = tile_node(env.k, s);
    if (env.router_dead[source]) continue;
    for (int d = 0; d < int'(env.tiles); d++) begin
      cz_node_t target;
      target = tile_node(env.k, d);
      if (d == s || !rm.tile_live[d] || env.router_dead[target]) continue;
      if (paths.count_direct(source.x, source.y, target.x, target.y) == 0) begin
        unreach[source][target] = 1'b1;
      end
    end
  end
endfunction

// The 56-tile bin: dead routers at three corners, five tiles with a live
// router but no live core or slice, and four failed links. Each fault sits
// where every pair of live tiles keeps a minimal path: a failed link cuts
// only straight paths that start at a tile that is not live, and the link
// from node 62 leads to a dead router anyway.
// Live destinations that each alive node of the bin cannot reach. Tiles
// that are not live may report some, because a failed link next to them
// cuts their straight paths.
logic [63:0] die_unreach[64];

function bit die_unreach_any();
  foreach (die_unreach[n]) if (die_unreach[n] != '0) return 1'b1;
  return 1'b0;
endfunction

function void die56_plan();
  int dead[$];
  int fused[$];
  if (env.k != 8) $fatal(1, "the 56-tile bin is an 8 by 8 die");
  dead  = '{7, 56, 63};
  fused = '{1, 9, 15, 29, 32};
  env.router_dead  = '0;
  env.east_failed  = '0;
  env.south_failed = '0;
  foreach (dead[i]) begin
    env.router_dead[dead[i]] = 1'b1;
    rm.tile_live[dead[i]] = 1'b0;
  end
  foreach (fused[i]) rm.tile_live[fused[i]] = 1'b0;
  env.south_failed[1] = 1'b1;
  env.south_failed[15] = 1'b1;
  env.east_failed[32] = 1'b1;
  env.east_failed[62] = 1'b1;
  env.plan_remap();
  die_monitor_map();
  unreachable_map(die_paths(), die_unreach);
  foreach (die_unreach[n]) begin
    if (die_unreach[n] != '0 && rm.tile_live[node_tile(env.k, cz_node_t'(n))]) begin
      $fatal(1, "the 56-tile bin leaves live node %0d without minimal paths", n);
    end
  end
  begin
    int live;
    live = 0;
    foreach (rm.tile_live[t]) live += rm.tile_live[t];
    if (live != 56) $fatal(1, "the bin has %0d live tiles", live);
  end
endfunction

// Hop monitor verdict: every head hop productive and, once the network has
// drained, hops equal to the Manhattan distance summed over delivered heads
function void hop_check(bit totals);
  if (totals) hop_check_on = 1'b0;
  if (junk_nodes != '0) begin
    if (junk_seen == 0) rm.error("the dead routers' links never showed the forced junk");
    else rm.hit("dead_router_junk_seen");
  end
  if (hop_errors != 0) begin
    rm.error($sformatf("%0d hops off the minimal path, first: %s", hop_errors, hop_first_error));
  end
  if (totals && hop_count != hop_distance) begin
    rm.error($sformatf(
             "head flits took %0d hops for a Manhattan distance of %0d", hop_count, hop_distance));
  end
  rm.note($sformatf(
          "hop monitor: %0d heads delivered, %0d hops, Manhattan distance %0d",
          hop_heads,
          hop_count,
          hop_distance
          ));
  if (hop_heads > 0 && hop_errors == 0 && (!totals || hop_count == hop_distance)) begin
    rm.hit("hops_equal_distance");
  end
endfunction

function void hop_start();
  hop_reset();
  hop_check_on = 1'b1;
endfunction

// Per-tile readback and summaries before any error: no error anywhere, the
// unreachable report of the bin's own map, and zero from every dead node
// whatever it drives
task check_quiet_summaries(string step);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] expect_unreach;
  expect_unreach = '0;
  foreach (die_unreach[n]) expect_unreach[n] = die_unreach[n] != '0;
  env.apb.read_check(env.apb.REG_STATUS, expect_unreach != '0 ? 32'h10 : 32'h0, 32'h38);
  env.apb.read_check(env.apb.REG_ERR_PENDING_LO, 32'h0);
  env.apb.read_check(env.apb.REG_ERR_PENDING_HI, 32'h0);
  env.apb.read_check(REG_ERR_LOST_LO, 32'h0);
  env.apb.read_check(REG_ERR_LOST_HI, 32'h0);
  env.apb.read_check(REG_UNREACH_PENDING_LO, expect_unreach[31:0]);
  env.apb.read_check(REG_UNREACH_PENDING_HI, expect_unreach[63:32]);
  env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'h0);
  for (int n = 0; n < 64; n++) begin
    if (!expect_unreach[n]) continue;
    env.apb.write(env.apb.REG_RB_NODE, 32'(n));
    env.apb.read(env.apb.REG_UNREACH_LO, low);
    env.apb.read(env.apb.REG_UNREACH_HI, high);
    if ({high, low} !== die_unreach[n]) begin
      rm.error($sformatf("%s: node %0d UNREACH %h, expected %h", step, n, {high, low}, die_unreach[n]));
    end
  end
  for (int n = 0; n < 64; n++) begin
    if (!env.router_dead[n]) continue;
    env.apb.write(env.apb.REG_RB_NODE, 32'(n));
    for (logic [11:0] reg_addr = env.apb.REG_ERR_INFO; reg_addr <= env.apb.REG_UNREACH_HI;
         reg_addr += 4) begin
      env.apb.read(reg_addr, value);
      if (value !== 32'h0) begin
        rm.error($sformatf("%s: dead node %0d reads %h at %h", step, n, value, reg_addr));
      end
    end
  end
  if (env.apb.vif.irq !== 1'b0) rm.error($sformatf("%s: o_irq is %b", step, env.apb.vif.irq));
  rm.hit("dead_readback_zero");
endtask

// Coarse entries whose groups hold a dead router (node 7 in group 1, node
// 56 in group 14) and a tile that is not live (node 9 in group 2): a GetM and
// an Upgrade invalidate the live sharers and complete
task coarse_dead_groups();
  int sharers[$];
  cz_line_t line;
  sharers = '{4, 5, 6, 8, 10, 11, 57, 58};
  for (int round = 0; round < 2; round++) begin
    line = new_line();
    foreach (sharers[i]) load(sharers[i], line);
    if (round == 0) store(20, line, FILL_M);
    else store(sharers[0], line, FILL_M);
    foreach (sharers[i]) begin
      if (round == 1 && i == 0) continue;
      expect_state(sharers[i], line, L2_STATE_I, "coarse entry with dead tiles");
      if (probes(sharers[i], line, PROBE_INV) == 0) begin
        rm.error($sformatf("coarse line %h: sharer %0d got no Inv", line, sharers[i]));
      end
    end
    rm.hit(round == 0 ? "coarse_dead_group_getm" : "coarse_dead_group_upgrade");
  end
endtask

// The dead routers drive junk on their summary wires from reset on, while
// IRQ_ENABLE still holds its reset value of zero
task t_die56();
  cz_line_t pool[$];
  die56_plan();
  junk_summary_nodes = env.router_dead;
  env.configure(1'b1, 1'b1);
  hop_start();
  check_quiet_summaries("after the commit");
  coarse_dead_groups();
  line_pool(cfg.lines, pool);
  start_random(cfg.ops, pool);
  env.wait_idle(cfg.max_cycles, "random traffic on 56 tiles");
  env.finish();
  env.wait_cycles(300);
  hop_check(1'b1);
  check_quiet_summaries("after the traffic");
endtask

// Reset in traffic on the 56-tile bin. The dead routers keep driving junk
// on their links through the reset; their summary wires are left alone
// here and forced in the other two tests of the bin. The map is written again and every live tile offers a
// request from the cycle the commit ends, so that it waits through the wave
// and is injected in the first cycle injection is allowed.
task t_die56_reset();
  cz_line_t pool[$];
  die56_plan();
  env.configure(1'b1, 1'b1);
  hop_start();
  for (int round = 0; round < 2; round++) begin
    cz_tb_op first_ops[$];
    line_pool(cfg.lines, pool);
    start_random(cfg.ops, pool);
    env.wait_cycles(600 + $urandom_range(400));
    rm.note($sformatf("reset in traffic, round %0d", round));
    hop_check(1'b0);
    env.reset_left = 5 + $urandom_range(10);
    env.wait_cycles(2);
    env.wait_reset_done();
    hop_start();
    fork
      begin
        wait_commit_write();
        env.wait_cycles(int'(env.tiles) + 67 - 1);
        foreach (env.l2[t]) begin
          if (!rm.tile_live[t]) continue;
          first_ops.push_back(start(t, t % 2 == 0 ? OP_LOAD : OP_STORE, new_line()));
        end
      end
    join_none
    env.configure(1'b1, 1'b1);
    line_pool(cfg.lines, pool);
    start_random(cfg.ops / 2, pool);
    env.wait_idle(cfg.max_cycles, "traffic after reset");
    if (first_ops.size() != 56) rm.error($sformatf("%0d first requests", first_ops.size()));
    foreach (first_ops[i]) begin
      if (!first_ops[i].done) rm.error("a request offered as the commit ended did not complete");
    end
    rm.hit("die56_reset_in_traffic");
  end
  env.finish();
  env.wait_cycles(300);
  hop_check(1'b1);
endtask

// The handshake of the COMMIT write
task wait_commit_write();
  do begin
    @(posedge env.ctl.clk);
  end while (!(env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 &&
               env.apb.vif.pready === 1'b1 && env.apb.vif.pwrite === 1'b1 &&
               env.apb.vif.paddr == env.apb.REG_CONTROL && env.apb.vif.pwdata[0] === 1'b1));
endtask

// Error, unreachable and interrupt summaries on the 56-tile bin, with the
// dead routers' readback and summary wires forced to junk
task t_die56_errors();
  cz_line_t pool[$];
  int errors_at[NUM_BRIDGES];
  logic [63:0] expect_pending;
  logic [63:0] expect_lost;
  logic [63:0] unreach[64];
  logic [63:0] expect_unreach;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] info;
  bit any;
  die56_plan();
  env.irq_allowed = 1'b1;
  env.configure(1'b1, 1'b1);
  junk_summary_nodes = env.router_dead;
  env.wait_cycles(4);
  check_quiet_summaries("before any error");

  // Memory errors at the bridges
  cfg.mem_read_err  = 6;
  cfg.mem_write_err = 3;
  line_pool(cfg.lines, pool);
  start_random(cfg.ops, pool);
  env.wait_idle(cfg.max_cycles, "random traffic with memory errors");
  cfg.mem_read_err  = 0;
  cfg.mem_write_err = 0;
  env.wait_cycles(10);
  expect_pending = '0;
  any = 1'b0;
  foreach (env.bridge[b]) begin
    errors_at[b] = env.bridge[b].read_errors + env.bridge[b].write_errors;
    if (errors_at[b] > 0) begin
      expect_pending[cz_bridge_node(env.k, 2'(b))] = 1'b1;
      any = 1'b1;
    end
  end
  if (!any) rm.error("no memory error was injected");
  env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'(1) << env.apb.CAUSE_AXI);
  env.apb.read(env.apb.REG_ERR_PENDING_LO, low);
  env.apb.read(env.apb.REG_ERR_PENDING_HI, high);
  if ({high, low} !== expect_pending) begin
    rm.error($sformatf("ERR_PENDING %h, expected %h", {high, low}, expect_pending));
  end
  if (env.apb.vif.irq !== 1'b1) rm.error("memory errors logged but o_irq is low");
  expect_lost = '0;
  foreach (env.bridge[b]) if (errors_at[b] >= 2) expect_lost[cz_bridge_node(env.k, 2'(b))] = 1'b1;
  env.apb.read(REG_ERR_LOST_LO, low);
  env.apb.read(REG_ERR_LOST_HI, high);
  if ({high, low} !== expect_lost) begin
    rm.error($sformatf("ERR_LOST %h, expected %h", {high, low}, expect_lost));
  end
  env.apb.read_check(env.apb.REG_STATUS, 32'h8 | (die_unreach_any() ? 32'h10 : 32'h0) |
                     (expect_lost != '0 ? 32'h20 : 32'h0), 32'h38);

  // Per-tile readback of every node
  for (int n = 0; n < 64; n++) begin
    int bridge;
    bridge = -1;
    foreach (env.bridge[b]) if (cz_bridge_node(env.k, 2'(b)) == n) bridge = b;
    env.apb.write(env.apb.REG_RB_NODE, 32'(n));
    env.apb.read(env.apb.REG_ERR_INFO, info);
    if (bridge >= 0 && errors_at[bridge] > 0) begin
      cz_line_t line;
      // Every error response is counted, and LOST shows that the record
      // holds only the first
      if (!info[0] || info[7:4] != ERR_AXI || int'(info[31:16]) != errors_at[bridge] ||
          info[1] != (errors_at[bridge] >= 2)) begin
        rm.error($sformatf(
                 "bridge node %0d ERR_INFO %h after %0d error responses", n, info, errors_at[bridge]
                 ));
      end
      env.apb.read(env.apb.REG_ERR_LINE_LO, low);
      env.apb.read(env.apb.REG_ERR_LINE_HI, high);
      line = cz_line_t'({high[9:0], low});
      if (rm.bridge_of(line) != bridge ||
          !(rm.read_err_injected.exists(line) || rm.poisoned.exists(line))) begin
        rm.error($sformatf("bridge node %0d records line %h, which had no memory error", n, line));
      end
      env.apb.read_check(env.apb.REG_ERR_CAUSE, 32'(1) << env.apb.CAUSE_AXI);
      rm.hit("error_record_read_back");
    end else if (info !== 32'h0) begin
      rm.error($sformatf("node %0d ERR_INFO %h with no error of its own", n, info));
    end
  end

  // The enable gates the pending bits and the interrupt, not the causes
  env.apb.write(env.apb.REG_IRQ_ENABLE, 32'h0);
  env.wait_cycles(6);
  if (env.apb.vif.irq !== 1'b0) rm.error("o_irq high with every cause disabled");
  env.apb.read_check(env.apb.REG_ERR_PENDING_LO, 32'h0);
  env.apb.read_check(env.apb.REG_ERR_PENDING_HI, 32'h0);
  env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'(1) << env.apb.CAUSE_AXI);
  env.apb.write(env.apb.REG_IRQ_ENABLE, 32'h3f);
  env.wait_cycles(6);
  if (env.apb.vif.irq !== 1'b1) rm.error("o_irq low after the cause was enabled again");

  // Clearing
  env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
  env.apb.write(env.apb.REG_IRQ_STATUS, 32'h3f);
  env.wait_cycles(6);
  if (env.apb.vif.irq !== 1'b0) rm.error("o_irq high after every cause was cleared");
  check_quiet_summaries("after clearing");
  foreach (env.bridge[b]) begin
    env.apb.write(env.apb.REG_RB_NODE, 32'(cz_bridge_node(env.k, 2'(b))));
    env.apb.read_check(env.apb.REG_ERR_INFO, 32'h0);
  end
  rm.hit("error_summaries_cleared");

  // One more failed link cuts live pairs in row 3: the unreachable report
  env.east_failed[26] = 1'b1;
  die_monitor_map();
  unreachable_map(die_paths(), unreach);
  env.configure(1'b1, 1'b1);
  expect_unreach = '0;
  foreach (unreach[n]) expect_unreach[n] = unreach[n] != '0;
  if (expect_unreach == '0) rm.error("the extra failed link cuts no pair");
  env.apb.read_check(env.apb.REG_STATUS, 32'h10, 32'h38);
  env.apb.read(REG_UNREACH_PENDING_LO, low);
  env.apb.read(REG_UNREACH_PENDING_HI, high);
  if ({high, low} !== expect_unreach) begin
    rm.error($sformatf("UNREACH_PENDING %h, expected %h", {high, low}, expect_unreach));
  end
  for (int n = 0; n < 64; n++) begin
    env.apb.write(env.apb.REG_RB_NODE, 32'(n));
    env.apb.read(env.apb.REG_UNREACH_LO, low);
    env.apb.read(env.apb.REG_UNREACH_HI, high);
    if ({high, low} !== unreach[n]) begin
      rm.error($sformatf("node %0d UNREACH %h, expected %h", n, {high, low}, unreach[n]));
    end
  end
  if (env.apb.vif.irq !== 1'b0) rm.error("o_irq high for an unreachable report without a drop");
  rm.hit("unreachable_summary_read_back");

  // The bin's own map again, then traffic and the end checks
  env.east_failed[26] = 1'b0;
  die_monitor_map();
  env.configure(1'b1, 1'b1);
  check_quiet_summaries("after the map was restored");
  line_pool(cfg.lines, pool);
  start_random(cfg.ops / 2, pool);
  env.wait_idle(cfg.max_cycles, "random traffic after the restore");
  env.finish();
endtask

function bit is_bridge_tile(int tile);
  for (int b = 0; b < NUM_BRIDGES; b++) begin
    if (tile_node(env.k, tile) == cz_bridge_node(env.k, 2'(b))) return 1'b1;
  end
  return 1'b0;
endfunction

// A destination behind a fault chain on its axis: the reference 7 by 7
// fault set, tiles fused as firmware would, and coherent traffic between
// pairs whose minimal quadrant holds failed links or the failed node
task t_chain_hops();
  cz_tb_paths paths;
  int failed_links[$];
  bit cut[64][64];
  int fused[$];
  int sources[$];
  int targets[$];
  cz_line_t lines[$];
  cz_tb_op ops[$];
  if (env.k != 7) $fatal(1, "the reference fault set is for a 7 by 7 mesh");
  // Paper numbering 7*y + x, pairs of linked nodes
  failed_links = '{3, 4, 8, 15, 9, 16, 11, 12, 11, 18, 17, 24, 23, 24,
                   24, 31, 24, 25, 30, 37, 32, 39, 33, 40, 36, 37, 44, 45};
  paths = new(env.k);
  paths.node_dead[8*(24/7)+24%7] = 1'b1;
  for (int i = 0; i < failed_links.size(); i += 2) begin
    paths.fail_link(failed_links[i] % 7, failed_links[i] / 7, failed_links[i+1] % 7,
                    failed_links[i+1] / 7);
  end
  for (int n = 0; n < 64; n++) begin
    env.router_dead[n]  = paths.node_dead[n];
    env.east_failed[n]  = paths.east_failed[n];
    env.south_failed[n] = paths.south_failed[n];
  end
  for (int t = 0; t < int'(env.tiles); t++) rm.tile_live[t] = !paths.node_dead[tile_node(env.k, t)];

  // Firmware fuses the tile with the most unreachable partners until every
  // live pair has a minimal path, and every live tile one to and from each
  // bridge, because homes send memory traffic to the bridges whether the
  // bridge tile is live or not
  for (int s = 0; s < int'(env.tiles); s++) begin
    for (int d = 0; d < int'(env.tiles); d++) begin
      cz_node_t a;
      cz_node_t b;
      a = tile_node(env.k, s);
      b = tile_node(env.k, d);
      cut[s][d] = s != d && !paths.node_dead[a] && !paths.node_dead[b] &&
          paths.count_direct(a.x, a.y, b.x, b.y) == 0;
    end
  end
  forever begin
    int worst;
    int worst_count;
    worst = -1;
    worst_count = 0;
    for (int t = 0; t < int'(env.tiles); t++) begin
      int count;
      if (!rm.tile_live[t]) continue;
      count = 0;
      for (int u = 0; u < int'(env.tiles); u++) begin
        if (u != t && (rm.tile_live[u] || is_bridge_tile(u))) count += cut[t][u] + cut[u][t];
      end
      if (count > worst_count) begin
        worst = t;
        worst_count = count;
      end
    end
    if (worst < 0) break;
    rm.tile_live[worst] = 1'b0;
    fused.push_back(worst);
  end
  rm.note($sformatf("tiles fused beside the dead one: %p", fused));

  // Pairs whose minimal quadrant holds part of the fault set, most cut first
  for (int s = 0; s < int'(env.tiles); s++) begin
    for (int d = 0; d < int'(env.tiles); d++) begin
      cz_node_t a;
      cz_node_t b;
      longint all;
      longint left;
      a = tile_node(env.k, s);
      b = tile_node(env.k, d);
      if (s == d || !rm.tile_live[s] || !rm.tile_live[d]) continue;
      all  = cz_tb_paths::binomial(node_distance(a, b), int'(b.x > a.x ? b.x - a.x : a.x - b.x));
      left = paths.count_direct(a.x, a.y, b.x, b.y);
      if (left > 0 && left < all && (a.x == b.x || a.y == b.y || 4 * left <= all)) begin
        sources.push_back(s);
        targets.push_back(d);
      end
    end
  end
  rm.note($sformatf("%0d live pairs with part of their quadrant cut", sources.size()));
  if (sources.size() == 0) $fatal(1, "no pair has a cut quadrant");

  env.plan_remap();
  die_monitor_map();
  env.configure(1'b1, 1'b1);
  hop_start();

  // The source writes a line homed at the target, the target reads it
  // (a forward back to the source), and the source writes it again
  for (int i = 0; i < sources.size(); i += 1 + sources.size() / 48) begin
    cz_line_t line;
    line = new_line(targets[i]);
    lines.push_back(line);
    ops.push_back(start(sources[i], OP_STORE, line));
  end
  foreach (ops[i]) env.wait_op(ops[i]);
  ops.delete();
  for (int i = 0, j = 0; i < sources.size(); i += 1 + sources.size() / 48, j++) begin
    ops.push_back(start(targets[i], OP_LOAD, lines[j]));
  end
  foreach (ops[i]) env.wait_op(ops[i]);
  ops.delete();
  for (int i = 0, j = 0; i < sources.size(); i += 1 + sources.size() / 48, j++) begin
    ops.push_back(start(sources[i], OP_STORE, lines[j]));
  end
  foreach (ops[i]) env.wait_op(ops[i]);
  rm.hit("chain_pairs_done");
  env.finish();
  env.wait_cycles(300);
  hop_check(1'b1);
endtask

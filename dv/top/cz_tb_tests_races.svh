// Included in cz_tb_tests: home races, directory victims and recalls

task run_races(string name, output bit found);
  found = 1'b1;
  case (name)
    "victim_upgrade": t_victim_upgrade();
    "put_cross_recall": t_put_cross_recall();
    "random_victims": t_random_victims();
    default: found = 1'b0;
  endcase
endtask

// Recalls seen at the L2 ports

// A PROBE_INV is taken as a victim recall when no other tile has a GetM or
// Upgrade outstanding for the line, since an Inv or FwdGetM always has one.
// A recall that meets such a request is not counted, so the counts are
// floors. Recall probes of one line belong to one victim until the line is
// filled again.
typedef struct {
  int tile;
  cz_line_t line;
  longint unsigned cycle;
  bit on_upgrade;
  bit upgrade_accepted;
} recall_t;
recall_t recall_log[$];
int recall_probes;
int victims;
longint unsigned last_fill[cz_line_t];
longint unsigned last_victim[cz_line_t];
bit recall_monitor_on;

function bit write_request_elsewhere(int tile, cz_line_t line);
  foreach (env.l2[t]) begin
    if (t == tile || !env.l2[t].pend.exists(line)) continue;
    if (env.l2[t].pend[line].req == L2_GETM || env.l2[t].pend[line].req == L2_UPGRADE) return 1'b1;
  end
  return 1'b0;
endfunction

task recall_monitor();
  if (recall_monitor_on) return;
  recall_monitor_on = 1'b1;
  forever begin
    @(posedge env.ctl.clk);
    if (env.in_reset) continue;
    foreach (env.l2[t]) begin
      virtual cz_tb_l2_if vif;
      cz_line_t line;
      recall_t rec;
      vif = env.l2[t].vif;
      if (vif.fill_valid === 1'b1 && vif.fill_ready === 1'b1 && vif.fill.last === 1'b1) begin
        last_fill[vif.fill.line] = env.cycle;
      end
      if (vif.probe_valid !== 1'b1 || vif.probe_ready !== 1'b1 || vif.probe.kind != PROBE_INV) begin
        continue;
      end
      line = vif.probe.line;
      if (write_request_elsewhere(t, line)) continue;
      rec.tile = t;
      rec.line = line;
      rec.cycle = env.cycle;
      rec.on_upgrade = env.l2[t].pend.exists(line) && env.l2[t].pend[line].req == L2_UPGRADE;
      rec.upgrade_accepted = rec.on_upgrade && env.l2[t].pend[line].op.accept_cycle != 0;
      recall_log.push_back(rec);
      recall_probes++;
      rm.hit("recall_probe");
      if (!last_victim.exists(line) ||
          (last_fill.exists(line) && last_fill[line] > last_victim[line])) begin
        victims++;
        last_victim[line] = env.cycle;
        rm.hit("victim_recalled");
      end
    end
  end
endtask

function int recalls_of(cz_line_t line, int tile = -1, longint unsigned after = 0);
  int count;
  count = 0;
  foreach (recall_log[i]) begin
    if (recall_log[i].line == line && (tile < 0 || recall_log[i].tile == tile) &&
        recall_log[i].cycle >= after)
      count++;
  end
  return count;
endfunction

// Fill one directory set: every live tile reads each line, so every entry
// is coarse over all groups and has more recall targets than a test line
task fill_set(cz_line_t base, int first, int count);
  cz_tb_op ops[$];
  for (int i = 0; i < count; i++) begin
    foreach (env.l2[t]) if (rm.tile_live[t]) ops.push_back(start(t, OP_LOAD, set_mate(base, first + i)));
  end
  foreach (ops[i]) env.wait_op(ops[i]);
endtask

// Add sharers to a line: every live tile, or only tiles 5 to 7
task share_all(cz_line_t line, bit few = 1'b0);
  cz_tb_op ops[$];
  foreach (env.l2[t]) begin
    if (rm.tile_live[t] && (!few || (t >= 5 && t <= 7))) ops.push_back(start(t, OP_LOAD, line));
  end
  foreach (ops[i]) env.wait_op(ops[i]);
endtask

// Directory victim whose sharer has an Upgrade in flight. The set is full
// of entries shared by all nine tiles, so the test line, shared by fewer,
// is the victim of the next miss in the set. Tile A's Upgrade and tile C's
// miss are swept over their offset.
task t_victim_upgrade();
  int a_tile;
  int c_tile;
  int hits[2];
  int in_agent[2];
  if (env.k != 3) $fatal(1, "victim_upgrade is written for K = 3");
  a_tile = 0;
  c_tile = 8;
  env.configure();
  fork
    recall_monitor();
  join_none
  for (int variant = 0; variant < 2; variant++) begin
    cz_line_t base;
    int sharers[$];
    string kind;
    kind = variant == 0 ? "pointer" : "coarse";
    // Pointer entry S2 (A, 1): two targets. Coarse entry over groups 0
    // and 2 (nodes 0 to 2 and 8 to 10): six targets.
    sharers = variant == 0 ? '{0, 1} : '{0, 1, 2, 3, 5};
    base = new_line();
    fill_set(base, 1, DIR_WAYS - 1);
    for (int iter = 0; iter < 6; iter++) begin
      cz_line_t line;
      cz_line_t miss;
      cz_tb_op upgrade;
      cz_tb_op trigger;
      int offset;
      int reads_before;
      longint unsigned start_cycle;
      line = set_mate(base, 100 + iter);
      miss = set_mate(base, 200 + iter);
      foreach (sharers[i]) load(sharers[i], line);
      env.wait_idle(20000, "victim_upgrade setup");
      reads_before = rm.reads_of(line);
      start_cycle = env.cycle;
      offset = 4 * iter + 2;
      if (offset < 0) begin
        upgrade = start(a_tile, OP_STORE, line);
        env.wait_cycles(-offset);
        trigger = start(c_tile, OP_LOAD, miss);
      end else begin
        trigger = start(c_tile, OP_LOAD, miss);
        env.wait_cycles(offset);
        upgrade = start(a_tile, OP_STORE, line);
      end
      env.wait_op(upgrade);
      env.wait_op(trigger);
      env.wait_idle(20000, "victim_upgrade round");
      foreach (recall_log[i]) begin
        if (recall_log[i].line != line || recall_log[i].tile != a_tile ||
            recall_log[i].cycle < start_cycle || !recall_log[i].on_upgrade)
          continue;
        hits[variant]++;
        rm.hit($sformatf("victim_recall_on_pending_upgrade_%s", kind));
        rm.note($sformatf("%s victim: recall met the Upgrade at offset %0d", kind, offset));
        if (recall_log[i].upgrade_accepted) begin
          in_agent[variant]++;
          rm.hit($sformatf("victim_recall_on_upgrade_in_agent_%s", kind));
        end
        // The victim's way is gone, so the Upgrade misses and is served
        // as a GetM from memory
        if (upgrade.fill_kind != FILL_M || rm.reads_of(line) == reads_before) begin
          rm.error($sformatf(
                   "%s victim %h: Upgrade after the recall ended with %s and %0d memory reads",
                   kind,
                   line,
                   upgrade.fill_kind.name(),
                   rm.reads_of(
                       line
                   ) - reads_before
                   ));
        end else begin
          rm.hit($sformatf("victim_upgrade_getm_from_memory_%s", kind));
        end
        break;
      end
      // Both lines join the full set with more recall targets than the next
      // test line
      share_all(line, variant == 0);
      share_all(miss, variant == 0);
    end
    rm.note($sformatf(
            "%s victims: %0d recalls met a pending Upgrade, %0d of them in the agent",
            kind,
            hits[variant],
            in_agent[variant]
            ));
  end
  rm.note($sformatf("%0d recall probes, %0d victims", recall_probes, victims));
  env.finish();
endtask

// A PutM crossing a forwarded GetM, and a PutE crossing a forwarded GetS or
// GetM, while tile C's miss in the same full set recalls the line
task t_put_cross_recall();
  int a_tile;
  int b_tile;
  int c_tile;
  cz_line_t base;
  int crossings[3];
  int with_recall[3];
  int n;
  if (env.k != 3) $fatal(1, "put_cross_recall is written for K = 3");
  a_tile = 0;
  b_tile = 4;
  c_tile = 8;
  env.configure();
  fork
    recall_monitor();
  join_none
  base = new_line();
  fill_set(base, 1, DIR_WAYS - 1);
  n = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int request_offset = -4; request_offset <= 4; request_offset += 4) begin
      for (int miss_offset = 50; miss_offset <= 70; miss_offset += 20) begin
        cz_line_t line;
        cz_line_t miss;
        cz_tb_op put;
        cz_tb_op other;
        cz_tb_op trigger;
        int reads_before;
        int probes_before;
        longint unsigned start_cycle;
        string name;
        n++;
        line = set_mate(base, 100 + n);
        miss = set_mate(base, 300 + n);
        if (kind == 0) store(a_tile, line, FILL_M);
        else load(a_tile, line, FILL_E);
        env.wait_idle(20000, "put_cross_recall setup");
        reads_before = rm.reads_of(line);
        probes_before = env.l2[a_tile].probes_with_copy(line);
        start_cycle = env.cycle;
        if (request_offset < 0) begin
          other = start(b_tile, kind == 1 ? OP_LOAD : OP_STORE, line);
          env.wait_cycles(-request_offset);
          put = start(a_tile, OP_EVICT, line);
          env.wait_cycles(miss_offset);
        end else begin
          put = start(a_tile, OP_EVICT, line);
          env.wait_cycles(request_offset);
          other = start(b_tile, kind == 1 ? OP_LOAD : OP_STORE, line);
          env.wait_cycles(miss_offset);
        end
        trigger = start(c_tile, OP_LOAD, miss);
        env.wait_op(put);
        env.wait_op(other);
        env.wait_op(trigger);
        env.wait_idle(20000, "put_cross_recall round");
        // The forward crossed the Put when the other tile got the line
        // without a memory read while A's L2 saw no probe with a copy
        if (env.l2[a_tile].probes_with_copy(line) == probes_before &&
            other.fill_valid_cycle != 0 && !read_between(line, start_cycle, other.fill_valid_cycle)) begin
          crossings[kind]++;
          name = kind == 0 ? "putm_crossing_fwdgetm" : (kind == 1 ? "pute_crossing_fwdgets" :
              "pute_crossing_fwdgetm");
          rm.hit(name);
          if (recalls_of(line, -1, other.fill_valid_cycle) > 0) begin
            with_recall[kind]++;
            rm.hit({name, "_with_recall"});
            rm.note($sformatf("%s with a recall at offsets %0d and %0d", name, request_offset,
                              miss_offset));
          end
        end
        share_all(line, 1'b1);
        share_all(miss, 1'b1);
      end
    end
  end
  rm.note($sformatf(
          "Puts crossing a forward: %p, of them with a recall of the line after it: %p",
          crossings,
          with_recall
          ));
  rm.note($sformatf("%0d recall probes, %0d victims", recall_probes, victims));
  env.finish();
endtask

// Memory reads of a line seen between two cycles, from the bridges' log
function bit read_between(cz_line_t line, longint unsigned from, longint unsigned to);
  return rm.mem_read_cycle.exists(line) && rm.mem_read_cycle[line] >= from &&
      rm.mem_read_cycle[line] <= to;
endfunction

// Random traffic on lines crowded into a few directory sets, so that
// victims and their recalls run all the time, with floors on both counts
task t_random_victims();
  cz_line_t pool[$];
  int min_victims;
  int min_recalls;
  int bases;
  min_victims = 50;
  min_recalls = 100;
  void'($value$plusargs("min_victims=%d", min_victims));
  void'($value$plusargs("min_recalls=%d", min_recalls));
  env.configure();
  fork
    recall_monitor();
  join_none
  line_pool(cfg.lines, pool);
  bases = 2;
  for (int b = 0; b < bases; b++) begin
    cz_line_t base;
    base = new_line();
    pool.push_back(base);
    for (int i = 1; i < DIR_WAYS + 8; i++) pool.push_back(set_mate(base, i));
  end
  start_random(cfg.ops, pool);
  env.wait_idle(cfg.max_cycles, "random traffic on crowded sets");
  rm.note($sformatf("%0d recall probes, %0d victims", recall_probes, victims));
  if (victims < min_victims) rm.error($sformatf("%0d victims, fewer than %0d", victims, min_victims));
  if (recall_probes < min_recalls) begin
    rm.error($sformatf("%0d recall probes, fewer than %0d", recall_probes, min_recalls));
  end
  env.finish();
endtask

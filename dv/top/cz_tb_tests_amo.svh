// AMO tests at the top level
class cz_tb_tests_amo extends cz_tb_tests;
  typedef struct {
    cz_line_t line;
    cz_amo_e op;
    bit dw;
    logic [OFFSET_W-1:0] offset;
    logic [63:0] operand;
    string cover_name;
  } amo_job_t;

  function new(cz_tb_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "amo_ops": t_amo_ops();
      "amo_cases": t_amo_cases();
      "amo_contention": t_amo_contention();
      "amo_stale_wb": t_amo_stale_wb();
      "amo_reset": t_amo_reset();
      "amo_single": t_amo_single();
      default: found = 1'b0;
    endcase
  endtask

  // Memory contents of a line that no one has touched yet
  function void preset(cz_line_t line, line_data_t data);
    if (rm.touched.exists(line)) $fatal(1, "preset of a line already in use");
    env.mem.lines[line] = data;
  endfunction

  function cz_tb_op amo(int tile, cz_line_t line, cz_amo_e op, bit dw, logic [OFFSET_W-1:0] offset,
                        logic [63:0] operand);
    cz_tb_op handle;
    handle = env.l2[tile].add_amo(line, op, dw, offset, operand);
    // Misaligned and unknown requests go out as given
    handle.offset = offset;
    handle.amo_op = op;
    return handle;
  endfunction

  task amo_wait(int tile, amo_job_t job);
    cz_tb_op op;
    op = amo(tile, job.line, job.op, job.dw, job.offset, job.operand);
    env.wait_op(op);
    if (op.fill_kind != FILL_AMO) rm.error($sformatf("AMO on line %h not answered by FILL_AMO", job.line));
    else if (!op.fill_err && job.cover_name != "") rm.hit(job.cover_name);
  endtask

  // Each tile works through its own list of AMOs, one at a time
  task run_jobs(amo_job_t jobs[$], int tiles);
    amo_job_t per_tile[][$];
    per_tile = new[tiles];
    foreach (jobs[i]) per_tile[i%tiles].push_back(jobs[i]);
    fork
      begin
        for (int t = 0; t < tiles; t++) begin
          fork
            automatic int tile = t;
            begin
              for (int j = 0; j < per_tile[tile].size(); j++) amo_wait(tile, per_tile[tile][j]);
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  function string amo_cover(bit dw, logic [OFFSET_W-1:0] offset, logic [63:0] old,
                            logic [63:0] operand, cz_amo_e op);
    if (op == AMO_ADD) begin
      if (dw && old[63] && operand[63] && (old + operand) < old) return "amo_add_carry_63";
      if (!dw && ({1'b0, old[31:0]} + {1'b0, operand[31:0]}) >> 32 != 0) return "amo_add_carry_31";
    end
    if (!dw) return $sformatf("amo_word_at_beat_offset_%0d", offset % 16);
    return "";
  endfunction

  // Hand-worked results, so that the model's own operations are checked too
  function void check_model_ops();
    typedef struct {
      cz_amo_e op;
      bit dw;
      logic [63:0] old;
      logic [63:0] operand;
      logic [63:0] result;
    } case_t;
    case_t cases[$];
    cases = '{
        '{AMO_ADD, 1'b0, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h0},
        '{AMO_ADD, 1'b1, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h0},
        '{AMO_ADD, 1'b1, 64'h0000_0000_ffff_ffff, 64'h1, 64'h0000_0001_0000_0000},
        '{AMO_MIN, 1'b0, 64'hffff_ffff_8000_0000, 64'h1, 64'hffff_ffff_8000_0000},
        '{AMO_MINU, 1'b0, 64'hffff_ffff_8000_0000, 64'hffff_ffff_0000_0001, 64'h1},
        '{AMO_MAX, 1'b1, 64'h8000_0000_0000_0000, 64'h0, 64'h0},
        '{AMO_MAXU, 1'b1, 64'h8000_0000_0000_0000, 64'h0, 64'h8000_0000_0000_0000},
        '{AMO_MAXU, 1'b0, 64'h0000_0000_7fff_ffff, 64'h0000_0000_8000_0000, 64'hffff_ffff_8000_0000},
        '{AMO_SWAP, 1'b0, 64'h5, 64'hdead_beef_0000_0007, 64'h7},
        '{AMO_XOR, 1'b1, 64'hff00, 64'h0ff0, 64'hf0f0},
        '{AMO_AND, 1'b1, 64'hff00, 64'h0ff0, 64'h0f00},
        '{AMO_OR, 1'b1, 64'hff00, 64'h0ff0, 64'hfff0}
    };
    foreach (cases[i]) begin
      logic [63:0] got;
      got = rm.amo_calc(cases[i].op, cases[i].dw, cases[i].old, cases[i].operand);
      if (!cases[i].dw) got = {32'b0, got[31:0]};
      if (got !== (cases[i].dw ? cases[i].result : {32'b0, cases[i].result[31:0]})) begin
        rm.error($sformatf("model AMO %s: %h", cases[i].op.name(), got));
      end
    end
  endfunction

  // Every operation at both sizes on boundary operands, each word offset of
  // a beat, both halves of a doubleword; then misaligned and unknown ones
  task t_amo_ops();
    logic [63:0] edges_dw[$];
    logic [63:0] edges_w[$];
    amo_job_t jobs[$];
    cz_line_t line;
    line_data_t data;
    int slot;
    int per_line;
    check_model_ops();
    env.configure();
    edges_dw = '{64'h0, 64'h1, 64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000, '1,
                 64'h0000_0000_ffff_ffff, 64'h0000_0000_8000_0000};
    edges_w = '{64'h0, 64'h1, 64'h7fff_ffff, 64'h8000_0000, 64'hffff_ffff, 64'h0000_ffff,
                64'h0000_0000_7fff_fffe};
    for (int size = 0; size < 2; size++) begin
      logic [63:0] edges[$];
      edges = size ? edges_dw : edges_w;
      per_line = size ? 8 : 16;
      slot = per_line;
      for (int op = 0; op <= int'(AMO_MAXU); op++) begin
        foreach (edges[a]) begin
          foreach (edges[b]) begin
            amo_job_t job;
            logic [OFFSET_W-1:0] offset;
            if (slot == per_line) begin
              if (jobs.size() > 0) preset(line, data);
              line = new_line();
              data = env.mem.pattern(line);
              slot = 0;
            end
            offset = OFFSET_W'(slot * (size ? 8 : 4));
            if (size) data[offset*8+:64] = edges[a];
            else data[offset*8+:32] = edges[a][31:0];
            job.line = line;
            job.op = cz_amo_e'(op);
            job.dw = size;
            job.offset = offset;
            job.operand = edges[b];
            // The high half of a word operand is not part of it
            if (!size && (a + b) % 2 == 1) job.operand[63:32] = $urandom;
            job.cover_name = amo_cover(size, offset, edges[a], edges[b], job.op);
            jobs.push_back(job);
            slot++;
          end
        end
      end
    end
    preset(line, data);
    run_jobs(jobs, int'(env.tiles));
    rm.note($sformatf("%0d AMOs on boundary operands", jobs.size()));

    // Requests that must end with err set and leave the line alone. Home
    // may log them, which the interface specification leaves open.
    env.irq_allowed = 1'b1;
    jobs.delete();
    for (int i = 0; i < 12; i++) begin
      amo_job_t job;
      job.line = new_line();
      job.dw = i % 2;
      job.op = cz_amo_e'($urandom_range(8));
      job.operand = {$urandom, $urandom};
      job.cover_name = "";
      case (i / 2)
        0: job.offset = job.dw ? 6'd4 : 6'd2;
        1: job.offset = job.dw ? 6'd1 : 6'd3;
        2: job.offset = job.dw ? 6'd62 : 6'd61;
        default: begin
          job.offset = job.dw ? 6'd8 : 6'd12;
          job.op = cz_amo_e'(9 + i % 7);
        end
      endcase
      if (i % 3 == 0) load((i + 1) % env.tiles, job.line);
      jobs.push_back(job);
    end
    run_jobs(jobs, int'(env.tiles));
    env.finish();
  endtask

  // An AMO meeting every state the line can be in
  task t_amo_cases();
    cz_line_t line;
    cz_tb_op op;
    int dead;
    int requester;
    int sharers[$];
    int tiles;
    tiles = int'(env.tiles);
    dead = tiles > 4 ? 4 : -1;
    if (dead >= 0) rm.tile_live[dead] = 1'b0;
    env.plan_remap();
    env.configure(1'b1);

    for (int round = 0; round < 4; round++) begin
      requester = round % 2 == 0 ? 0 : tiles - 1;

      // Held in M by another tile
      line = new_line();
      store(1, line, FILL_M);
      run_one(requester, line);
      expect_state(1, line, L2_STATE_I, "AMO to a line in M elsewhere");
      if (probes(1, line, PROBE_INV) == 1) rm.hit("amo_line_in_m_elsewhere");

      // Held in E by another tile
      line = new_line();
      load(1, line, FILL_E);
      run_one(requester, line);
      expect_state(1, line, L2_STATE_I, "AMO to a line in E elsewhere");

      // Shared by every live tile but the requester: a coarse entry whose
      // group holds the dead tile
      line = new_line();
      sharers.delete();
      for (int t = 0; t < tiles; t++) if (t != requester && rm.tile_live[t]) sharers.push_back(t);
      foreach (sharers[i]) load(sharers[i], line);
      run_one(requester, line);
      foreach (sharers[i]) expect_state(sharers[i], line, L2_STATE_I, "AMO to a coarse line");
      if (sharers.size() >= 5 && dead >= 0) rm.hit("amo_coarse_with_dead_tile");

      // The requester itself holds the line in S, in E and in M
      line = new_line();
      load(requester, line);
      load(2, line, FILL_S);
      run_one(requester, line);
      expect_state(requester, line, L2_STATE_I, "AMO from a tile holding S");
      expect_state(2, line, L2_STATE_I, "AMO from a tile holding S");
      if (probes(requester, line, PROBE_INV) == 1) rm.hit("amo_requester_in_s");
      line = new_line();
      load(requester, line, FILL_E);
      run_one(requester, line);
      expect_state(requester, line, L2_STATE_I, "AMO from a tile holding E");
      line = new_line();
      store(requester, line, FILL_M);
      run_one(requester, line);
      expect_state(requester, line, L2_STATE_I, "AMO from a tile holding M");
      if (probes(requester, line, PROBE_INV) == 1) rm.hit("amo_requester_in_m");

      // Later accesses see the result
      load(2, line, FILL_E);
    end

    // The owner's PutM crossing the AMO, swept over the offset between them
    for (int offset = -6; offset < 30; offset += 3) begin
      int reads_before;
      int writes_before;
      int probes_before;
      cz_tb_op evict_op;
      line = new_line();
      store(0, line, FILL_M);
      reads_before = rm.reads_of(line);
      writes_before = rm.writes_of(line);
      probes_before = env.l2[0].probes_with_copy(line);
      if (offset < 0) begin
        op = amo_random(2, line);
        env.wait_cycles(-offset);
        evict_op = start(0, OP_EVICT, line);
      end else begin
        evict_op = start(0, OP_EVICT, line);
        env.wait_cycles(offset);
        op = amo_random(2, line);
      end
      env.wait_op(op);
      env.wait_op(evict_op);
      env.wait_idle();
      if (env.l2[0].probes_with_copy(line) > probes_before) begin
        rm.hit("amo_probe_before_putm");
      end else if (rm.reads_of(line) == reads_before) begin
        rm.hit("amo_crossing_putm");
        expect_count($sformatf("line %h: memory writes after an AMO crossed a PutM", line),
                     rm.writes_of(line) - writes_before, 1);
      end else begin
        rm.hit("amo_after_putm");
      end
      load(3, line, FILL_E);
    end
    env.finish();
  endtask

  // A valid AMO of random operation, size and offset
  function cz_tb_op amo_random(int tile, cz_line_t line);
    bit dw;
    dw = $urandom_range(1);
    return amo(tile, line, cz_amo_e'($urandom_range(8)), dw,
               OFFSET_W'($urandom_range(7) * 8 + (dw ? 0 : 4 * $urandom_range(1))),
               {$urandom, $urandom});
  endfunction

  task run_one(int tile, cz_line_t line);
    cz_tb_op op;
    op = amo_random(tile, line);
    env.wait_op(op);
    if (op.fill_kind != FILL_AMO || op.fill_err) begin
      rm.error($sformatf("AMO by tile %0d on line %h: %s err %0b", tile, line, op.fill_kind.name(),
                         op.fill_err));
    end
  endtask

  // Every live tile adds to one word several times at once. The final value
  // is the sum of every operand and the old values are all different.
  task t_amo_contention();
    cz_line_t line;
    logic [OFFSET_W-1:0] offset;
    logic [31:0] start_value;
    logic [31:0] sum;
    cz_tb_op ops[$];
    bit seen[logic [63:0]];
    int rounds;
    line_data_t data;
    env.configure();
    rounds = cfg.ops;
    line = new_line();
    offset = 6'd44;
    start_value = 32'h7fff_0000;
    data = env.mem.pattern(line);
    data[offset*8+:32] = start_value;
    preset(line, data);
    sum = start_value;
    for (int r = 0; r < rounds; r++) begin
      foreach (env.l2[t]) begin
        logic [31:0] operand;
        if (!rm.tile_live[t]) continue;
        operand = 32'(t * 64 + r + 1) * 32'h101;
        sum += operand;
        ops.push_back(amo(t, line, AMO_ADD, 1'b0, offset, {32'hdead_beef, operand}));
      end
    end
    foreach (ops[i]) env.wait_op(ops[i], cfg.max_cycles);
    foreach (ops[i]) begin
      if (ops[i].fill_err) rm.error("contended AMOADD completed with err");
      if (seen.exists(ops[i].amo_old)) begin
        rm.error($sformatf("two contended AMOADDs returned the old value %h", ops[i].amo_old));
      end
      seen[ops[i].amo_old] = 1'b1;
    end
    data = rm.gold(line);
    if (data[offset*8+:32] !== sum) begin
      rm.error($sformatf("after %0d AMOADDs the word is %h, expected %h", ops.size(),
                         data[offset*8+:32], sum));
    end else if (seen.size() == ops.size()) begin
      rm.hit("amo_contention_exact");
    end
    rm.note($sformatf("%0d contended AMOADDs in %0d cycles", ops.size(),
                      ops[$].done_cycle - ops[0].issue_cycle));
    load(0, line, FILL_E);
    env.finish();
  endtask

  // A coarse recall for an AMO reaches a tile whose writeback buffer still
  // holds a copy that another tile has since overwritten. Tile A's PutM
  // leaves after B's GetM, the sharers' GetS and the AMO have reached home,
  // so it waits behind all of them while A's buffer holds the old data.
  task t_amo_stale_wb();
    int a_tile;
    int b_tile;
    int amo_tile;
    int readers[$];
    int tiles;
    tiles = int'(env.tiles);
    if (tiles < 9) $fatal(1, "the stale writeback case needs at least 9 tiles");
    env.configure();
    a_tile = 0;
    b_tile = 4;
    amo_tile = 8;
    // Tile 1 shares A's coarse group, so the recall goes to A
    readers = '{1, 2, 3, 5, 6, 7};
    for (int round = 0; round < 12; round++) begin
      cz_line_t line;
      cz_tb_op b_op;
      cz_tb_op a_op;
      cz_tb_op amo_op;
      cz_tb_op reads[$];
      int writes_before;
      line = new_line();
      store(a_tile, line, FILL_M);
      writes_before = rm.writes_of(line);
      b_op = start(b_tile, OP_STORE, line, FILL_M);
      env.wait_cycles(6);
      foreach (readers[i]) reads.push_back(start(readers[i], OP_LOAD, line));
      env.wait_cycles(4);
      amo_op = amo_random(amo_tile, line);
      env.wait_cycles(1 + round);
      a_op = start(a_tile, OP_EVICT, line);
      env.wait_op(a_op);
      env.wait_op(b_op);
      foreach (reads[i]) env.wait_op(reads[i]);
      env.wait_op(amo_op);
      env.wait_idle();
      // Reached when A's buffer served B's forward, so its PutM was stale
      // and never written (one copy-back and the AMO's write remain), and
      // the buffer was still held when home answered the AMO
      if (env.l2[a_tile].probes_with_copy(line) == 0 && a_op.accept_cycle > amo_op.accept_cycle &&
          a_op.accept_cycle < b_op.fill_valid_cycle && a_op.accept_cycle < amo_op.fill_valid_cycle &&
          rm.writes_of(line) - writes_before == 2) begin
        rm.hit("amo_recall_stale_writeback");
      end
      load(2, line);
    end
    env.finish();
  endtask

  // One AMO at a time from each tile at each word of a line no tile holds
  task t_amo_single();
    env.configure();
    for (int t = 0; t < int'(env.tiles); t++) begin
      for (int offset = 0; offset < LINE_BYTES; offset += 4) begin
        cz_tb_op op;
        cz_line_t line;
        int errors_before;
        line = new_line();
        errors_before = rm.errors;
        op = amo(t, line, AMO_ADD, 1'b0, 6'(offset), 64'h1);
        env.wait_op(op);
        load(t, line);
        if (rm.errors == errors_before) rm.hit("amo_single_uncached");
      end
    end
    env.finish();
  endtask

  // Reset in AMO traffic; AMOs in the first cycle after each reset
  task t_amo_reset();
    cz_line_t pool[$];
    env.configure();
    for (int round = 0; round < 3; round++) begin
      cz_tb_op first[$];
      line_pool(cfg.lines, pool);
      start_random(cfg.ops, pool);
      env.wait_cycles(800 + $urandom_range(800));
      rm.note($sformatf("reset in AMO traffic, round %0d", round));
      env.reset_left = 5 + $urandom_range(10);
      env.wait_cycles(2);
      env.wait_reset_done();
      foreach (env.l2[t]) first.push_back(amo_random(t, new_line()));
      env.configure();
      foreach (first[i]) begin
        env.wait_op(first[i]);
        if (first[i].fill_kind == FILL_AMO && !first[i].fill_err &&
            first[i].req_cycle <= env.reset_end_cycle + 1) begin
          rm.hit("amo_first_cycle_after_reset");
        end
      end
      line_pool(cfg.lines, pool);
      start_random(cfg.ops / 4, pool);
      env.wait_idle(cfg.max_cycles, "AMO traffic after reset");
      rm.hit("amo_reset_in_traffic");
    end
    env.finish();
  endtask
endclass

// Directed and random tests, chosen by +test=NAME
class cz_tb_tests;
  cz_tb_env env;
  cz_tb_ref rm;
  cz_tb_cfg cfg;
  bit used[cz_line_t];

  function new(cz_tb_env env);
    this.env = env;
    this.rm  = env.rm;
    this.cfg = env.cfg;
  endfunction

  task run(string name);
    case (name)
      "smoke": t_smoke();
      "txn": t_txn();
      "races": t_races();
      "amo": t_amo();
      "first_cycle": t_first_cycle();
      "dma": t_dma();
      "regs": t_regs();
      "sock_regs": t_sock_regs();
      "latency": t_latency();
      "coarse": t_coarse();
      "dr1": t_dr1();
      "dr2": t_dr2();
      "hot": t_hot();
      "random": t_random();
      "axi_err": t_axi_err();
      "reset_mid": t_reset_mid();
      "paths": t_paths();
      default: begin
        bit found;
        run_more(name, found);
        if (!found) run_races(name, found);
        if (!found) run_die(name, found);
        if (!found) $fatal(1, "unknown test %s", name);
      end
    endcase
    check_covers();
  endtask

  // Tests of derived classes
  virtual task run_more(string name, output bit found);
    found = 1'b0;
  endtask

  // Cover points a test line requires, as +cover=a,b,c
  function void check_covers();
    string list;
    string name;
    if (!$value$plusargs("cover=%s", list)) return;
    name = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (name != "" && rm.covered(name) == 0)
          rm.error($sformatf("cover point %s not hit", name));
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
  endfunction

  // Lines

  function cz_line_t new_line(int home = -1, int bridge = -1);
    cz_line_t line;
    do begin
      line = cz_line_t'({$urandom, $urandom});
    end while ((home >= 0 && rm.home_tile(
        line
    ) != home) || (bridge >= 0 && rm.bridge_of(
        line
    ) != bridge) || used.exists(
        line
    ));
    used[line] = 1'b1;
    return line;
  endfunction

  // Same home, bridge and low 24 bits as the base, so the same directory set
  function cz_line_t set_mate(cz_line_t base, int n);
    logic [5:0] a;
    logic [5:0] b;
    a = 6'(n % 63 + 1);
    b = 6'(n / 63);
    return base ^ (cz_line_t'(a) << 24) ^ (cz_line_t'(b) << 30) ^ (cz_line_t'(a ^ b) << 36);
  endfunction

  // Operations

  function cz_tb_op start(int tile, cz_tb_op_e kind, cz_line_t line, int expect_fill = -1);
    cz_tb_op op;
    op = env.l2[tile].add_op(kind, line);
    if (expect_fill >= 0) begin
      op.has_expect  = 1'b1;
      op.expect_fill = cz_fill_e'(expect_fill);
    end
    return op;
  endfunction

  task load(int tile, cz_line_t line, int expect_fill = -1);
    env.wait_op(start(tile, OP_LOAD, line, expect_fill));
  endtask

  task store(int tile, cz_line_t line, int expect_fill = -1);
    env.wait_op(start(tile, OP_STORE, line, expect_fill));
  endtask

  task evict(int tile, cz_line_t line);
    env.wait_op(start(tile, OP_EVICT, line));
  endtask

  function void expect_state(int tile, cz_line_t line, cz_l2_state_e state, string step);
    if (env.l2[tile].state_of(line) != state) begin
      rm.error($sformatf(
               "%s: tile %0d holds line %h in %s, expected %s",
               step,
               tile,
               line,
               env.l2[tile].state_of(
                   line
               ).name(),
               state.name()
               ));
    end
  endfunction

  function int probes(int tile, cz_line_t line, cz_probe_e kind);
    return env.l2[tile].probes_seen(line, kind);
  endfunction

  function int all_probes(cz_line_t line);
    int count;
    count = 0;
    foreach (env.l2[t]) count += env.l2[t].probes_seen(line, PROBE_INV, 1'b1);
    return count;
  endfunction

  function void expect_count(string what, int seen, int expect_value);
    if (seen != expect_value)
      rm.error($sformatf("%s: %0d, expected %0d", what, seen, expect_value));
  endfunction

  function void start_random(int ops, cz_line_t pool[$]);
    int active;
    active = cfg.active_tiles > 0 ? cfg.active_tiles : int'(env.tiles);
    foreach (env.l2[t]) begin
      if (!rm.tile_live[t] || t >= active) continue;
      env.l2[t].pool = pool;
      env.l2[t].random_left = ops;
      env.l2[t].random_on = 1'b1;
    end
  endfunction

  function void line_pool(int count, ref cz_line_t pool[$]);
    pool.delete();
    for (int i = 0; i < count; i++) pool.push_back(new_line());
  endfunction

  // Tests

  task t_smoke();
    cz_line_t line;
    env.configure();
    foreach (env.l2[t]) begin
      line = new_line();
      load(t, line, FILL_E);
      store(t, line);
      line = new_line();
      store(t, line, FILL_M);
    end
    env.finish();
  endtask

  // Each transaction type and forward path on one line at a time
  task t_txn();
    cz_line_t line;
    int prior;
    env.configure();

    // GetS to I, to E (forward), to S
    line = new_line();
    load(0, line, FILL_E);
    load(1, line, FILL_S);
    expect_count("GetS to E: PROBE_SHARE at the owner", probes(0, line, PROBE_SHARE), 1);
    expect_state(0, line, L2_STATE_S, "GetS to E");
    prior = all_probes(line);
    load(2, line, FILL_S);
    expect_count("GetS to S: probes", all_probes(line), prior);

    // GetM to S invalidates every sharer
    store(3, line, FILL_M);
    for (int t = 0; t < 3; t++) begin
      expect_count($sformatf("GetM to S: PROBE_INV at tile %0d", t), probes(t, line, PROBE_INV), 1);
      expect_state(t, line, L2_STATE_I, "GetM to S");
    end

    // GetS to M: copy-back, then memory must hold the data once both drop S
    load(0, line, FILL_S);
    expect_count("GetS to M: PROBE_SHARE at the owner", probes(3, line, PROBE_SHARE), 1);
    evict(0, line);
    evict(3, line);
    env.wait_idle();
    if (env.mem.read(line) !== rm.gold(line))
      rm.error("GetS to M: memory lacks the copied-back data");

    // GetM to M and to E
    line = new_line();
    store(2, line, FILL_M);
    store(1, line, FILL_M);
    expect_count("GetM to M: PROBE_INV at the owner", probes(2, line, PROBE_INV), 1);
    line = new_line();
    load(0, line, FILL_E);
    store(3, line, FILL_M);
    expect_count("GetM to E: PROBE_INV at the owner", probes(0, line, PROBE_INV), 1);

    // Store to E needs no request
    line = new_line();
    load(1, line, FILL_E);
    prior = rm.covered("req_L2_UPGRADE") + rm.covered("req_L2_GETM");
    store(1, line);
    expect_count("store to E: requests", rm.covered("req_L2_UPGRADE") + rm.covered("req_L2_GETM"),
                 prior);

    // Upgrade named by a pointer, with and without another sharer
    line = new_line();
    load(0, line, FILL_E);
    load(1, line, FILL_S);
    store(0, line, FILL_UPGRADE);
    expect_count("Upgrade: PROBE_INV at the other sharer", probes(1, line, PROBE_INV), 1);
    line = new_line();
    load(2, line, FILL_E);
    load(3, line, FILL_S);
    evict(2, line);
    store(3, line, FILL_UPGRADE);
    expect_count("Upgrade: PROBE_INV at the silent evictor", probes(2, line, PROBE_INV), 1);

    // PutE, then GetS to the same line. An eviction ends at the L2 port,
    // so we wait for the Put to reach home. A GetS that gets there first
    // is forwarded to the writeback buffer and rightly gets FILL_S.
    line = new_line();
    load(2, line, FILL_E);
    evict(2, line);
    env.wait_idle();
    load(3, line, FILL_E);
    load(2, line, FILL_S);

    // PutM, then GetS gets the written data from memory
    line = new_line();
    store(1, line, FILL_M);
    evict(1, line);
    env.wait_idle();
    load(0, line, FILL_E);
    load(1, line, FILL_S);
    store(3, line, FILL_M);
    env.finish();
  endtask

  // Races on one line, swept over the offset between the two requests
  task t_races();
    cz_line_t line;
    cz_tb_op first;
    cz_tb_op second;
    int crossings;
    env.configure();

    // Two Upgrades: the loser is invalidated while its Upgrade waits
    for (int offset = 0; offset < 8; offset++) begin
      line = new_line();
      load(0, line);
      load(1, line);
      first = start(0, OP_STORE, line);
      env.wait_cycles(offset);
      second = start(1, OP_STORE, line);
      env.wait_op(first);
      env.wait_op(second);
      if (!((first.fill_kind == FILL_UPGRADE && second.fill_kind == FILL_M) ||
            (first.fill_kind == FILL_M && second.fill_kind == FILL_UPGRADE))) begin
        rm.error($sformatf(
                 "two Upgrades at offset %0d ended %s and %s",
                 offset,
                 first.fill_kind.name(),
                 second.fill_kind.name()
                 ));
      end
    end

    // Upgrade against a GetM from a tile that dropped its S copy
    for (int offset = 0; offset < 8; offset++) begin
      line = new_line();
      load(2, line);
      load(3, line);
      evict(3, line);
      second = start(3, OP_STORE, line, FILL_M);
      env.wait_cycles(offset);
      first = start(2, OP_STORE, line);
      env.wait_op(first);
      env.wait_op(second);
    end

    // PutM against another tile's GetM, and PutE against GetS and GetM
    crossings = 0;
    for (int offset = -6; offset < 30; offset += 2) begin
      for (int kind = 0; kind < 3; kind++) begin
        int reads_before;
        int writes_before;
        int probes_before;
        line = new_line();
        if (kind == 0) store(0, line);
        else load(0, line, FILL_E);
        reads_before  = rm.reads_of(line);
        writes_before = rm.writes_of(line);
        probes_before = env.l2[0].probes_with_copy(line);
        if (offset < 0) begin
          second = start(1, kind == 1 ? OP_LOAD : OP_STORE, line);
          env.wait_cycles(-offset);
          first = start(0, OP_EVICT, line);
        end else begin
          first = start(0, OP_EVICT, line);
          env.wait_cycles(offset);
          second = start(1, kind == 1 ? OP_LOAD : OP_STORE, line);
        end
        env.wait_op(first);
        env.wait_op(second);
        env.wait_idle();
        if (env.l2[0].probes_with_copy(line) > probes_before) begin
          rm.hit("race_probe_before_put_accepted");
        end else if (rm.reads_of(line) == reads_before) begin
          crossings++;
          rm.hit(kind == 0 ? "race_putm_crossing_fwdgetm" : "race_pute_crossing_forward");
          if (kind == 0 && rm.writes_of(line) != writes_before) begin
            rm.error($sformatf("line %h: PutM crossing a forward was written to memory", line));
          end
        end else begin
          rm.hit("race_put_before_request");
        end
      end
    end
    rm.note($sformatf("%0d Puts crossed a forward", crossings));

    // PutM from a tile that is no longer the owner: its last beat is held
    // until another tile has taken the line
    for (int i = 0; i < 2; i++) begin
      int writes_before;
      line = new_line();
      store(0, line);
      writes_before = rm.writes_of(line);
      env.l2[0].putm_last_delay = 400;
      first = start(0, OP_EVICT, line);
      env.wait_cycles(20);
      second = start(1, OP_STORE, line, FILL_M);
      env.wait_op(second);
      env.wait_op(first);
      env.l2[0].putm_last_delay = 0;
      env.wait_idle();
      expect_count($sformatf("line %h: memory writes from a stale PutM", line), rm.writes_of(line),
                   writes_before);
      load(2, line, FILL_S);
    end

    held_put_races();
    env.finish();
  endtask

  // A Put held at the L2 port. Tile 0 first evicts enough M lines of one
  // home to take all of that slice's line buffers while memory is slow, so
  // the next four PutMs wait there and keep tile 0's writeback buffers until
  // memory answers. The target line has another home, and tile 1's GetS or
  // GetM for it is swept over offsets from the target's own eviction, past
  // the end of its wait.
  task held_put_races();
    int crowd_home;
    int target_home;
    int crowd_puts;
    int held_latency;
    int hits[3];
    int longest_wait;
    crowd_home   = 3;
    target_home  = 1;
    crowd_puts   = 11;
    held_latency = 400;
    longest_wait = 0;
    for (int offset = 0; offset <= 450; offset += 50) begin
      for (int kind = 0; kind < 3; kind++) begin
        cz_line_t line;
        cz_line_t crowd[$];
        cz_tb_op fills[$];
        cz_tb_op evictions[$];
        cz_tb_op target;
        cz_tb_op other;
        int reads_before;
        int writes_before;
        int probes_before;
        int saved_min;
        int saved_max;
        bit held_at_request;

        // Setup with normal memory
        line = new_line(target_home);
        for (int i = 0; i < crowd_puts; i++) crowd.push_back(new_line(crowd_home));
        foreach (crowd[i]) fills.push_back(start(0, OP_STORE, crowd[i], FILL_M));
        foreach (fills[i]) env.wait_op(fills[i]);
        if (kind == 0) store(0, line, FILL_M);
        else load(0, line, FILL_E);
        env.wait_idle(20000, "held Put setup");
        reads_before = rm.reads_of(line);
        writes_before = rm.writes_of(line);
        probes_before = env.l2[0].probes_with_copy(line);

        // Crowd the home, then evict the target behind it
        saved_min = cfg.mem_lat_min;
        saved_max = cfg.mem_lat_max;
        cfg.mem_lat_min = held_latency;
        cfg.mem_lat_max = held_latency;
        foreach (crowd[i]) evictions.push_back(start(0, OP_EVICT, crowd[i]));
        target = start(0, OP_EVICT, line);
        while (target.req_cycle == 0 && !target.done) env.wait_cycles(1);
        env.wait_cycles(offset);
        held_at_request = !target.done;
        other = start(1, kind == 1 ? OP_LOAD : OP_STORE, line);
        env.wait_op(target);
        env.wait_op(other);
        foreach (evictions[i]) env.wait_op(evictions[i]);
        cfg.mem_lat_min = saved_min;
        cfg.mem_lat_max = saved_max;
        env.wait_idle(20000, "held Put round");
        if (target.accept_cycle > target.req_cycle &&
            int'(target.accept_cycle - target.req_cycle) > longest_wait) begin
          longest_wait = int'(target.accept_cycle - target.req_cycle);
        end

        // The forward found the line in the L2: the requester gets the L2's
        // data with no memory access, and the Put is discarded
        if (env.l2[0].probes_with_copy(line) > probes_before) begin
          hits[kind]++;
          rm.hit("race_probe_before_put_accepted");
          if (other.fill_kind != (kind == 1 ? FILL_S : FILL_M)) begin
            rm.error(
                $sformatf(
                "held Put of line %h: tile 1 got %s after the forward", line, other.fill_kind.name()
                ));
          end
          expect_count($sformatf("held Put of line %h: memory reads", line), rm.reads_of(line),
                       reads_before);
          expect_count($sformatf("held Put of line %h: memory writes", line), rm.writes_of(line),
                       writes_before);
        end else if (rm.reads_of(line) == reads_before) begin
          rm.hit(kind == 0 ? "race_putm_crossing_fwdgetm" : "race_pute_crossing_forward");
          if (kind == 0 && rm.writes_of(line) != writes_before) begin
            rm.error($sformatf("line %h: PutM crossing a forward was written to memory", line));
          end
        end else begin
          rm.hit("race_put_before_request");
        end
        if (held_at_request && env.l2[0].probes_with_copy(line) == probes_before) begin
          rm.note($sformatf("held Put, kind %0d, offset %0d: no probe found the line", kind, offset
                  ));
        end
        expect_state(0, line, L2_STATE_I, "held Put");
      end
    end
    rm.note($sformatf(
            "held Puts: forwards served by the L2 %0d, %0d and %0d, longest wait %0d cycles",
            hits[0],
            hits[1],
            hits[2],
            longest_wait
            ));
  endtask

  // AMOs complete with err set and touch nothing
  task t_amo();
    cz_line_t line;
    cz_tb_op op;
    int probes_before;
    int mem_before;
    env.configure();
    for (int state = 0; state < 4; state++) begin
      for (int i = 0; i < 4; i++) begin
        int tile;
        tile = i;
        line = new_line();
        case (state)
          1: begin
            load(tile, line);
            load((tile + 1) % 4, line);
          end
          2: load(tile, line, FILL_E);
          3: store(tile, line, FILL_M);
          default: ;
        endcase
        probes_before = all_probes(line);
        mem_before = rm.reads_of(line) + rm.writes_of(line);
        op = env.l2[tile].add_amo(
            line,
            cz_amo_e'($urandom_range(
                8
            )),
            $urandom_range(
                1
            ),
            6'($urandom),
            {
              $urandom, $urandom
            }
        );
        env.wait_op(op);
        if (op.fill_kind != FILL_AMO) rm.error("AMO not answered by FILL_AMO");
        if (cfg.amo_expect_err) begin
          expect_count("probes caused by an AMO without the AMO unit", all_probes(line),
                       probes_before);
          env.wait_cycles(50);
          expect_count("memory accesses caused by an AMO without the AMO unit", rm.reads_of(line
                       ) + rm.writes_of(line), mem_before);
        end
        load(tile, line);
      end
    end
    env.finish();
  endtask

  // Requests from the first cycle after reset, before and after the commit
  task t_first_cycle();
    for (int round = 0; round < 2; round++) begin
      int accepted[];
      logic [31:0] id;
      bit dma_done;
      accepted = new[env.tiles];
      if (round > 0) begin
        env.reset_left = 10;
        env.wait_cycles(2);
      end
      foreach (env.l2[t]) begin
        env.l2[t].max_out = 20;
        for (int i = 0; i < 20; i++) void'(start(t, i % 3 == 0 ? OP_STORE : OP_LOAD, new_line()));
      end
      env.wait_reset_done();
      dma_done = 1'b0;
      fork
        begin
          env.dma.read(5'd1, 48'h1000, 3, AXI_BURST_INCR, AXI_RESP_DECERR);
          dma_done = 1'b1;
        end
      join_none
      env.apb.read(env.apb.REG_ID, id);
      if (id !== 32'h435a_0100) rm.error($sformatf("ID read in the first cycles: %h", id));
      env.wait_cycles(700);
      foreach (env.l2[t]) begin
        if (env.l2[t].completed != 0) begin
          rm.error($sformatf(
                   "tile %0d completed %0d requests before the commit", t, env.l2[t].completed));
        end
        accepted[t] = 0;
        foreach (env.l2[t].pend[line]) accepted[t] += env.l2[t].pend[line].op.accept_cycle != 0;
        if (accepted[t] > AGENT_MSHRS + AGENT_WBS) begin
          rm.error($sformatf(
                   "tile %0d took %0d requests before the commit, more than %0d",
                   t,
                   accepted[t],
                   AGENT_MSHRS + AGENT_WBS
                   ));
        end
      end
      rm.note($sformatf("round %0d: requests taken before the commit by tile: %p", round, accepted
              ));
      env.configure();
      env.wait_idle(50000, "requests from the first cycle");
      while (!dma_done) env.wait_cycles(1);
      foreach (env.l2[t]) begin
        if (env.l2[t].completed != 20) begin
          rm.error($sformatf("tile %0d completed %0d of 20 requests", t, env.l2[t].completed));
        end
        env.l2[t].completed = 0;
        env.l2[t].max_out   = cfg.max_out;
      end
      rm.hit("first_cycle_requests_done");
    end
    env.finish();
  endtask

  // The DMA port answers every burst with DECERR
  task t_dma();
    cz_line_t pool[$];
    env.configure();
    line_pool(8, pool);
    start_random(40, pool);
    for (int i = 0; i < 12; i++) begin
      logic [1:0] burst;
      int len;
      burst = i % 3 == 0 ? AXI_BURST_FIXED : (i % 3 == 1 ? AXI_BURST_INCR : AXI_BURST_WRAP);
      len   = i % 3 == 2 ? 3 : $urandom_range(15);
      fork
        env.dma.read(5'(i), {$urandom, $urandom} & 48'hffff_ffff_fff0, len, burst, AXI_RESP_DECERR);
        env.dma.write(5'(i + 7), {$urandom, $urandom} & 48'hffff_ffff_fff0, len, burst,
                      AXI_RESP_DECERR);
      join
    end
    env.finish();
  endtask

  // Reset values seen at the top, PSLVERR and wait states
  task t_regs();
    logic [63:0] real_nodes;
    logic [31:0] config_value;
    bit ft;
    bit amo;
    bit iop;
    bit sock;
    env.wait_reset_done();
    real_nodes = env.node_mask(1'b0);
    ft = 1'b1;
    amo = 1'b1;
    iop = 1'b1;
    sock = 1'b1;
`ifdef CZ_NO_FT
    ft = 1'b0;
`endif
`ifdef CZ_NO_AMO
    amo = 1'b0;
`endif
`ifdef CZ_NO_IOP
    iop = 1'b0;
`endif
`ifdef CZ_NO_SOCK
    sock = 1'b0;
`endif
    config_value = 32'(env.k) | (32'(env.tiles) << 8) | (32'(ft) << 16) | (32'(amo) << 17) |
        (32'(iop) << 18) | (32'(ft) << 19) | (32'(sock) << 20);
    env.apb.read_check(env.apb.REG_ID, 32'h435a_0100, '1, 1);
    env.apb.read_check(env.apb.REG_CONFIG, config_value, '1, 1);
    env.apb.read_check(env.apb.REG_STATUS, 32'h4, '1, 1);
    env.apb.read_check(env.apb.REG_ROUTER_ALIVE_LO, real_nodes[31:0]);
    env.apb.read_check(env.apb.REG_ROUTER_ALIVE_HI, real_nodes[63:32]);
    env.apb.read_check(env.apb.REG_TILE_LIVE_LO, real_nodes[31:0]);
    env.apb.read_check(env.apb.REG_TILE_LIVE_HI, real_nodes[63:32]);
    for (int i = 0; i < 64; i++) begin
      env.apb.read_check(12'(env.apb.REG_REMAP + 4 * i), 32'(tile_node(env.k, i % env.tiles)));
    end
    env.apb.read_check(env.apb.REG_ERR_INFO, 32'h0, '1, 4);
    env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'h0, '1, 4);
    env.apb.read_check(env.apb.REG_CONTROL, 32'h0, '1, 1);
    env.apb.read_check(env.apb.REG_ERR_CLEAR, 32'h0, '1, 1);
    begin
      logic [31:0] data;
      env.apb.read(12'h03c, data, 1'b1);
      env.apb.read(12'h070, data, 1'b1);
      env.apb.read(12'h0fc, data, 1'b1);
      env.apb.read(12'h101, data, 1'b1);
      env.apb.read(12'h200, data, 1'b1);
      env.apb.read(12'hffc, data, 1'b1);
      env.apb.write(12'h0f0, 32'hffff_ffff, 1'b1);
      env.apb.write(12'h104, 32'h0000_0003, 1'b0, 1);
      env.apb.read_check(12'h104, 32'h3);
      env.apb.write(env.apb.REG_ID, 32'h0, 1'b0);
      env.apb.read_check(env.apb.REG_ID, 32'h435a_0100);
    end
    env.apb.write(12'h104, 32'(tile_node(env.k, 1 % env.tiles)));
    env.configure();
    env.apb.read_check(env.apb.REG_STATUS, 32'h5, 32'h7);

    // A write during a commit waits for it
    env.apb.write(env.apb.REG_CONTROL, 32'h1);
    begin
      longint unsigned start;
      start = env.cycle;
      env.apb.write(env.apb.REG_IRQ_ENABLE, 32'h3f);
      if (env.cycle - start < env.tiles + 60) begin
        rm.error(
            $sformatf(
            "write during a commit finished after %0d cycles, before the commit", env.cycle - start
            ));
      end
    end
    env.finish();
  endtask

  // Bridge registers at the top, with the link port tied off: reset values,
  // refused SOCKET writes, LINK_STATUS and LINK_ERR from node K-1 with the
  // link down, training alone with two sockets, and the remap check
  task t_sock_regs();
    localparam logic [11:0] REG_SOCKET = 12'h080;
    localparam logic [11:0] REG_LINK_CTRL = 12'h084;
    localparam logic [11:0] REG_LINK_STATUS = 12'h088;
    localparam logic [11:0] REG_LINK_ERR = 12'h08c;
    localparam logic [31:0] STATE_DOWN = 32'd0;
    localparam logic [31:0] STATE_TRAINING = 32'd2;
    localparam int unsigned SWEEP_CYCLES = 600;
    int unsigned sock_node;
    int unsigned index;
    logic [31:0] info;
    bit sock;
    sock = 1'b1;
`ifdef CZ_NO_SOCK
    sock = 1'b0;
`endif
    sock_node = env.k - 1;
    env.wait_reset_done();

    // Reset values; the strap is 0 here
    env.apb.read_check(REG_SOCKET, 32'h0000_2f01, '1, 1);
    env.apb.read_check(REG_LINK_CTRL, 32'h0, '1, 1);
    env.apb.read_check(REG_LINK_STATUS, STATE_DOWN, '1, 4);
    env.apb.read_check(REG_LINK_ERR, 32'h0, '1, 4);

    // Refused writes change nothing
    env.apb.write(REG_SOCKET, 32'h0000_2f03, 1'b1, 1);
    env.apb.write(REG_SOCKET, 32'h0000_0e01, 1'b1, 1);
    env.apb.write(REG_SOCKET, 32'h0000_3001, 1'b1, 1);
    if (!sock) env.apb.write(REG_SOCKET, 32'h0000_2802, 1'b1, 1);
    env.apb.read_check(REG_SOCKET, 32'h0000_2f01, '1, 1);

    // Enabled with one socket, the link stays down
    env.configure();
    env.apb.write(REG_LINK_CTRL, 32'h1);
    env.wait_cycles(SWEEP_CYCLES);
    env.apb.read_check(REG_LINK_STATUS, STATE_DOWN, '1, 4);
    env.apb.write(REG_SOCKET, 32'h0000_2801, 1'b1, 1);
    env.apb.write(REG_LINK_CTRL, 32'h0);
    if (!sock) begin
      env.apb.read_check(REG_LINK_STATUS, 32'h0, '1, 4);
      env.finish();
      return;
    end

    // Two sockets with a remap table that leaves node K-1 out: the end
    // trains alone, holding no credits and seeing no mismatch
    env.apb.write(REG_SOCKET, 32'h0000_2802);
    env.apb.read_check(REG_SOCKET, 32'h0000_2802, '1, 1);
    for (int i = 0; i < 64; i++) begin
      if (rm.remap_tile[i] == sock_node) begin
        env.apb.write(12'(env.apb.REG_REMAP + 4 * i), 32'(tile_node(env.k, 0)));
      end
    end
    env.apb.commit(env.tiles);
    env.apb.read_check(env.apb.REG_STATUS, 32'h1, 32'h43);
    env.apb.write(REG_LINK_CTRL, 32'h1);
    env.wait_cycles(SWEEP_CYCLES);
    env.apb.read_check(REG_LINK_STATUS, STATE_TRAINING, '1, 4);
    env.apb.read_check(REG_LINK_ERR, 32'h0, '1, 4);
    env.apb.write(REG_SOCKET, 32'h0000_2f01, 1'b1, 1);
    env.apb.write(REG_LINK_CTRL, 32'h0);
    env.wait_cycles(64);
    env.apb.read_check(REG_LINK_STATUS, STATE_DOWN, '1, 4);

    // A remap entry that names node K-1 is a configuration error, logged at
    // node K-1 with its index, and the link does not train
    index = 5;
    env.apb.write(12'(env.apb.REG_REMAP + 4 * index), 32'(sock_node));
    env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
    env.apb.commit(env.tiles);
    env.apb.read_check(env.apb.REG_STATUS, 32'h41, 32'h43);
    env.apb.write(env.apb.REG_RB_NODE, 32'(sock_node));
    info = 32'h1 | (32'(ERR_CONFIG) << 4) | (32'h1 << 16);
    env.apb.read_check(env.apb.REG_ERR_INFO, info, '1, 4);
    env.apb.read_check(env.apb.REG_ERR_LINE_LO, 32'(index), '1, 4);
    env.apb.read_check(env.apb.REG_ERR_CAUSE, 32'h100, '1, 4);
    env.apb.write(REG_LINK_CTRL, 32'h1);
    env.wait_cycles(SWEEP_CYCLES);
    env.apb.read_check(REG_LINK_STATUS, STATE_DOWN, '1, 4);

    // Back to one socket and the reset table
    env.apb.write(REG_LINK_CTRL, 32'h0);
    env.apb.write(REG_SOCKET, 32'h0000_2f01);
    for (int i = 0; i < 64; i++) begin
      env.apb.write(12'(env.apb.REG_REMAP + 4 * i), 32'(tile_node(env.k, rm.remap_tile[i])));
    end
    env.apb.commit(env.tiles);
    env.apb.read_check(env.apb.REG_STATUS, 32'h1, 32'h43);
    env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
    env.apb.write(env.apb.REG_IRQ_STATUS, 32'h1ff);
    env.apb.read_check(REG_LINK_ERR, 32'h0, '1, 4);
    env.finish();
  endtask

  // Zero-load latency of three transactions, measured at the L2 and memory ports
  task t_latency();
    cz_tb_op op;
    cz_line_t line;
    int tile;
    env.configure();
    tile = 0;
    for (int b = 0; b < NUM_BRIDGES; b++) begin
      int bridge_tile;
      bridge_tile = node_tile(env.k, cz_bridge_node(env.k, 2'(b)));
      if (rm.tile_live[bridge_tile]) begin
        tile = bridge_tile;
        line = new_line(tile, b);
        break;
      end
    end
    // GetS to I, home and bridge in the requesting tile
    op = start(tile, OP_LOAD, line, FILL_E);
    env.wait_op(op);
    report_latency("GetS miss, local home and bridge: request to memory read",
                   rm.mem_read_cycle[line] - op.accept_cycle);
    report_latency("GetS miss, local home and bridge: request to fill",
                   op.fill_valid_cycle - op.accept_cycle);
    // GetS to S, a directory hit whose first message is the memory read
    load((tile + 1) % env.tiles, line, FILL_S);
    evict(tile, line);
    evict((tile + 1) % env.tiles, line);
    env.wait_idle();
    op = start(tile, OP_LOAD, line, FILL_S);
    env.wait_op(op);
    report_latency("GetS directory hit on S, local home and bridge: request to memory read",
                   rm.mem_read_cycle[line] - op.accept_cycle);
    report_latency("GetS directory hit on S: request to fill",
                   op.fill_valid_cycle - op.accept_cycle);
    evict(tile, line);
    env.finish();
  endtask

  function void report_latency(string what, longint unsigned cycles);
    $display("LATENCY %0d cycles: %s", cycles, what);
    rm.hit("latency_measured");
  endfunction

  // Pointer overflow into coarse entries, with a dead tile in a group
  task t_coarse();
    cz_line_t line;
    int dead;
    int sharers[$];
    int requester;
    dead = env.tiles > 4 ? 4 : -1;
    if (dead >= 0) rm.tile_live[dead] = 1'b0;
    env.plan_remap();
    env.configure(1'b1);
    for (int round = 0; round < int'(env.tiles); round++) begin
      requester = round;
      if (!rm.tile_live[requester]) continue;
      line = new_line();
      sharers.delete();
      foreach (env.l2[t]) if (t != requester && rm.tile_live[t]) sharers.push_back(t);
      foreach (sharers[i]) load(sharers[i], line);
      if (round % 2 == 0) begin
        store(requester, line, FILL_M);
      end else begin
        load(requester, line, FILL_S);
        store(requester, line, FILL_M);
      end
      foreach (sharers[i]) begin
        if (probes(sharers[i], line, PROBE_INV) == 0) begin
          rm.error($sformatf(
                   "coarse GetM by tile %0d: sharer %0d not invalidated", requester, sharers[i]));
        end
        expect_state(sharers[i], line, L2_STATE_I, "coarse GetM");
      end
    end
    env.finish();
  endtask

  // Design review 1: an Upgrade that reaches a coarse entry after its copy
  // was invalidated and the entry became coarse again must get data. Tile
  // A's agent is first filled with reads that memory holds back, as many as
  // it takes, so that A's Upgrade stays presented at the L2 port while the
  // Inv arrives and is taken only after memory is released.
  task t_dr1();
    cz_line_t line;
    cz_tb_op upgrade;
    cz_tb_op block_ops[$];
    int a_tile;
    int b_tile;
    int sharers[$];
    int later[$];
    int capacity;
    rm.tile_live[4] = 1'b0;
    env.plan_remap();
    env.configure(1'b1);
    a_tile = 0;
    b_tile = 8;
    sharers = '{0, 1, 2, 3, 5};
    later = '{1, 2, 3, 5, 6};
    held_capacity(a_tile, capacity);
    line = new_line();
    foreach (sharers[i]) load(sharers[i], line);

    env.l2[a_tile].max_out = capacity + 2;
    for (int i = 0; i < capacity; i++) begin
      cz_line_t blocker;
      blocker = new_line();
      cz_tb_axi_mem::hold_line[blocker] = 1'b1;
      block_ops.push_back(start(a_tile, OP_LOAD, blocker));
    end
    env.wait_cycles(300);
    foreach (block_ops[i]) begin
      if (block_ops[i].accept_cycle == 0) rm.error("DR1: a held read was not taken by the agent");
    end
    upgrade = start(a_tile, OP_STORE, line, FILL_M);
    env.wait_cycles(50);

    // B takes the line, then other tiles make it coarse again
    store(b_tile, line, FILL_M);
    if (env.l2[a_tile].state_of(line) != L2_STATE_I) rm.error("DR1: tile A was not invalidated");
    foreach (later[i]) load(later[i], line, FILL_S);
    if (upgrade.req_cycle == 0 || upgrade.accept_cycle != 0 || upgrade.done ||
        env.l2[a_tile].probes_seen(line, PROBE_INV) == 0) begin
      rm.error("DR1: the sequence was not reached (Upgrade not held at the L2 port)");
    end else begin
      rm.hit("dr1_sequence");
    end
    cz_tb_axi_mem::hold_line.delete();
    env.wait_op(upgrade);
    foreach (block_ops[i]) env.wait_op(block_ops[i]);
    env.l2[a_tile].max_out = cfg.max_out;
    env.finish();
  endtask

  // Requests a tile's agent takes while its trackers wait on memory: reads
  // held back by memory are offered until one stays at the port
  task held_capacity(input int tile, output int capacity);
    cz_tb_op ops[$];
    env.l2[tile].max_out = AGENT_MSHRS + AGENT_WBS + 8;
    for (int i = 0; i < AGENT_MSHRS + AGENT_WBS + 8; i++) begin
      cz_line_t blocker;
      blocker = new_line();
      cz_tb_axi_mem::hold_line[blocker] = 1'b1;
      ops.push_back(start(tile, OP_LOAD, blocker));
    end
    env.wait_cycles(400);
    capacity = 0;
    foreach (ops[i]) capacity += ops[i].accept_cycle != 0;
    rm.note($sformatf("tile %0d takes %0d reads while memory holds them back", tile, capacity));
    if (capacity >= ops.size()) rm.error("the agent took every held read");
    cz_tb_axi_mem::hold_line.delete();
    foreach (ops[i]) env.wait_op(ops[i]);
    env.l2[tile].max_out = cfg.max_out;
  endtask

  // Design review 2: fill backpressure while a GetM, a forward and a victim
  // recall meet the line
  task t_dr2();
    cz_line_t line;
    cz_tb_op  held;
    cz_tb_op  others[$];
    env.configure();
    for (int round = 0; round < 4; round++) begin
      line = new_line();
      store(0, line, FILL_M);
      env.l2[1].fill_hold_until = env.cycle + 1500;
      held = start(1, round % 2 == 0 ? OP_STORE : OP_LOAD, line);
      env.wait_cycles(100);
      others.delete();
      others.push_back(start(2, OP_LOAD, line));
      others.push_back(start(3, OP_STORE, line));
      // Fill the line's directory set so that victims are chosen
      for (int i = 0; i < 2 * DIR_WAYS; i++) begin
        others.push_back(start(2 + i % 2, OP_LOAD, set_mate(line, round * 64 + i)));
      end
      env.wait_op(held);
      if (held.done_cycle < env.l2[1].fill_hold_until) rm.error("DR2: fill taken while held");
      foreach (others[i]) begin
        env.wait_op(others[i]);
        if (others[i].line == line && others[i].done_cycle < held.done_cycle) begin
          rm.error("DR2: another request for the line completed before the held fill");
        end
      end
      rm.hit("dr2_round");
    end
    env.finish();
  endtask

  // Design review 3 at the top: many tiles on one line and on one hot set
  task t_hot();
    cz_line_t pool [$];
    cz_line_t base;
    env.configure();
    base = new_line();
    pool.push_back(base);
    for (int i = 0; i < 2 * DIR_WAYS + 8; i++) pool.push_back(set_mate(base, i));
    start_random(cfg.ops, pool);
    env.wait_idle(cfg.max_cycles, "hot set traffic");
    pool.delete();
    pool.push_back(base);
    start_random(cfg.ops / 2, pool);
    env.wait_idle(cfg.max_cycles, "one-line traffic");
    env.finish();
  endtask

  task t_random();
    cz_line_t pool[$];
    env.configure();
    line_pool(cfg.lines, pool);
    start_random(cfg.ops, pool);
    env.wait_idle(cfg.max_cycles, "random traffic");
    env.finish();
  endtask

  // One AMO from each tile on a line that no cache holds, with the line's
  // memory read failed. Fill errors in random traffic leave their lines
  // unchecked, so random AMOs cannot be counted on to meet a failed read.
  task amo_read_errors();
    int active;
    active = cfg.active_tiles > 0 ? cfg.active_tiles : int'(env.tiles);
    foreach (env.l2[t]) begin
      cz_line_t line;
      cz_tb_op op;
      int bridge;
      if (!rm.tile_live[t] || t >= active) continue;
      line = new_line();
      bridge = rm.bridge_of(line);
      env.bridge[bridge].fail_read[line] = 1'b1;
      op = env.l2[t].add_amo(line, AMO_ADD, 1'b0, '0, 64'h1);
      env.wait_op(op);
      if (env.bridge[bridge].fail_read.exists(line)) begin
        rm.error($sformatf("tile %0d AMO on uncached line %h did not read memory", t, line));
        env.bridge[bridge].fail_read.delete(line);
      end else if (!op.fill_err) begin
        rm.error($sformatf(
                 "tile %0d AMO on line %h ended without err after a failed memory read", t, line));
      end
    end
  endtask

  // Memory errors: fills carry err, the bridge logs ERR_AXI and interrupts
  task t_axi_err();
    cz_line_t pool[$];
    logic [31:0] status;
    logic [31:0] pending_lo;
    logic [31:0] pending_hi;
    logic [63:0] pending;
    int errors_seen;
    env.irq_allowed = 1'b1;
    env.configure();
    line_pool(cfg.lines, pool);
    start_random(cfg.ops, pool);
    env.wait_idle(cfg.max_cycles, "random traffic with memory errors");
    if (cfg.amo_pct > 0 && !cfg.amo_expect_err) amo_read_errors();
    errors_seen = 0;
    foreach (env.bridge[b]) errors_seen += env.bridge[b].read_errors + env.bridge[b].write_errors;
    env.wait_cycles(10);
    env.apb.read(env.apb.REG_IRQ_STATUS, status);
    if (errors_seen > 0) begin
      if (!status[env.apb.CAUSE_AXI]) rm.error("memory errors injected but IRQ_STATUS.AXI clear");
      if (env.apb.vif.irq !== 1'b1) rm.error("memory errors injected but no interrupt");
      env.apb.read(env.apb.REG_ERR_PENDING_LO, pending_lo);
      env.apb.read(env.apb.REG_ERR_PENDING_HI, pending_hi);
      foreach (env.bridge[b]) begin
        cz_node_t node;
        logic [31:0] info;
        node = cz_bridge_node(env.k, 2'(b));
        if (env.bridge[b].read_errors + env.bridge[b].write_errors == 0) continue;
        pending = {pending_hi, pending_lo};
        if (!pending[node]) begin
          rm.error($sformatf("bridge %0d saw errors but ERR_PENDING bit %0d is clear", b, node));
        end
        env.apb.write(env.apb.REG_RB_NODE, 32'(node));
        env.apb.read(env.apb.REG_ERR_INFO, info);
        if (!info[0] || info[7:4] != ERR_AXI) begin
          rm.error($sformatf(
                   "bridge %0d node %0d ERR_INFO %h, expected a valid ERR_AXI record", b, node, info
                   ));
        end
      end
      rm.hit("axi_error_logged");
    end
    env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
    env.apb.write(env.apb.REG_IRQ_STATUS, 32'h3f);
    env.wait_cycles(8);
    if (env.apb.vif.irq !== 1'b0) rm.error("interrupt still high after clearing every cause");
    env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'h0);
    cfg.mem_read_err  = 0;
    cfg.mem_write_err = 0;
    env.finish();
  endtask

  // Reset in the middle of traffic, then a new run from memory's contents
  task t_reset_mid();
    cz_line_t pool[$];
    env.configure();
    for (int round = 0; round < 3; round++) begin
      line_pool(cfg.lines, pool);
      start_random(cfg.ops, pool);
      env.wait_cycles(1500 + $urandom_range(1000));
      rm.note($sformatf("reset in traffic, round %0d", round));
      env.reset_left = 5 + $urandom_range(10);
      env.wait_cycles(2);
      env.wait_reset_done();
      // The first cycle after reset already carries requests
      line_pool(cfg.lines, pool);
      start_random(cfg.ops / 4, pool);
      env.configure();
      env.wait_idle(cfg.max_cycles, "traffic after reset");
      rm.hit("reset_in_traffic");
    end
    env.finish();
  endtask

  // The reference paper's 7 by 7 fault set (its nodes are numbered 7*y + x):
  // minimal fault-free path counts for every pair of alive routers, by the
  // paper's formula and hop by hop, and the tiles firmware must fuse off
  task t_paths();
    cz_tb_paths paths;
    int failed_links[$];
    int dead_paper;
    int pairs;
    int unreachable;
    int fused[$];
    logic [63:0] unreach[64];
    logic [63:0] alive;
    logic [31:0] config_value;
    if (env.k != 7) $fatal(1, "the paper's fault set is for a 7 by 7 mesh");
    failed_links = '{
        3,
        4,
        8,
        15,
        9,
        16,
        11,
        12,
        11,
        18,
        17,
        24,
        23,
        24,
        24,
        31,
        24,
        25,
        30,
        37,
        32,
        39,
        33,
        40,
        36,
        37,
        44,
        45
    };
    dead_paper = 24;
    paths = new(env.k);
    paths.node_dead[8*(dead_paper/7)+dead_paper%7] = 1'b1;
    for (int i = 0; i < failed_links.size(); i += 2) begin
      int a;
      int b;
      a = failed_links[i];
      b = failed_links[i+1];
      paths.fail_link(a % 7, a / 7, b % 7, b / 7);
    end
    for (int n = 0; n < 64; n++) begin
      env.router_dead[n]  = paths.node_dead[n];
      env.east_failed[n]  = paths.east_failed[n];
      env.south_failed[n] = paths.south_failed[n];
    end

    // Count every ordered pair
    pairs = 0;
    unreachable = 0;
    foreach (unreach[n]) unreach[n] = '0;
    for (int s = 0; s < int'(env.tiles); s++) begin
      for (int d = 0; d < int'(env.tiles); d++) begin
        int sx;
        int sy;
        int dx;
        int dy;
        longint by_formula;
        longint direct;
        sx = s % env.k;
        sy = s / env.k;
        dx = d % env.k;
        dy = d / env.k;
        if (s == d || paths.node_dead[8*sy+sx] || paths.node_dead[8*dy+dx]) continue;
        by_formula = paths.count_formula(sx, sy, dx, dy);
        direct = paths.count_direct(sx, sy, dx, dy);
        pairs++;
        if (by_formula != direct) begin
          rm.error($sformatf(
                   "paths (%0d,%0d) to (%0d,%0d): formula %0d, hop by hop %0d",
                   sx,
                   sy,
                   dx,
                   dy,
                   by_formula,
                   direct
                   ));
        end
        if (direct == 0) begin
          unreachable++;
          unreach[8*sy+sx][8*dy+dx] = 1'b1;
        end
      end
    end
    rm.note($sformatf(
            "%0d ordered pairs of alive routers, %0d without a minimal fault-free path",
            pairs,
            unreachable
            ));

    // Firmware fuses off the tile with the most unreachable partners until
    // every live pair is connected
    for (int t = 0; t < int'(env.tiles); t++) begin
      rm.tile_live[t] = !paths.node_dead[tile_node(env.k, t)];
    end
    forever begin
      int worst;
      int worst_count;
      worst = -1;
      worst_count = 0;
      for (int t = 0; t < int'(env.tiles); t++) begin
        int count;
        cz_node_t node;
        if (!rm.tile_live[t]) continue;
        node  = tile_node(env.k, t);
        count = 0;
        for (int u = 0; u < int'(env.tiles); u++) begin
          cz_node_t other;
          other = tile_node(env.k, u);
          if (u != t && rm.tile_live[u]) count += unreach[node][other] + unreach[other][node];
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
    rm.note($sformatf("tiles fused off beside the dead one: %p", fused));
    rm.hit("paths_counted");

    // The hardware's unreachable report after a wave
    env.plan_remap();
    env.configure(1'b1, 1'b1);
    env.apb.read(env.apb.REG_CONFIG, config_value);
    // The report names live destinations only (interface specification,
    // UNREACH_LO and UNREACH_HI)
    alive = env.node_mask(1'b1) & ~env.router_dead;
    if (!config_value[env.apb.CONFIG_WAVE]) begin
      rm.error("the reachability wave is not built, so its report cannot be compared");
    end else begin
      for (int t = 0; t < int'(env.tiles); t++) begin
        cz_node_t node;
        logic [31:0] low;
        logic [31:0] high;
        logic [63:0] report;
        node = tile_node(env.k, t);
        if (paths.node_dead[node]) continue;
        env.apb.write(env.apb.REG_RB_NODE, 32'(node));
        env.apb.read(env.apb.REG_UNREACH_LO, low);
        env.apb.read(env.apb.REG_UNREACH_HI, high);
        report = {high, low};
        if (report !== (unreach[node] & alive)) begin
          rm.error($sformatf(
                   "node %0d reports unreachable %h, the path count gives %h",
                   node,
                   report,
                   unreach[node] & alive
                   ));
        end
      end
    end

    // This test skips env.finish(), which prints the cover counts
    rm.report();
  endtask

  // Races and victims, and the harvested dies
  `include "cz_tb_tests_races.svh"
  `include "cz_tb_tests_die.svh"
endclass

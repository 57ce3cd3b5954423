// Two-socket tests, chosen by +test=NAME
class cz_sock_tests;
  cz_sock_env env;
  cz_sock_ref rm;
  cz_sock_cfg cfg;
  int unsigned k;
  int tiles;
  int corner;
  bit used[cz_line_t];

  function new(cz_sock_env env);
    this.env = env;
    this.rm = env.rm;
    this.cfg = env.cfg;
    this.k = env.k;
    this.tiles = int'(env.tiles);
    this.corner = int'(env.k) - 1;
  endfunction

  task run(string name);
    case (name)
      "one": t_one();
      "link_up": t_link_up();
      "remote_txn": t_remote_txn();
      "tile_k1": t_tile_k1();
      "random": t_random();
      "random_err": t_random_err();
      "link_bp": t_random();
      "link_down": t_link_down(1'b0);
      "link_cut": t_link_down(1'b1);
      "link": t_link();
      "reset": t_reset();
      "first_cycle": t_first_cycle();
      "amo_dma": t_amo_dma();
      "races": t_races();
      "giveup_buffers": t_giveup_buffers();
      "victim_overtake": t_victim_overtake();
      "small_dir": t_random();
      "stream_read": t_stream_read();
      "both_stream": t_both_stream();
      "snoop_meets_remote_wait": t_snoop_meets_remote_wait();
      "link_down_open_snoop": t_restart_cases(0);
      "restart_snoop_nocopy": t_restart_cases(1);
      "restart_owner_request": t_restart_cases(2);
      "pute_snoop_cross": t_pute_snoop_cross();
      "local_gets_downgrade": t_local_gets_downgrade();
      "downgrade_then_remote_gets": t_downgrade_then_remote_gets();
      "victim_then_remote_gets": t_victim_then_remote_gets();
      "snoop_passes_remote": t_snoop_passes_remote();
      "snoop_cuts_in": t_snoop_cuts_in();
      "snoop_behind_request_in_pipe": t_snoop_behind_request_in_pipe();
      "agent_tracker_per_line": t_agent_tracker_per_line();
      "giveup_snoop": t_giveup_snoop();
      "snoop_behind_local": t_snoop_behind_local();
      "coarse_remote": t_coarse_remote();
      "home_reset_stale_copy": t_home_reset_stale_copy();
      "amo_rejected": t_amo_rejected();
      "error_copies_flushed": t_error_copies_flushed();
      "error_upgrade_flushed": t_error_upgrade_flushed();
      "err_copy_lock": t_err_copy_lock();
      "err_copy_held_fill": t_err_copy_held_fill();
      "status_settle": t_status_settle();
      default: $fatal(1, "unknown test %s", name);
    endcase
    check_covers();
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

  // A fresh line homed in socket home. With slice set, its home tile there;
  // with set_base given, the same directory set as that line.
  function cz_line_t new_line(int home, int slice = -1);
    cz_line_t line;
    do begin
      line = cz_line_t'({$urandom, $urandom});
      line[cfg.sock_bit-OFFSET_W] = 1'(home);
    end while ((slice >= 0 && env.side[home].remap_tile[cz_fold6(
        line
    )] != slice) || used.exists(
        line
    ));
    used[line] = 1'b1;
    return line;
  endfunction

  // Same home socket and low 24 bits, so the same directory set
  function cz_line_t set_mate(cz_line_t base, int n);
    logic [5:0] a;
    logic [5:0] b;
    cz_line_t line;
    a = 6'(n % 63 + 1);
    b = 6'(n / 63);
    line = base ^ (cz_line_t'(a) << 24) ^ (cz_line_t'(b) << 30);
    used[line] = 1'b1;
    return line;
  endfunction

  // A line whose home slice is the same under the reset remap table and
  // under the firmware's, and not node K-1, so a request sent before the
  // commit reaches the right home
  function cz_line_t stable_line(int home);
    cz_line_t line;
    do
    line = new_line(home);
    while (cz_fold6(
        line
    ) % tiles != env.side[home].remap_tile[cz_fold6(
        line
    )]);
    return line;
  endfunction

  function void line_pool(int count, int home, ref cz_line_t pool[$]);
    for (int i = 0; i < count; i++) pool.push_back(new_line(home < 0 ? i % 2 : home));
  endfunction

  // Operations

  function cz_tb_op start(int s, int t, cz_tb_op_e kind, cz_line_t line, int expect_fill = -1);
    cz_tb_op op;
    op = env.side[s].l2[t].add_op(kind, line);
    if (expect_fill >= 0) begin
      op.has_expect  = 1'b1;
      op.expect_fill = cz_fill_e'(expect_fill);
    end
    return op;
  endfunction

  function cz_tb_op start_amo(int s, int t, cz_line_t line, cz_amo_e amo_op = AMO_ADD);
    return env.side[s].l2[t].add_amo(line, amo_op, $urandom_range(1), 6'($urandom),
                                     {$urandom, $urandom});
  endfunction

  task load(int s, int t, cz_line_t line, int expect_fill = -1);
    env.wait_op(start(s, t, OP_LOAD, line, expect_fill));
  endtask

  task store(int s, int t, cz_line_t line, int expect_fill = -1);
    env.wait_op(start(s, t, OP_STORE, line, expect_fill));
  endtask

  task evict(int s, int t, cz_line_t line);
    env.wait_op(start(s, t, OP_EVICT, line));
  endtask

  task wait_all(cz_tb_op ops[$], int timeout = 20000);
    foreach (ops[i]) env.wait_op(ops[i], timeout);
  endtask

  function void expect_state(int s, int t, cz_line_t line, cz_l2_state_e state, string step);
    if (env.side[s].l2[t].state_of(line) != state) begin
      rm.error($sformatf(
               "%s: socket %0d tile %0d holds line %h in %s, expected %s",
               step,
               s,
               t,
               line,
               env.side[s].l2[t].state_of(
                   line
               ).name(),
               state.name()
               ));
    end
  endfunction

  function void expect_count(string what, int seen, int expect_value);
    if (seen != expect_value)
      rm.error($sformatf("%s: %0d, expected %0d", what, seen, expect_value));
  endfunction

  // DMA writes started and not yet answered, by line
  cz_tb_dma_xfer dma_writes[cz_line_t][$];

  function bit dma_write_open(cz_line_t line);
    if (!dma_writes.exists(line)) return 1'b0;
    for (int i = dma_writes[line].size() - 1; i >= 0; i--) begin
      if (dma_writes[line][i].done) dma_writes[line].delete(i);
    end
    if (dma_writes[line].size() > 0) return 1'b1;
    dma_writes.delete(line);
    return 1'b0;
  endfunction

  // DMA bursts of one line each, so that a link error ends exactly one
  // line access; the answer the link state calls for is demanded. Each
  // socket writes with an AWID of its own. Writes of different AWIDs to one
  // line may be performed in either order, which the reference model
  // cannot follow, so a write waits until no other write to its line is
  // pending.
  task dma_burst(int s, cz_line_t line, bit write, bit full = 1'b1);
    cz_tb_dma_xfer x;
    logic [PADDR_W-1:0] addr;
    int len;
    addr = {line, 6'b0};
    len  = 3;
    if (!full) begin
      addr += PADDR_W'(16 * $urandom_range(2));
      len = $urandom_range(1, 0);
    end

    // The reference sees a write only once its AW is taken, so the line is
    // held from the start of the burst. Otherwise the other socket's write
    // could start in the cycles before that.
    while (write && (rm.dma_pend.exists(line) || dma_write_open(line))) env.wait_cycles(4);
    if (write) begin
      x = env.side[s].dma.write_start(5'(8 * s), addr, len, AXI_BURST_INCR, 4, full);
      dma_writes[line].push_back(x);
    end else begin
      x = env.side[s].dma.read_start(5'(8 * s + 4 + $urandom_range(3)), addr, len, AXI_BURST_INCR);
    end
    case (rm.expectation(
        s, line, env.cycle
    ))
      EXPECT_ERR: begin
        x.expect_resp = int'(AXI_RESP_SLVERR);
        env.side[s].err_dma++;
        rm.hit(write ? "sock_dma_write_link_err" : "sock_dma_read_link_err");
      end
      default:
      if (rm.remote(s, line)) rm.hit(write ? "sock_dma_write_remote" : "sock_dma_read_remote");
    endcase
  endtask

  task dma_traffic(int s, cz_line_t pool[$], int count);
    for (int i = 0; i < count; i++) begin
      while (env.side[s].dma.outstanding(
          env.side[s].dma.rd_out
      ) + env.side[s].dma.outstanding(
          env.side[s].dma.wr_out
      ) > 4)
      env.wait_cycles(4);
      dma_burst(s, pool[$urandom_range(pool.size()-1)], $urandom_range(1), $urandom_range(1));
      env.wait_cycles($urandom_range(40, 5));
    end
  endtask

  // Watch one line's packets on the link from now on
  function void watch(cz_line_t line);
    env.phy.watch_line = line;
    env.phy.watch_on   = 1'b1;
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 3; c++) begin
        for (int kind = 0; kind < 16; kind++) begin
          env.phy.watch_arrived[d][c][kind]  = 0;
          env.phy.watch_sent[d][c][kind]     = 0;
          env.phy.watch_first_in[d][c][kind] = 0;
        end
      end
    end
  endfunction

  function int arrived(int from, cz_sock_class_e sclass, int kind);
    return env.phy.watch_arrived[from][int'(sclass)][kind];
  endfunction

  // A GetS of the home socket right after the other socket gave the line
  // up, with the line watched since before the give-up. When the give-up
  // reaches the home first, the GetS finds no owner and gets FILL_E. When
  // the GetS is first, the home snoops the giving socket, whose buffer
  // answers with CopyBack, and the GetS gets FILL_S. The link shows which.
  task gets_after_giveup(int h, int t, cz_line_t line, int giveup);
    cz_tb_op op;
    int r;
    r  = 1 - h;
    op = start(h, t, OP_LOAD, line);
    env.side[h].l2[t].allow_fills(op, FILL_S, FILL_E);
    env.wait_op(op);
    case (op.fill_kind)
      FILL_E: begin
        if (arrived(r, SCLASS_REQ, giveup) == 0 || arrived(h, SCLASS_SNP, SNP_FWDGETS) != 0)
          rm.error($sformatf(
                   "socket %0d tile %0d line %h: FILL_E with give-up %0d and FwdGetS %0d arrived",
                   h,
                   t,
                   line,
                   arrived(
                       r, SCLASS_REQ, giveup
                   ),
                   arrived(
                       h, SCLASS_SNP, SNP_FWDGETS
                   )
                   ));
        else rm.hit("sock_gets_after_giveup");
      end
      FILL_S: begin
        if (arrived(h, SCLASS_SNP, SNP_FWDGETS) == 0 || arrived(r, SCLASS_RSP, RSP_COPYBACK) == 0)
          rm.error($sformatf(
                   "socket %0d tile %0d line %h: FILL_S with FwdGetS %0d and CopyBack %0d arrived",
                   h,
                   t,
                   line,
                   arrived(
                       h, SCLASS_SNP, SNP_FWDGETS
                   ),
                   arrived(
                       r, SCLASS_RSP, RSP_COPYBACK
                   )
                   ));
        else rm.hit("sock_gets_meets_giveup");
      end
      default: ;
    endcase
    env.phy.watch_on = 1'b0;
  endtask

  // Error records and counters

  task expect_link_err(int s, int downs, int link_errs, int err_compl, int lost, string step,
                       bit lost_at_least = 1'b0);
    int seen[4];
    env.side[s].read_link_err(seen[0], seen[1], seen[2], seen[3]);
    if (seen[0] != downs || seen[1] != link_errs || seen[2] != err_compl ||
        (lost_at_least ? seen[3] < lost : seen[3] != lost)) begin
      rm.error($sformatf(
               "%s: socket %0d LINK_ERR DOWNS %0d LINK_ERRS %0d ERR_COMPL %0d LOST %0d, expected %0d %0d %0d %0d%s",
               step,
               s,
               seen[0],
               seen[1],
               seen[2],
               seen[3],
               downs,
               link_errs,
               err_compl,
               lost,
               lost_at_least ? " or more" : ""
               ));
    end
  endtask

  task expect_cause(int s, int cause, bit set, string step);
    logic [31:0] causes;
    env.side[s].read_irq_status(causes);
    if (causes[cause] != set) begin
      rm.error($sformatf(
               "%s: socket %0d IRQ_STATUS %h, cause %0d expected %0b", step, s, causes, cause, set
               ));
    end
  endtask

  // Record of a node: VALID, the code and, where given, MSG and the line
  task expect_record(int s, int node, cz_err_e code, int msg, string step, int line = -1,
                     cz_line_t at = '0);
    logic [31:0] info;
    cz_line_t seen_line;
    env.side[s].read_record(node, info, seen_line);
    if (!info[0] || info[7:4] != 4'(code) || (msg >= 0 && info[12:8] != 5'(msg)) ||
        (line >= 0 && seen_line != at)) begin
      rm.error($sformatf(
               "%s: socket %0d node %0d ERR_INFO %h line %h, expected code %0d msg %0d line %h",
               step,
               s,
               node,
               info,
               seen_line,
               code,
               msg,
               at
               ));
    end else begin
      rm.hit($sformatf("sock_record_%s", code.name()));
    end
  endtask

  task clear_all_errors();
    fork
      env.side[0].clear_errors();
      env.side[1].clear_errors();
    join
  endtask

  `include "cz_sock_tests_basic.svh"
  `include "cz_sock_tests_link.svh"
  `include "cz_sock_tests_cases.svh"
  `include "cz_sock_tests_giveup.svh"
  `include "cz_sock_tests_errors.svh"
  `include "cz_sock_tests_settle.svh"
endclass

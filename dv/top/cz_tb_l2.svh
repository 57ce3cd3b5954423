// L2 controller model of one tile
class cz_tb_l2;
  int tile;
  cz_node_t node;
  virtual cz_tb_l2_if vif;
  cz_tb_ref rm;
  cz_tb_cfg cfg;
  longint unsigned cycle;
  bit in_reset = 1'b1;
  bit enabled = 1'b1;

  // Cache contents, absent lines are invalid
  cz_l2_state_e st[cz_line_t];
  line_data_t dat[cz_line_t];

  // One request per line, from issue until its fill or eviction acceptance
  typedef struct {
    cz_tb_op op;
    cz_l2_op_e req;
    longint unsigned start;
  } pend_t;
  pend_t pend[cz_line_t];

  cz_tb_op ops[$];
  int next_op_id;
  int max_out;

  // Request channel
  cz_l2_req_t beats[$];
  bit req_v;
  longint unsigned last_req_accept;
  int putm_last_delay;

  // Fill channel
  int fill_beat;
  cz_l2_fill_t fill_head;
  line_data_t fill_data;
  bit fill_err;
  longint unsigned fill_hold_until;
  bit fill_seen;
  longint unsigned fill_wait_start;

  // Probes and their responses
  typedef struct {
    logic [PROBE_ID_W-1:0] id;
    cz_l2_state_e state;
    line_data_t data;
    int beats;
  } presp_t;
  presp_t presp_q[$];
  int presp_beat;
  bit presp_v;
  bit presp_reordered;
  bit probe_id_busy[AGENT_PROBES];

  typedef struct {
    cz_line_t line;
    cz_probe_e kind;
    cz_l2_state_e pre;
    longint unsigned cycle;
  } probe_rec_t;
  probe_rec_t probe_log[$];

  // Random traffic
  bit random_on;
  int random_left;
  cz_line_t pool[$];

  int completed;

  // Every store rewrites the whole line, so that any two versions differ
  bit whole_line_stores;

  function new(int tile, int unsigned k, virtual cz_tb_l2_if vif, cz_tb_ref rm, cz_tb_cfg cfg);
    this.tile = tile;
    this.node = tile_node(k, tile);
    this.vif = vif;
    this.rm = rm;
    this.cfg = cfg;
    this.max_out = cfg.max_out;
  endfunction

  virtual function cz_l2_state_e state_of(cz_line_t line);
    return st.exists(line) ? st[line] : L2_STATE_I;
  endfunction

  function bit idle();
    return pend.size() == 0 && ops.size() == 0 && beats.size() == 0 && presp_q.size() == 0 &&
        fill_beat == 0 && !(random_on && random_left > 0);
  endfunction

  // Core operations
  function cz_tb_op add_op(cz_tb_op_e kind, cz_line_t line);
    cz_tb_op op;
    op = new(next_op_id++, kind, line);
    op.issue_cycle = cycle;
    ops.push_back(op);
    return op;
  endfunction

  function cz_tb_op add_amo(cz_line_t line, cz_amo_e amo_op, bit dw, logic [OFFSET_W-1:0] offset,
                            logic [63:0] operand);
    cz_tb_op op;
    op = add_op(OP_AMO, line);
    op.amo_op = amo_op;
    op.amo_dw = dw;
    op.offset = dw ? (offset & 6'h38) : (offset & 6'h3c);
    op.operand = operand;
    return op;
  endfunction

  function void finish_op(cz_tb_op op);
    op.done = 1'b1;
    op.done_cycle = cycle;
    completed++;
    foreach (ops[i]) begin
      if (ops[i] == op) begin
        ops.delete(i);
        break;
      end
    end
  endfunction

  // Reset drops everything, as the fabric keeps no data
  function void reset_state();
    foreach (ops[i]) ops[i].done = 1'b1;
    ops.delete();
    st.delete();
    dat.delete();
    pend.delete();
    beats.delete();
    presp_q.delete();
    req_v = 1'b0;
    presp_v = 1'b0;
    presp_beat = 0;
    fill_beat = 0;
    fill_err = 1'b0;
    fill_seen = 1'b0;
    foreach (probe_id_busy[i]) probe_id_busy[i] = 1'b0;
    random_on   = 1'b0;
    random_left = 0;
  endfunction

  function bit chance(int pct);
    return pct > 0 && ($urandom_range(99) < pct);
  endfunction

  // Store a random doubleword, or the whole line now and then
  virtual function void do_store(cz_line_t line);
    line_data_t  data;
    int unsigned word;
    if (state_of(line) != L2_STATE_M) begin
      rm.error($sformatf("tile %0d store to line %h in %s", tile, line, state_of(line).name()));
      return;
    end
    rm.check_data(tile, line, dat[line], "before store");
    data = dat[line];
    if (whole_line_stores || chance(10)) begin
      for (int w = 0; w < LINE_BITS / 32; w++) data[w*32+:32] = $urandom;
    end else begin
      word = $urandom_range(LINE_BITS / 64 - 1);
      data[word*64+:64] = {$urandom, $urandom};
    end
    dat[line] = data;
    rm.store(tile, line, data);
  endfunction

  function void issue(cz_tb_op op, cz_l2_op_e req);
    cz_l2_req_t beat;
    pend_t entry;
    beat = '0;
    beat.op = req;
    beat.line = op.line;
    beat.last = 1'b1;
    if (req == L2_PUTM || req == L2_PUTE) begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        beat.data = dat[op.line][b*PAYLOAD_W+:PAYLOAD_W];
        beat.last = (b == BEATS_PER_LINE - 1);
        beats.push_back(beat);
      end
    end else begin
      if (req == L2_AMO) begin
        beat.amo_op = op.amo_op;
        beat.amo_dw = op.amo_dw;
        beat.offset = op.offset;
        beat.data   = {64'b0, op.operand};
        rm.amo_issue(tile, op.line, op.amo_op, op.amo_dw, op.offset, op.operand);
      end
      beats.push_back(beat);
    end
    entry.op = op;
    entry.req = req;
    entry.start = cycle;
    pend[op.line] = entry;
    op.req_cycle = cycle;
    rm.touched[op.line] = 1'b1;
    rm.hit($sformatf("req_%s", req.name()));
  endfunction

  // Serve at most one operation per cycle, in order per line
  function void serve_ops();
    bit blocked[cz_line_t];
    bit can_request;
    can_request = beats.size() == 0 && pend.size() < max_out;
    foreach (ops[i]) begin
      cz_tb_op op;
      cz_l2_state_e state;
      op = ops[i];
      if (pend.exists(op.line) || blocked.exists(op.line)) begin
        blocked[op.line] = 1'b1;
        continue;
      end
      blocked[op.line] = 1'b1;
      state = state_of(op.line);
      case (op.kind)
        OP_LOAD: begin
          if (state != L2_STATE_I) begin
            rm.check_data(tile, op.line, dat[op.line], "load hit");
            rm.hit("load_hit");
            finish_op(op);
            return;
          end
          if (can_request) begin
            issue(op, L2_GETS);
            return;
          end
        end
        OP_STORE: begin
          if (state == L2_STATE_M || state == L2_STATE_E) begin
            if (state == L2_STATE_E) rm.hit("store_e_to_m");
            st[op.line] = L2_STATE_M;
            do_store(op.line);
            finish_op(op);
            return;
          end
          if (can_request) begin
            issue(op, state == L2_STATE_S ? L2_UPGRADE : L2_GETM);
            return;
          end
        end
        OP_EVICT: begin
          if (state == L2_STATE_I) begin
            finish_op(op);
            return;
          end
          if (state == L2_STATE_S) begin
            st.delete(op.line);
            dat.delete(op.line);
            rm.hit("evict_silent_s");
            finish_op(op);
            return;
          end
          if (can_request) begin
            issue(op, state == L2_STATE_M ? L2_PUTM : L2_PUTE);
            return;
          end
        end
        default: begin
          if (can_request) begin
            issue(op, L2_AMO);
            return;
          end
        end
      endcase
    end
  endfunction

  // Random operations on the shared line pool
  virtual function void gen_random();
    cz_line_t line;
    int pick;
    if (!random_on || random_left <= 0 || ops.size() >= 4 || pool.size() == 0) return;
    if (chance(30)) return;
    line = pool[$urandom_range(pool.size()-1)];
    pick = $urandom_range(99);
    random_left--;
    if (pick < cfg.evict_pct) begin
      void'(add_op(OP_EVICT, line));
    end else if (pick < cfg.evict_pct + cfg.store_pct) begin
      void'(add_op(OP_STORE, line));
    end else if (pick < cfg.evict_pct + cfg.store_pct + cfg.amo_pct && !rm.amo_busy(line)) begin
      cz_amo_e amo_op;
      amo_op = cz_amo_e'($urandom_range(8));
      void'(add_amo(line, amo_op, $urandom_range(1), 6'($urandom), {$urandom, $urandom}));
    end else begin
      void'(add_op(OP_LOAD, line));
    end
  endfunction

  // Handshakes
  function void on_req_beat();
    cz_l2_req_t beat;
    beat = beats.pop_front();
    req_v = 1'b0;
    last_req_accept = cycle;
    if (!beat.last) return;
    if (!pend.exists(beat.line)) return;
    pend[beat.line].op.accept_cycle = cycle;
    if (beat.op == L2_PUTE || beat.op == L2_PUTM) begin
      cz_tb_op op;
      op = pend[beat.line].op;
      if (state_of(beat.line) != L2_STATE_I) rm.hit("eviction_accepted_with_copy");
      else rm.hit("eviction_accepted_after_probe_inv");
      st.delete(beat.line);
      dat.delete(beat.line);
      pend.delete(beat.line);
      finish_op(op);
    end
  endfunction

  function void on_fill_beat(cz_l2_fill_t beat);
    if (fill_beat == 0) begin
      fill_head = beat;
      fill_err  = 1'b0;
    end else if (beat.kind != fill_head.kind || beat.line != fill_head.line) begin
      rm.error($sformatf(
               "tile %0d fill beat %0d: kind %s line %h, first beat %s line %h",
               tile,
               fill_beat,
               beat.kind.name(),
               beat.line,
               fill_head.kind.name(),
               fill_head.line
               ));
    end
    if (fill_beat > 0 && beat.err != fill_err) begin
      rm.error($sformatf("tile %0d fill of line %h: err differs between beats", tile, beat.line));
    end
    fill_err |= beat.err;
    if (beat.kind == FILL_UPGRADE || beat.kind == FILL_AMO) begin
      if (!beat.last) rm.error($sformatf("tile %0d %s fill without last", tile, beat.kind.name()));
      fill_data = '0;
      fill_data[PAYLOAD_W-1:0] = beat.data;
      fill_beat = 0;
      fill_done(beat.kind, beat.line, fill_data, fill_err);
      return;
    end
    if (beat.kind != FILL_S && beat.kind != FILL_E && beat.kind != FILL_M) begin
      rm.error($sformatf("tile %0d fill of unknown kind %0d", tile, beat.kind));
    end
    fill_data[fill_beat*PAYLOAD_W+:PAYLOAD_W] = beat.data;
    if (beat.last != (fill_beat == BEATS_PER_LINE - 1)) begin
      rm.error($sformatf("tile %0d fill beat %0d has last=%0b", tile, fill_beat, beat.last));
    end
    if (beat.last) begin
      fill_beat = 0;
      fill_done(fill_head.kind, fill_head.line, fill_data, fill_err);
    end else begin
      fill_beat++;
    end
  endfunction

  virtual function void fill_done(cz_fill_e kind, cz_line_t line, line_data_t data, bit err);
    pend_t entry;
    cz_tb_op op;
    bit kind_ok;
    cz_l2_state_e prior;
    fill_seen = 1'b0;
    if (!pend.exists(line)) begin
      rm.error($sformatf("tile %0d %s fill for line %h with no request", tile, kind.name(), line));
      return;
    end
    entry = pend[line];
    op = entry.op;
    prior = state_of(line);
    case (entry.req)
      L2_GETS: kind_ok = kind == FILL_S || kind == FILL_E;
      L2_GETM: kind_ok = kind == FILL_M;
      L2_UPGRADE: kind_ok = kind == FILL_UPGRADE || kind == FILL_M;
      L2_AMO: kind_ok = kind == FILL_AMO;
      default: kind_ok = 1'b0;
    endcase
    if (!kind_ok) begin
      rm.error($sformatf(
               "tile %0d line %h: %s answered by %s", tile, line, entry.req.name(), kind.name()));
    end
    if (op.has_expect && op.expect_fill != kind) begin
      rm.error($sformatf(
               "tile %0d line %h: %s answered by %s, the test expects %s",
               tile,
               line,
               entry.req.name(),
               kind.name(),
               op.expect_fill.name()
               ));
    end
    op.got_fill  = 1'b1;
    op.fill_kind = kind;
    op.fill_err  = err;
    rm.hit($sformatf("fill_%s_for_%s", kind.name(), entry.req.name()));
    case (kind)
      FILL_S, FILL_E, FILL_M: begin
        if (err) begin
          if (rm.read_err_injected.exists(line)) rm.hit("fill_err");
          else if (rm.in_retired_set(line)) rm.hit("fill_err_retired_way");
          else
            rm.error($sformatf(
                     "tile %0d line %h: fill with err but memory reported none", tile, line));
          rm.poison(line, "fill with err");
        end else begin
          rm.check_data(tile, line, data, "fill");
        end
        st[line]  = kind == FILL_S ? L2_STATE_S : (kind == FILL_E ? L2_STATE_E : L2_STATE_M);
        dat[line] = data;
        if (entry.req == L2_UPGRADE) begin
          if (prior == L2_STATE_I) rm.hit("upgrade_turned_getm_after_inv");
          else rm.hit("upgrade_answered_with_data_while_s");
        end
      end
      FILL_UPGRADE: begin
        if (prior != L2_STATE_S) begin
          rm.error($sformatf(
                   "tile %0d line %h: upgrade grant without data, the L2 copy is %s",
                   tile,
                   line,
                   prior.name()
                   ));
        end else begin
          st[line] = L2_STATE_M;
        end
        if (err) rm.error($sformatf("tile %0d line %h: upgrade grant with err", tile, line));
      end
      FILL_AMO: begin
        op.amo_old = data[63:0];
        // Home recalls every copy before it answers, the requester's own too
        if (!err && !cfg.amo_expect_err && state_of(line) != L2_STATE_I) begin
          rm.error($sformatf(
                   "tile %0d line %h: FILL_AMO while the L2 still holds the line", tile, line));
        end
        rm.amo_result(tile, line, err, data[63:0]);
      end
      default: ;
    endcase
    pend.delete(line);
    rm.check_writers(line, $sformatf("%s fill at tile %0d", kind.name(), tile));
    if (op.kind == OP_STORE && kind_ok && state_of(line) == L2_STATE_M) do_store(line);
    finish_op(op);
  endfunction

  virtual function void on_probe(cz_l2_probe_t probe, bit fill_waiting, cz_line_t fill_line);
    presp_t resp;
    cz_l2_state_e pre;
    probe_rec_t rec;
    int in_flight;
    in_flight = 0;
    foreach (probe_id_busy[i]) in_flight += probe_id_busy[i];
    if (probe_id_busy[probe.id]) begin
      rm.error($sformatf("tile %0d probe id %0d reused before its response", tile, probe.id));
    end
    if (in_flight == AGENT_PROBES - 1) rm.hit("probes_in_flight_4");
    if (fill_waiting && fill_line == probe.line) begin
      rm.error(
          $sformatf(
          "tile %0d line %h: probe presented while the fill for the line waits", tile, probe.line));
    end
    pre = state_of(probe.line);
    if (pre != L2_STATE_I) rm.check_data(tile, probe.line, dat[probe.line], "probe");
    resp.id = probe.id;
    resp.state = pre;
    resp.data = pre == L2_STATE_I ? '0 : dat[probe.line];
    resp.beats = (pre == L2_STATE_E || pre == L2_STATE_M) ? BEATS_PER_LINE : 1;
    case (probe.kind)
      PROBE_SHARE: if (pre == L2_STATE_E || pre == L2_STATE_M) st[probe.line] = L2_STATE_S;
      PROBE_INV: begin
        st.delete(probe.line);
        dat.delete(probe.line);
      end
      PROBE_READ: ;
      default: rm.error($sformatf("tile %0d probe of unknown kind %0d", tile, probe.kind));
    endcase
    rm.hit($sformatf("probe_%s_on_%s", probe.kind.name(), pre.name()));
    if (pend.exists(probe.line)) begin
      case (pend[probe.line].req)
        L2_UPGRADE: rm.hit($sformatf("probe_%s_on_pending_upgrade", probe.kind.name()));
        L2_PUTE, L2_PUTM: rm.hit($sformatf("probe_on_evicting_%s", pend[probe.line].req.name()));
        default: rm.hit("probe_on_pending_miss");
      endcase
    end
    rec.line  = probe.line;
    rec.kind  = probe.kind;
    rec.pre   = pre;
    rec.cycle = cycle;
    probe_log.push_back(rec);
    rm.check_writers(probe.line, $sformatf("%s probe at tile %0d", probe.kind.name(), tile));
    probe_id_busy[probe.id] = 1'b1;
    presp_q.push_back(resp);
  endfunction

  function void on_presp_beat();
    presp_v = 1'b0;
    presp_beat++;
    if (presp_beat == presp_q[0].beats) begin
      probe_id_busy[presp_q[0].id] = 1'b0;
      void'(presp_q.pop_front());
      presp_beat = 0;
    end
  endfunction

  // Probes seen for a line, of one kind or of any when kind_any is set
  function int probes_seen(cz_line_t line, cz_probe_e kind, bit kind_any = 1'b0);
    int count;
    count = 0;
    foreach (probe_log[i]) begin
      if (probe_log[i].line == line && (kind_any || probe_log[i].kind == kind)) count++;
    end
    return count;
  endfunction

  // Probes that found the line still held
  function int probes_with_copy(cz_line_t line);
    int count;
    count = 0;
    foreach (probe_log[i]) if (probe_log[i].line == line && probe_log[i].pre != L2_STATE_I) count++;
    return count;
  endfunction

  function void check_timeouts();
    foreach (pend[line]) begin
      if (cycle - pend[line].start > longint'(cfg.req_timeout)) begin
        rm.error($sformatf(
                 "tile %0d %s for line %h not completed after %0d cycles",
                 tile,
                 pend[line].req.name(),
                 line,
                 cycle - pend[line].start
                 ));
        pend[line].start = cycle;
      end
    end
  endfunction

  // One clock edge: take the handshakes, then decide the next outputs
  function void step();
    bit req_hs;
    bit fill_hs;
    bit probe_hs;
    bit presp_hs;
    bit fill_waiting;
    cz_line_t fill_line;
    if (in_reset) begin
      drive_idle();
      return;
    end
    req_hs = req_v && vif.req_ready === 1'b1;
    fill_hs = vif.fill_valid === 1'b1 && vif.fill_ready === 1'b1;
    probe_hs = vif.probe_valid === 1'b1 && vif.probe_ready === 1'b1;
    presp_hs = presp_v && vif.presp_ready === 1'b1;
    fill_waiting = (vif.fill_valid === 1'b1 && !(fill_hs && vif.fill.last)) || fill_beat > 0;
    fill_line = fill_beat > 0 ? fill_head.line : vif.fill.line;

    if (vif.fill_valid === 1'b1 && !fill_seen) begin
      fill_seen = 1'b1;
      fill_wait_start = cycle;
      if (pend.exists(vif.fill.line)) pend[vif.fill.line].op.fill_valid_cycle = cycle;
    end
    if (fill_hs && fill_seen && cycle - fill_wait_start > 100) rm.hit("fill_held_over_100");

    if (req_hs) on_req_beat();
    if (fill_hs) on_fill_beat(vif.fill);
    if (probe_hs) begin
      if (fill_hs && vif.fill.last && vif.fill.line == vif.probe.line) rm.hit("probe_with_fill");
      on_probe(vif.probe, fill_waiting && !fill_hs, fill_line);
    end
    if (presp_hs) on_presp_beat();

    if (enabled) begin
      gen_random();
      serve_ops();
    end
    if ((cycle & 255) == 0) check_timeouts();
    drive();
  endfunction

  function void drive_idle();
    vif.req_valid <= 1'b0;
    vif.req <= '0;
    vif.fill_ready <= 1'b0;
    vif.probe_ready <= 1'b0;
    vif.presp_valid <= 1'b0;
    vif.presp <= '0;
  endfunction

  function void drive();
    cz_l2_presp_t presp;
    // Request beats, the last PutM beat held back when a test asks
    if (!req_v && beats.size() > 0 && !chance(cfg.l2_req_gap)) begin
      if (!(beats.size() == 1 && beats[0].op == L2_PUTM && putm_last_delay > 0 &&
            cycle < last_req_accept + longint'(putm_last_delay))) begin
        req_v = 1'b1;
      end
    end
    vif.req_valid <= req_v;
    vif.req <= req_v ? beats[0] : '0;

    vif.fill_ready <= cycle >= fill_hold_until && !chance(cfg.l2_fill_bp);
    vif.probe_ready <= !chance(cfg.l2_probe_bp);

    // Probe responses, reordered between probes when asked. Two responses
    // wait at one L2 only a few times in a test, so the first such chance
    // always reorders and later ones reorder at the asked rate.
    if (!presp_v && presp_q.size() > 0 && !chance(cfg.l2_presp_gap)) begin
      if (presp_beat == 0 && presp_q.size() > 1 && cfg.probe_reorder > 0 &&
          (!presp_reordered || chance(cfg.probe_reorder))) begin
        presp_t pick;
        int index;
        index = $urandom_range(presp_q.size() - 1, 1);
        pick  = presp_q[index];
        presp_q.delete(index);
        presp_q.push_front(pick);
        presp_reordered = 1'b1;
        rm.hit("probe_response_reordered");
      end
      presp_v = 1'b1;
    end
    presp = '0;
    if (presp_v) begin
      presp.id = presp_q[0].id;
      presp.state = presp_q[0].state;
      presp.data = presp_q[0].data[presp_beat*PAYLOAD_W+:PAYLOAD_W];
      presp.last = presp_beat == presp_q[0].beats - 1;
    end
    vif.presp_valid <= presp_v;
    vif.presp <= presp;
  endfunction
endclass

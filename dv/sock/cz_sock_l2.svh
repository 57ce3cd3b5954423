// L2 model of one tile of one socket. Error completions that the link
// state calls for are checked here, before the one-socket model sees them.
class cz_sock_l2 extends cz_tb_l2;
  int sock;
  int local_tile;
  cz_sock_ref sref;
  cz_sock_side side;

  // A line filled with err whose PutM or PutE is still to be taken. The
  // data is not defined, so it is neither checked nor counted as a copy.
  bit junk[cz_line_t];
  longint unsigned error_fill_cycle[cz_line_t];
  bit keep_error_fills;
  bit use_error_copies;

  // With store_byte set, a store writes only that byte of the line, so that
  // the stores of several tiles can be told apart in one line
  int store_byte = -1;
  logic [7:0] byte_value;
  longint unsigned byte_cycle;
  int bytes_stored;

  int link_err_fills;
  int remote_fills;

  // Fill kinds a race leaves open to an operation, by operation id, as a
  // mask of cz_fill_e values
  int unsigned fill_set[int];

  function new(int sock, int local_tile, int unsigned k, cz_sock_ref sref, cz_sock_cfg cfg);
    super.new(sock * int'(k * k) + local_tile, k, null, sref, cfg);
    this.sock = sock;
    this.local_tile = local_tile;
    this.sref = sref;
    this.keep_error_fills = cfg.keep_error_fills;
    this.use_error_copies = cfg.use_error_copies;
  endfunction

  virtual function void do_store(cz_line_t line);
    line_data_t data;
    logic [7:0] value;
    if (store_byte < 0 || state_of(line) != L2_STATE_M) begin
      super.do_store(line);
      return;
    end
    rm.check_data(tile, line, dat[line], "before store");
    data  = dat[line];
    value = 8'h80 | 8'(local_tile);
    if (data[store_byte*8+:8] == value) value = ~value;
    data[store_byte*8+:8] = value;
    dat[line] = data;
    byte_value = value;
    byte_cycle = cycle;
    bytes_stored++;
    rm.store(tile, line, data);
  endfunction

  // At a read of UP the L2 takes every error-completion copy it still holds
  // as its own, as a real L2 would. An M copy becomes the line's value and
  // is stored to, an S copy stays for later hits.
  function void use_held_copies();
    cz_line_t lines[$];
    foreach (junk[line]) if (st.exists(line) && !pend.exists(line)) lines.push_back(line);
    foreach (lines[i]) begin
      junk.delete(lines[i]);
      rm.hit("sock_error_copy_used");
      if (st[lines[i]] == L2_STATE_M) begin
        rm.set_gold(lines[i], dat[lines[i]]);
        do_store(lines[i]);
      end
    end
  endfunction

  virtual function cz_l2_state_e state_of(cz_line_t line);
    if (junk.exists(line)) return L2_STATE_I;
    return super.state_of(line);
  endfunction

  // A copy that an error completion gave and no probe has taken yet
  function bit holds_error_copy(cz_line_t line);
    return junk.exists(line) && st.exists(line);
  endfunction

  function string error_copy_text(cz_line_t line);
    return $sformatf("%s copy of its error completion in cycle %0d", st[line].name(),
                     error_fill_cycle[line]);
  endfunction

  // Random operations, leaving frozen lines alone
  virtual function void gen_random();
    cz_line_t line;
    int pick;
    int tries;
    if (!random_on || random_left <= 0 || ops.size() >= 4 || pool.size() == 0) return;
    if (chance(30)) return;
    tries = 0;
    do begin
      line = pool[$urandom_range(pool.size()-1)];
      tries++;
    end while (sref.frozen.exists(
        line
    ) && tries < 8);
    if (sref.frozen.exists(line)) return;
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

  function void allow_fills(cz_tb_op op, cz_fill_e first, cz_fill_e second);
    op.has_expect   = 1'b0;
    fill_set[op.id] = (1 << int'(first)) | (1 << int'(second));
  endfunction

  virtual function void fill_done(cz_fill_e kind, cz_line_t line, line_data_t data, bit err);
    cz_sock_expect_e expect_err;
    junk.delete(line);
    if (!pend.exists(line)) begin
      super.fill_done(kind, line, data, err);
      return;
    end
    if (fill_set.exists(pend[line].op.id)) begin
      if (!fill_set[pend[line].op.id][int'(kind)]) begin
        rm.error($sformatf(
                 "socket %0d tile %0d line %h: %s answered by %s, outside the kinds the race allows",
                 sock,
                 local_tile,
                 line,
                 pend[line].req.name(),
                 kind.name()
                 ));
      end
      fill_set.delete(pend[line].op.id);
    end
    expect_err = sref.expectation(sock, line, pend[line].op.req_cycle);
    if (sref.remote(sock, line)) begin
      remote_fills++;
      rm.hit($sformatf("sock_remote_%s", pend[line].req.name()));
    end

    // Once STATE has read UP, no error completion of a line fill may reach
    // the socket until its end leaves UP again
    if (err && (kind == FILL_S || kind == FILL_M) && sref.remote(
            sock, line
        ) && !rm.read_err_injected.exists(
            line
        ) && side.up_since_read()) begin
      rm.error($sformatf(
               "socket %0d tile %0d line %h: %s issued in cycle %0d got %s with err in cycle %0d, after LINK_STATUS.STATE read UP in cycle %0d with no LinkDown since",
               sock,
               local_tile,
               line,
               pend[line].req.name(),
               pend[line].op.req_cycle,
               kind.name(),
               cycle,
               side.up_read_cycle
               ));
      if (use_error_copies) begin
        cz_tb_op op;
        op = pend[line].op;
        rm.hit("sock_error_copy_used");
        if (kind == FILL_M) rm.set_gold(line, data);
        super.fill_done(kind, line, data, 1'b0);
        op.fill_err = 1'b1;
        return;
      end
      link_error_fill(kind, line, data);
      return;
    end

    if (!err) begin
      if (expect_err == EXPECT_ERR) begin
        rm.error($sformatf(
                 "socket %0d tile %0d line %h: %s issued in cycle %0d with the link down completed without err",
                 sock,
                 local_tile,
                 line,
                 pend[line].req.name(),
                 pend[line].op.req_cycle
                 ));
      end
      if (kind == FILL_AMO) sref.place_amo_answer(tile, line, data[63:0], pend[line].op.req_cycle);
      else sref.check_error_copies(sock, local_tile, line, kind);
      super.fill_done(kind, line, data, err);
      return;
    end
    // Errors the link does not explain are the one-socket model's to judge
    if (expect_err == EXPECT_OK) begin
      super.fill_done(kind, line, data, err);
      return;
    end
    link_error_fill(kind, line, data);
  endfunction

  // An error completion: GetS gets FILL_S, GetM and Upgrade FILL_M, an AMO
  // FILL_AMO, all with err and no defined data
  function void link_error_fill(cz_fill_e kind, cz_line_t line, line_data_t data);
    pend_t entry;
    cz_tb_op op;
    cz_fill_e expect_kind;
    entry = pend[line];
    op = entry.op;
    case (entry.req)
      L2_GETS: expect_kind = FILL_S;
      L2_GETM, L2_UPGRADE: expect_kind = FILL_M;
      default: expect_kind = FILL_AMO;
    endcase
    if (kind != expect_kind) begin
      rm.error($sformatf(
               "socket %0d tile %0d line %h: %s error completion is %s, expected %s",
               sock,
               local_tile,
               line,
               entry.req.name(),
               kind.name(),
               expect_kind.name()
               ));
    end
    link_err_fills++;
    side.err_completions++;
    rm.hit($sformatf("sock_err_fill_%s", entry.req.name()));
    op.got_fill  = 1'b1;
    op.fill_kind = kind;
    op.fill_err  = 1'b1;
    pend.delete(line);

    // The L2 drops the undefined line at once, S silently and M with a
    // PutM, unless the test keeps it for the flush to take
    if (keep_error_fills && kind != FILL_AMO) begin
      st[line] = kind == FILL_M ? L2_STATE_M : L2_STATE_S;
      dat[line] = data;
      junk[line] = 1'b1;
      error_fill_cycle[line] = cycle;
      rm.hit("sock_err_fill_kept");
      finish_op(op);
      return;
    end
    case (kind)
      FILL_M: begin
        cz_tb_op put;
        st[line] = L2_STATE_M;
        dat[line] = data;
        junk[line] = 1'b1;
        put = new(next_op_id++, OP_EVICT, line);
        put.issue_cycle = cycle;
        issue(put, L2_PUTM);
        side.junk_putms++;
        rm.hit("sock_err_fill_dropped_with_putm");
      end
      FILL_AMO: sref.drop_amo(tile, line);
      default: begin
        st.delete(line);
        dat.delete(line);
      end
    endcase
    finish_op(op);
  endfunction

  // A probe of a dropped line is answered from it without a check
  virtual function void on_probe(cz_l2_probe_t probe, bit fill_waiting, cz_line_t fill_line);
    presp_t resp;
    cz_l2_state_e pre;
    probe_rec_t rec;
    if (!junk.exists(probe.line) || super.state_of(probe.line) == L2_STATE_I) begin
      super.on_probe(probe, fill_waiting, fill_line);
      return;
    end
    if (probe_id_busy[probe.id]) begin
      rm.error($sformatf("tile %0d probe id %0d reused before its response", tile, probe.id));
    end
    pre = super.state_of(probe.line);
    resp.id = probe.id;
    resp.state = pre;
    resp.data = dat[probe.line];
    resp.beats = (pre == L2_STATE_E || pre == L2_STATE_M) ? BEATS_PER_LINE : 1;
    if (probe.kind == PROBE_INV) begin
      st.delete(probe.line);
      dat.delete(probe.line);
      junk.delete(probe.line);
    end else if (probe.kind == PROBE_SHARE) begin
      st[probe.line] = L2_STATE_S;
    end
    rm.hit("sock_probe_on_dropped_line");
    if (keep_error_fills) begin
      if (probe.kind == PROBE_INV) rm.hit("sock_error_copy_probed");
      rec.line  = probe.line;
      rec.kind  = probe.kind;
      rec.pre   = pre;
      rec.cycle = cycle;
      probe_log.push_back(rec);
    end
    probe_id_busy[probe.id] = 1'b1;
    presp_q.push_back(resp);
  endfunction
endclass

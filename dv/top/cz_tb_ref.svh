// Reference model: golden memory, single-writer check, cover counts
class cz_tb_ref;
  int unsigned k;
  int unsigned tiles;
  cz_tb_cfg cfg;
  cz_tb_memory mem;
  cz_tb_l2 l2[];

  line_data_t golden[cz_line_t];
  bit poisoned[cz_line_t];
  bit touched[cz_line_t];
  int read_err_injected[cz_line_t];
  int mem_reads[cz_line_t];
  int mem_writes[cz_line_t];
  longint unsigned mem_read_cycle[cz_line_t];
  int errors;
  int warnings;
  longint unsigned cycle;
  int cover_count[string];

  // Firmware view: live tiles and the remap table, by tile index
  bit tile_live[];
  int remap_tile[64];

  // AMOs issued and not yet answered, per line in issue order. The order in
  // which home performs them is learned from the evidence: an old value in
  // an AMO result, or a copy of the line seen by an L2 or the DMA port.
  typedef struct {
    int tile;
    cz_amo_e op;
    bit dw;
    logic [OFFSET_W-1:0] offset;
    logic [63:0] operand;
    bit bad;
    bit applied;
    logic [63:0] old;
    bit arrived;
    logic [63:0] seen;
    int read_err_at;
  } amo_t;
  amo_t amo_pend[cz_line_t][$];

  // DMA write pieces not yet known to be performed, per line in AXI order
  typedef struct {
    int seq;
    int id;
    line_data_t data;
    line_strb_t strb;
    bit performed;
  } dma_piece_t;
  dma_piece_t dma_pend[cz_line_t][$];

  // Values a line took while a DMA read of it was outstanding
  line_data_t hist[cz_line_t][$];
  int hist_users[cz_line_t];
  int write_err_injected[cz_line_t];

  // Directory sets holding a retired way, by home tile and set, until reset
  bit retired_sets[longint unsigned];

  // Evidence search: steps of the order found, 0 for a DMA piece and 1 + i
  // for pending AMO i
  int path[$];

  function new(int unsigned k, cz_tb_cfg cfg, cz_tb_memory mem);
    this.k = k;
    this.tiles = k * k;
    this.cfg = cfg;
    this.mem = mem;
    l2 = new[tiles];
    tile_live = new[tiles];
    foreach (tile_live[t]) tile_live[t] = 1'b1;
    foreach (remap_tile[i]) remap_tile[i] = i % tiles;
  endfunction

  function void error(string msg);
    errors++;
    $error("[cycle %0d] %s", cycle, msg);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function void note(string msg);
    $display("[cycle %0d] %s", cycle, msg);
  endfunction

  // A string picked by a condition. A ?: of two literals of different
  // lengths pads the shorter one in some simulators.
  function string choose(bit which, string if_true, string if_false);
    return which ? if_true : if_false;
  endfunction

  function void hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function int covered(string name);
    return cover_count.exists(name) ? cover_count[name] : 0;
  endfunction

  // Home and bridge of a line
  function int home_tile(cz_line_t line);
    return remap_tile[cz_fold6(line)];
  endfunction

  function int bridge_of(cz_line_t line);
    return int'(cz_fold2(line));
  endfunction

  function void retire_set(cz_line_t line);
    retired_sets[dir_row_key(home_tile(line), dir_set_of(line))] = 1'b1;
  endfunction

  function bit in_retired_set(cz_line_t line);
    return retired_sets.exists(dir_row_key(home_tile(line), dir_set_of(line)));
  endfunction

  function line_data_t gold(cz_line_t line);
    if (!golden.exists(line)) golden[line] = mem.read(line);
    touched[line] = 1'b1;
    return golden[line];
  endfunction

  // Every change of the golden copy goes through here
  function void set_gold(cz_line_t line, line_data_t data);
    golden[line] = data;
    touched[line] = 1'b1;
    if (hist_users.exists(line)) hist[line].push_back(data);
  endfunction

  // After a reset the fabric and the L2s hold nothing, so memory is the truth
  function void restart();
    golden.delete();
    amo_pend.delete();
    dma_pend.delete();
    hist.delete();
    hist_users.delete();
    retired_sets.delete();
  endfunction

  function void poison(cz_line_t line, string why);
    if (!poisoned.exists(line)) note($sformatf("line %h unchecked from now on: %s", line, why));
    poisoned[line] = 1'b1;
    amo_pend.delete(line);
    dma_pend.delete(line);
  endfunction

  // Value of any copy handed to or held by an L2
  virtual function void check_data(int tile, cz_line_t line, line_data_t data, string where);
    line_data_t expect_data;
    if (poisoned.exists(line)) begin
      hit("data_unchecked_after_error");
      return;
    end
    expect_data = gold(line);
    if (data === expect_data) return;
    if (search(line, data, '1, 1'b1)) begin
      take_path(line);
      hit("line_seen_before_answer");
      return;
    end
    error($sformatf("tile %0d line %h %s: data %h, golden %h", tile, line, where, data, expect_data
          ));
  endfunction

  function void store(int tile, cz_line_t line, line_data_t data);
    set_gold(line, data);
    hit("store");
  endfunction

  // At most one E or M copy, and no S copy beside it
  function void check_writers(cz_line_t line, string where);
    int owners;
    int sharers;
    string who;
    owners = 0;
    sharers = 0;
    who = "";
    foreach (l2[t]) begin
      cz_l2_state_e state;
      if (l2[t] == null) continue;
      state = l2[t].state_of(line);
      if (state == L2_STATE_E || state == L2_STATE_M) owners++;
      if (state == L2_STATE_S) sharers++;
      if (state != L2_STATE_I) who = {who, $sformatf(" t%0d:%s", t, state.name())};
    end
    if (owners > 1 || (owners == 1 && sharers > 0)) begin
      error($sformatf("line %h after %s: more than one writer:%s", line, where, who));
    end
    if (sharers >= 5) hit("sharers_ge5");
  endfunction

  // Evidence search over the pending operations of a line: is there an order
  // of some of them, DMA pieces in AXI order, that turns the golden copy into
  // a value equal to data on the bytes of mask? On success path holds it.
  function bit search(cz_line_t line, line_data_t data, line_strb_t mask, bit need_step);
    int amos;
    amos = amo_pend.exists(line) ? amo_pend[line].size() : 0;
    path.delete();
    if (amos > 3) amos = 0;
    return search_from(line, gold(line), 0, 0, amos, data, mask, need_step);
  endfunction

  function bit search_from(cz_line_t line, line_data_t cur, int pieces, int used, int amos,
                           line_data_t data, line_strb_t mask, bit need_step);
    if (!need_step && same_bytes(cur, data, mask)) return 1'b1;
    if (dma_pend.exists(line) && pieces < dma_pend[line].size()) begin
      path.push_back(0);
      if (search_from(line, merge(cur, dma_pend[line][pieces].data, dma_pend[line][pieces].strb),
                      pieces + 1, used, amos, data, mask, 1'b0)) begin
        return 1'b1;
      end
      void'(path.pop_back());
    end
    for (int i = 0; i < amos; i++) begin
      amo_t amo;
      amo = amo_pend[line][i];
      if (used[i] || amo.applied || amo.bad) continue;
      if (amo.arrived && amo.seen !== amo_old(cur, amo)) continue;
      path.push_back(1 + i);
      if (search_from(line, amo_apply(cur, amo), pieces, used | (1 << i), amos, data, mask, 1'b0)) begin
        return 1'b1;
      end
      void'(path.pop_back());
    end
    return 1'b0;
  endfunction

  function bit same_bytes(line_data_t a, line_data_t b, line_strb_t mask);
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (mask[i] && a[i*8+:8] !== b[i*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function line_data_t merge(line_data_t old, line_data_t data, line_strb_t strb);
    line_data_t out;
    out = old;
    for (int i = 0; i < LINE_BYTES; i++) if (strb[i]) out[i*8+:8] = data[i*8+:8];
    return out;
  endfunction

  // Perform the operations of the path found, in its order
  function void take_path(cz_line_t line);
    int steps[$];
    bit answered[int];
    steps = path;
    foreach (steps[s]) begin
      if (steps[s] == 0) begin
        take_pieces(line, 1);
      end else begin
        int i;
        amo_t amo;
        i = steps[s] - 1;
        amo = amo_pend[line][i];
        amo_pend[line][i].applied = 1'b1;
        amo_pend[line][i].old = amo_old(gold(line), amo);
        if (amo.arrived) begin
          amo_check(amo.tile, line, amo, amo.seen, amo_old(gold(line), amo));
          answered[i] = 1'b1;
        end
        set_gold(line, amo_apply(gold(line), amo));
      end
    end
    // Answered AMOs leave the list, the highest index first. A path of DMA
    // pieces alone may have no AMO list for the line.
    if (amo_pend.exists(line)) begin
      for (int i = amo_pend[line].size() - 1; i >= 0; i--) if (answered.exists(i)) amo_pend[line].delete(i);
    end
    amo_settle(line);
  endfunction

  // AMOs

  function bit amo_misaligned(bit dw, logic [OFFSET_W-1:0] offset);
    return dw ? offset[2:0] != 3'b0 : offset[1:0] != 2'b0;
  endfunction

  // Old value as FILL_AMO returns it: a word sign-extended to 64 bits
  function logic [63:0] amo_old(line_data_t data, amo_t amo);
    int unsigned byte_at;
    byte_at = int'(amo.offset);
    if (amo.dw) return data[byte_at*8+:64];
    return {{32{data[byte_at*8+31]}}, data[byte_at*8+:32]};
  endfunction

  // The nine operations at 64 bits on operands already extended to 64 bits
  function logic [63:0] amo_calc(cz_amo_e op, bit dw, logic [63:0] old, logic [63:0] opnd);
    logic [63:0] a;
    logic [63:0] b;
    bit less_signed;
    bit less_unsigned;
    a = old;
    b = dw ? opnd : {{32{opnd[31]}}, opnd[31:0]};
    less_signed = $signed(a) < $signed(b);
    // Unsigned order of words is the order of their low 32 bits
    less_unsigned = dw ? a < b : a[31:0] < b[31:0];
    case (op)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_XOR:  return a ^ b;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      AMO_MIN:  return less_signed ? a : b;
      AMO_MAX:  return less_signed ? b : a;
      AMO_MINU: return less_unsigned ? a : b;
      AMO_MAXU: return less_unsigned ? b : a;
      default:  return a;
    endcase
  endfunction

  function line_data_t amo_apply(line_data_t data, amo_t amo);
    int unsigned byte_at;
    logic [63:0] result;
    line_data_t out;
    out = data;
    byte_at = int'(amo.offset);
    result = amo_calc(amo.op, amo.dw, amo_old(data, amo), amo.operand);
    if (amo.dw) out[byte_at*8+:64] = result;
    else out[byte_at*8+:32] = result[31:0];
    return out;
  endfunction

  function bit amo_busy(cz_line_t line);
    return amo_pend.exists(line) && amo_pend[line].size() > 0;
  endfunction

  function void amo_issue(int tile, cz_line_t line, cz_amo_e op, bit dw,
                          logic [OFFSET_W-1:0] offset, logic [63:0] operand);
    amo_t amo;
    amo.tile = tile;
    amo.op = op;
    amo.dw = dw;
    amo.offset = offset;
    amo.operand = operand;
    amo.bad = amo_misaligned(dw, offset) || int'(op) > int'(AMO_MAXU);
    if (amo.bad) hit("amo_bad_request");
    // Without the unit every AMO is answered like a bad one
    amo.bad |= cfg.amo_expect_err;
    amo.applied = 1'b0;
    amo.old = '0;
    amo.arrived = 1'b0;
    amo.seen = '0;
    amo.read_err_at = read_err_injected.exists(line) ? read_err_injected[line] : 0;
    // Take the line's value now, before home can perform the AMO
    void'(gold(line));
    if (!poisoned.exists(line)) amo_pend[line].push_back(amo);
  endfunction

  function void amo_result(int tile, cz_line_t line, bit err, logic [63:0] old_value);
    int index;
    amo_t amo;
    index = -1;
    if (amo_pend.exists(line)) begin
      for (int i = 0; i < amo_pend[line].size(); i++) if (amo_pend[line][i].tile == tile) index = i;
    end
    if (index < 0) begin
      if (!poisoned.exists(line) && !cfg.amo_expect_err) begin
        error($sformatf("tile %0d line %h: AMO result that the model does not expect", tile, line));
      end
      return;
    end
    amo = amo_pend[line][index];
    if (cfg.amo_expect_err || amo.bad) begin
      if (!err) begin
        error($sformatf(
              "tile %0d line %h: AMO %s dw %0b offset %0d completed without err",
              tile,
              line,
              amo.op.name(),
              amo.dw,
              amo.offset
              ));
      end else begin
        hit(choose(cfg.amo_expect_err, "amo_error_completion", "amo_error_bad_request"));
      end
      amo_pend[line].delete(index);
      return;
    end
    // A memory read error ends the AMO with err and leaves the line as it was
    if (err) begin
      if (read_err_injected.exists(line) && read_err_injected[line] > amo.read_err_at) begin
        hit("amo_error_from_memory");
        amo_pend[line].delete(index);
        amo_settle(line);
      end else begin
        error($sformatf("tile %0d line %h: AMO result with err set", tile, line));
        poison(line, "AMO with an error");
      end
      return;
    end
    if (amo.applied) begin
      amo_check(tile, line, amo, old_value, amo.old);
      amo_pend[line].delete(index);
      amo_settle(line);
      return;
    end
    amo_pend[line][index].arrived = 1'b1;
    amo_pend[line][index].seen = old_value;
    amo_settle(line);
  endfunction

  function void amo_check(int tile, cz_line_t line, amo_t amo, logic [63:0] seen,
                          logic [63:0] expect_old);
    if (seen !== expect_old) begin
      error($sformatf(
            "tile %0d line %h: AMO %s %s at offset %0d operand %h: old value %h, expected %h",
            tile,
            line,
            amo.op.name(),
            choose(amo.dw, "dw", "w"),
            amo.offset,
            amo.operand,
            seen,
            expect_old
            ));
    end else begin
      hit("amo_result");
      hit($sformatf("amo_%s_%s", amo.op.name().substr(4, amo.op.name().len() - 1),
                    choose(amo.dw, "dw", "w")));
    end
  endfunction

  // Place every AMO whose old value has come back, then the DMA pieces that
  // are known to be performed. An AMO whose old value fits no order is an
  // error once no other AMO of the line is still without an answer.
  function void amo_settle(cz_line_t line);
    bit progress;
    int waiting;
    if (!amo_pend.exists(line)) begin
      take_performed(line);
      return;
    end
    do begin
      progress = 1'b0;
      for (int i = 0; i < amo_pend[line].size(); i++) begin
        amo_t amo;
        line_data_t cur;
        int pieces;
        amo = amo_pend[line][i];
        if (!amo.arrived || amo.applied) continue;
        cur = gold(line);
        pieces = dma_pend.exists(line) ? dma_pend[line].size() : 0;
        for (int p = 0; p <= pieces; p++) begin
          if (p > 0) cur = merge(cur, dma_pend[line][p-1].data, dma_pend[line][p-1].strb);
          if (amo_old(cur, amo) === amo.seen) begin
            take_pieces(line, p);
            set_gold(line, amo_apply(gold(line), amo));
            amo_check(amo.tile, line, amo, amo.seen, amo.seen);
            amo_pend[line].delete(i);
            progress = 1'b1;
            break;
          end
        end
        if (progress) break;
      end
    end while (progress);
    waiting = 0;
    for (int i = 0; i < amo_pend[line].size(); i++) waiting += !amo_pend[line][i].arrived && !amo_pend[line][i].bad;
    if (waiting == 0) begin
      amo_t keep[$];
      while (amo_pend[line].size() > 0) begin
        amo_t amo;
        amo = amo_pend[line].pop_front();
        if (amo.bad) begin
          keep.push_back(amo);
          continue;
        end
        amo_check(amo.tile, line, amo, amo.seen, amo_old(gold(line), amo));
        set_gold(line, amo_apply(gold(line), amo));
      end
      amo_pend[line] = keep;
    end
    if (amo_pend[line].size() == 0) amo_pend.delete(line);
    take_performed(line);
  endfunction

  // DMA

  // Bytes of one burst that fall in one line
  function void dma_line_piece(cz_tb_dma_xfer x, cz_line_t line, output line_data_t data,
                               output line_strb_t strb);
    data = '0;
    strb = '0;
    for (int n = 0; n < x.beats(); n++) begin
      logic [PADDR_W-1:0] base;
      if (x.beat_line(n) != line) continue;
      base = x.beat_addr(n) & ~PADDR_W'(15);
      for (int l = 0; l < AXI_STRB_W; l++) begin
        int unsigned at;
        if (!x.wstrb[n][l] || !x.beat_lanes(n)[l]) continue;
        at = int'(base[OFFSET_W-1:0]) + l;
        data[at*8+:8] = x.wdata[n][l*8+:8];
        strb[at] = 1'b1;
      end
    end
  endfunction

  function bit dma_decerr();
    return cfg.dma_expect_decerr;
  endfunction

  virtual function void dma_write_accepted(cz_tb_dma_xfer x);
    foreach (x.lines[i]) begin
      cz_line_t line;
      dma_piece_t piece;
      line = x.lines[i];
      void'(gold(line));
      x.write_err_at[line] = write_err_injected.exists(line) ? write_err_injected[line] : 0;
      x.read_err_at[line] = read_err_injected.exists(line) ? read_err_injected[line] : 0;
      if (dma_decerr() || x.ax.burst == AXI_BURST_FIXED || poisoned.exists(line)) continue;
      dma_line_piece(x, line, piece.data, piece.strb);
      piece.seq = x.seq;
      piece.id = int'(x.ax.id);
      piece.performed = 1'b0;
      if (piece.strb == '0) continue;
      if (dma_pend.exists(line) && dma_pend[line].size() > 0 &&
          dma_pend[line][$].id != piece.id) begin
        hit("dma_write_overlap_other_id");
      end
      dma_pend[line].push_back(piece);
    end
  endfunction

  // Take the first count pieces of a line into the golden copy. A piece seen
  // performed means every earlier write on its AWID was performed too.
  function void take_pieces(cz_line_t line, int count);
    for (int c = 0; c < count; c++) begin
      dma_piece_t piece;
      piece = dma_pend[line].pop_front();
      set_gold(line, merge(gold(line), piece.data, piece.strb));
      hit("dma_write_applied");
      take_earlier(piece.id, piece.seq, line);
    end
    if (dma_pend.exists(line) && dma_pend[line].size() == 0) dma_pend.delete(line);
  endfunction

  function void take_earlier(int id, int seq, cz_line_t except);
    cz_line_t lines[$];
    foreach (dma_pend[line]) if (line != except) lines.push_back(line);
    foreach (lines[i]) begin
      int count;
      count = 0;
      if (!dma_pend.exists(lines[i])) continue;
      for (int p = 0; p < dma_pend[lines[i]].size(); p++) begin
        if (dma_pend[lines[i]][p].id == id && dma_pend[lines[i]][p].seq < seq) count = p + 1;
      end
      if (count > 0) begin
        hit("dma_write_order_inferred");
        take_pieces(lines[i], count);
      end
    end
  endfunction

  // Pieces known performed are taken in order, once no AMO of the line
  // waits for its answer, since such an AMO may have been performed first
  function void take_performed(cz_line_t line);
    if (amo_busy(line)) return;
    while (dma_pend.exists(line) && dma_pend[line].size() > 0 && dma_pend[line][0].performed) begin
      take_pieces(line, 1);
    end
  endfunction

  // A write whose memory write failed must end in SLVERR. Home may also
  // read memory for a partial write, so a read error may end in either.
  function void dma_write_done(cz_tb_dma_xfer x);
    int expect_resp;
    bit err_seen;
    bit read_err_seen;
    err_seen = 1'b0;
    read_err_seen = 1'b0;
    foreach (x.lines[i]) begin
      cz_line_t line;
      line = x.lines[i];
      if (write_err_injected.exists(line) && write_err_injected[line] > x.write_err_at[line]) begin
        err_seen = 1'b1;
      end
      if (read_err_injected.exists(line) && read_err_injected[line] > x.read_err_at[line]) begin
        read_err_seen = 1'b1;
      end
    end
    if (x.expect_resp >= 0) expect_resp = x.expect_resp;
    else if (dma_decerr()) expect_resp = AXI_RESP_DECERR;
    else if (x.ax.burst == AXI_BURST_FIXED) expect_resp = AXI_RESP_SLVERR;
    else if (err_seen) expect_resp = cfg.dma_err_strict || x.bresp != AXI_RESP_OKAY ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    else if (read_err_seen) expect_resp = x.bresp != AXI_RESP_OKAY ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    else expect_resp = AXI_RESP_OKAY;
    if (x.bresp != 2'(expect_resp)) begin
      error($sformatf("DMA %s: BRESP %0d, expected %0d", x.describe(), x.bresp, expect_resp));
    end else begin
      hit("dma_write_answered");
      if (x.bresp == AXI_RESP_SLVERR) begin
        hit(choose(x.ax.burst == AXI_BURST_FIXED, "dma_fixed_slverr", "dma_write_slverr"));
      end
      if (x.ax.lock && x.bresp == AXI_RESP_OKAY) hit("dma_exclusive_okay");
    end
    dma_shape_covers(x);
    foreach (x.lines[i]) begin
      cz_line_t line;
      line = x.lines[i];
      if (x.bresp == AXI_RESP_SLVERR && read_err_injected.exists(line) &&
          read_err_injected[line] > x.read_err_at[line]) begin
        poison(line, "DMA write answered SLVERR after a memory read error");
      end
      if (!dma_pend.exists(line)) continue;
      for (int p = 0; p < dma_pend[line].size(); p++) if (dma_pend[line][p].seq == x.seq) dma_pend[line][p].performed = 1'b1;
      take_performed(line);
    end
  endfunction

  function void dma_read_accepted(cz_tb_dma_xfer x);
    foreach (x.lines[i]) begin
      cz_line_t line;
      line = x.lines[i];
      touched[line] = 1'b1;
      x.read_err_at[line] = read_err_injected.exists(line) ? read_err_injected[line] : 0;
      if (!hist_users.exists(line)) begin
        hist_users[line] = 0;
        hist[line].delete();
        hist[line].push_back(gold(line));
      end
      hist_users[line]++;
      x.hist_start[line] = hist[line].size() - 1;
    end
  endfunction

  // A beat equals the line's value at some moment since the burst was
  // accepted, on every byte it carries
  function void dma_read_beat(cz_tb_dma_xfer x, int n);
    cz_line_t line;
    line_data_t data;
    line_strb_t mask;
    logic [1:0] resp;
    int expect_resp;
    bit err_seen;
    bit ok;
    logic [PADDR_W-1:0] base;
    line = x.beat_line(n);
    resp = x.rresp[n];
    err_seen = read_err_injected.exists(line) && read_err_injected[line] > x.read_err_at[line];
    if (x.expect_resp >= 0) expect_resp = x.expect_resp;
    else if (dma_decerr()) expect_resp = AXI_RESP_DECERR;
    else if (x.ax.burst == AXI_BURST_FIXED) expect_resp = AXI_RESP_SLVERR;
    else if (err_seen) expect_resp = cfg.dma_err_strict || resp != AXI_RESP_OKAY ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    else expect_resp = AXI_RESP_OKAY;
    if (resp != 2'(expect_resp)) begin
      error($sformatf("DMA %s beat %0d: RRESP %0d, expected %0d", x.describe(), n, resp, expect_resp
            ));
      return;
    end
    if (resp == AXI_RESP_DECERR) begin
      if (x.rdata[n] != '0) error($sformatf("DMA %s beat %0d: DECERR with data", x.describe(), n));
      return;
    end
    if (resp == AXI_RESP_SLVERR) begin
      hit(choose(x.ax.burst == AXI_BURST_FIXED, "dma_fixed_slverr", "dma_read_slverr"));
      if (x.rdata[n] != '0) error($sformatf("DMA %s beat %0d: SLVERR with data", x.describe(), n));
      return;
    end
    if (poisoned.exists(line)) return;
    base = x.beat_addr(n) & ~PADDR_W'(15);
    data = '0;
    mask = '0;
    // Every beat carries its whole 16-byte chunk, whatever its lanes
    for (int l = 0; l < AXI_STRB_W; l++) begin
      int unsigned at;
      at = int'(base[OFFSET_W-1:0]) + l;
      data[at*8+:8] = x.rdata[n][l*8+:8];
      mask[at] = 1'b1;
    end
    ok = 1'b0;
    for (int v = x.hist_start[line]; v < hist[line].size() && !ok; v++) begin
      if (same_bytes(hist[line][v], data, mask)) begin
        ok = 1'b1;
        if (v < hist[line].size() - 1) hit("dma_read_saw_older_value");
      end
    end
    if (!ok && search(line, data, mask, 1'b1)) begin
      ok = 1'b1;
      hit("dma_read_saw_pending_write");
    end
    if (!ok) begin
      error($sformatf(
            "DMA %s beat %0d (line %h): data %h on lanes %h, golden line %h",
            x.describe(),
            n,
            line,
            x.rdata[n],
            x.beat_lanes(n),
            gold(line)
            ));
    end else if (cfg.dma_line_once) begin
      dma_line_version(x, line, data, mask);
    end
  endfunction

  // The port reads each line of a burst once, so the bytes that a burst has
  // returned from one line must all equal one value the line has held since
  // the burst was accepted. A chunk returned twice must come back the same.
  function void dma_line_version(cz_tb_dma_xfer x, cz_line_t line, line_data_t data,
                                 line_strb_t mask);
    line_data_t seen;
    line_strb_t seen_mask;
    bit ok;
    if (x.line_failed.exists(line)) return;
    if (!x.line_mask.exists(line)) begin
      x.line_data[line] = data;
      x.line_mask[line] = mask;
      return;
    end
    seen_mask = x.line_mask[line] | mask;
    if (!same_bytes(x.line_data[line], data, x.line_mask[line] & mask)) begin
      error($sformatf(
            "DMA %s: line %h returned a chunk twice with different data", x.describe(), line));
      x.line_failed[line] = 1'b1;
      return;
    end
    seen = merge(x.line_data[line], data, mask);
    ok = 1'b0;
    for (int v = x.hist_start[line]; v < hist[line].size() && !ok; v++) begin
      ok = same_bytes(hist[line][v], seen, seen_mask);
    end
    if (!ok) ok = search(line, seen, seen_mask, 1'b1);
    if (!ok) begin
      error($sformatf(
            "DMA %s: beats of line %h come from more than one version: %h on bytes %h",
            x.describe(),
            line,
            seen,
            seen_mask
            ));
      x.line_failed[line] = 1'b1;
      return;
    end
    x.line_data[line] = seen;
    x.line_mask[line] = seen_mask;
    hit("dma_read_line_one_version");
  endfunction

  function void dma_read_done(cz_tb_dma_xfer x);
    if (x.ax.lock) begin
      bit all_okay;
      all_okay = 1'b1;
      foreach (x.rresp[i]) all_okay &= x.rresp[i] == AXI_RESP_OKAY;
      if (all_okay) hit("dma_exclusive_okay");
    end
    dma_shape_covers(x);
    foreach (x.lines[i]) begin
      cz_line_t line;
      line = x.lines[i];
      if (!hist_users.exists(line)) continue;
      hist_users[line]--;
      if (hist_users[line] <= 0) begin
        hist_users.delete(line);
        hist.delete(line);
      end
    end
  endfunction

  function void dma_shape_covers(cz_tb_dma_xfer x);
    string kind;
    kind = choose(x.write, "write", "read");
    case (x.ax.burst)
      AXI_BURST_WRAP: hit($sformatf("dma_%s_wrap", kind));
      AXI_BURST_INCR: hit($sformatf("dma_%s_incr", kind));
      default: hit($sformatf("dma_%s_fixed", kind));
    endcase
    hit($sformatf("dma_%s_size%0d", kind, x.ax.size));
    if (x.lines.size() > 1) hit($sformatf("dma_%s_crosses_line", kind));
    if (x.ax.addr[OFFSET_W-1:0] != '0) hit($sformatf("dma_%s_starts_inside_line", kind));
    if (x.ax.len == 8'hff) hit($sformatf("dma_%s_len256", kind));
  endfunction

  // Nothing may be left waiting for evidence at the end of a test
  function void final_checks();
    foreach (amo_pend[line]) begin
      for (int i = 0; i < amo_pend[line].size(); i++) begin
        error($sformatf(
              "line %h: AMO %s of tile %0d never answered in a consistent order",
              line,
              amo_pend[line][i].op.name(),
              amo_pend[line][i].tile
              ));
      end
    end
    foreach (dma_pend[line]) begin
      error($sformatf("line %h: %0d DMA write pieces never answered", line, dma_pend[line].size()));
    end
  endfunction

  function int reads_of(cz_line_t line);
    return mem_reads.exists(line) ? mem_reads[line] : 0;
  endfunction

  function int writes_of(cz_line_t line);
    return mem_writes.exists(line) ? mem_writes[line] : 0;
  endfunction

  function void report();
    foreach (cover_count[name]) $display("COVER %s %0d", name, cover_count[name]);
  endfunction
endclass

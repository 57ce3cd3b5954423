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

  // AMO waiting for its first evidence, at most one per line
  typedef struct {
    int tile;
    cz_amo_e op;
    bit dw;
    logic [OFFSET_W-1:0] offset;
    logic [63:0] operand;
    bit applied;
    logic [63:0] old;
  } amo_t;
  amo_t amo_pend[cz_line_t];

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

  function line_data_t gold(cz_line_t line);
    if (!golden.exists(line)) golden[line] = mem.read(line);
    touched[line] = 1'b1;
    return golden[line];
  endfunction

  // After a reset the fabric and the L2s hold nothing, so memory is the truth
  function void restart();
    golden.delete();
    amo_pend.delete();
  endfunction

  function void poison(cz_line_t line, string why);
    if (!poisoned.exists(line)) note($sformatf("line %h unchecked from now on: %s", line, why));
    poisoned[line] = 1'b1;
    amo_pend.delete(line);
  endfunction

  // Value of any copy handed to or held by an L2
  function void check_data(int tile, cz_line_t line, line_data_t data, string where);
    line_data_t expect_data;
    if (poisoned.exists(line)) begin
      hit("data_unchecked_after_error");
      return;
    end
    expect_data = gold(line);
    if (data === expect_data) return;
    if (amo_pend.exists(line) && !amo_pend[line].applied) begin
      line_data_t after;
      after = amo_apply(expect_data, amo_pend[line]);
      if (data === after) begin
        amo_pend[line].applied = 1'b1;
        amo_pend[line].old = amo_word(expect_data, amo_pend[line]);
        golden[line] = after;
        hit("amo_seen_before_result");
        return;
      end
    end
    error($sformatf("tile %0d line %h %s: data %h, golden %h", tile, line, where, data, expect_data
          ));
  endfunction

  function void store(int tile, cz_line_t line, line_data_t data);
    touched[line] = 1'b1;
    golden[line]  = data;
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

  // AMOs
  function logic [63:0] amo_word(line_data_t data, amo_t amo);
    int unsigned byte_at;
    byte_at = amo.dw ? (amo.offset & 6'h38) : (amo.offset & 6'h3c);
    return amo.dw ? data[byte_at*8+:64] : {32'b0, data[byte_at*8+:32]};
  endfunction

  function logic [63:0] amo_calc(cz_amo_e op, bit dw, logic [63:0] old, logic [63:0] opnd);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] result;
    a = dw ? old : {{32{old[31]}}, old[31:0]};
    b = dw ? opnd : {{32{opnd[31]}}, opnd[31:0]};
    case (op)
      AMO_SWAP: result = b;
      AMO_ADD:  result = a + b;
      AMO_XOR:  result = a ^ b;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_MIN:  result = ($signed(a) < $signed(b)) ? a : b;
      AMO_MAX:  result = ($signed(a) > $signed(b)) ? a : b;
      AMO_MINU: result = dw ? ((a < b) ? a : b) : ((a[31:0] < b[31:0]) ? a : b);
      AMO_MAXU: result = dw ? ((a > b) ? a : b) : ((a[31:0] > b[31:0]) ? a : b);
      default:  result = a;
    endcase
    return result;
  endfunction

  function line_data_t amo_apply(line_data_t data, amo_t amo);
    int unsigned byte_at;
    logic [63:0] result;
    line_data_t out;
    out = data;
    byte_at = amo.dw ? (amo.offset & 6'h38) : (amo.offset & 6'h3c);
    result = amo_calc(amo.op, amo.dw, amo_word(data, amo), amo.operand);
    if (amo.dw) out[byte_at*8+:64] = result;
    else out[byte_at*8+:32] = result[31:0];
    return out;
  endfunction

  function bit amo_busy(cz_line_t line);
    return amo_pend.exists(line);
  endfunction

  function void amo_issue(int tile, cz_line_t line, cz_amo_e op, bit dw,
                          logic [OFFSET_W-1:0] offset, logic [63:0] operand);
    amo_t amo;
    amo.tile = tile;
    amo.op = op;
    amo.dw = dw;
    amo.offset = offset;
    amo.operand = operand;
    amo.applied = 1'b0;
    amo.old = '0;
    touched[line] = 1'b1;
    if (!poisoned.exists(line) && !cfg.amo_expect_err) amo_pend[line] = amo;
  endfunction

  function void amo_result(int tile, cz_line_t line, bit err, logic [63:0] old_value);
    amo_t amo;
    logic [63:0] expect_old;
    logic [63:0] mask;
    if (cfg.amo_expect_err) begin
      if (!err)
        error($sformatf(
              "tile %0d line %h: AMO result without err in a build without AMOs", tile, line));
      else hit("amo_error_completion");
      amo_pend.delete(line);
      return;
    end
    if (err) begin
      if (read_err_injected.exists(line)) hit("amo_error_from_memory");
      else error($sformatf("tile %0d line %h: AMO result with err set", tile, line));
      poison(line, "AMO with an error");
      return;
    end
    if (!amo_pend.exists(line)) return;
    amo = amo_pend[line];
    if (!amo.applied) begin
      expect_old   = amo_word(gold(line), amo);
      golden[line] = amo_apply(gold(line), amo);
    end else begin
      expect_old = amo.old;
    end
    mask = amo.dw ? '1 : 64'h0000_0000_ffff_ffff;
    if ((old_value & mask) !== (expect_old & mask)) begin
      error($sformatf(
            "tile %0d line %h: AMO %s old value %h, expected %h",
            tile,
            line,
            amo.op.name(),
            old_value & mask,
            expect_old & mask
            ));
    end
    hit("amo_result");
    amo_pend.delete(line);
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

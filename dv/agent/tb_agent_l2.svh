// L2 controller model, written from the L2 port rules of the interface
// specification. Included in tb_agent; every task runs from its clock block.

// Cache contents and the latest value of every line anywhere
cz_l2_state_e l2_st[MAX_LINES];
line_bits_t l2_data[MAX_LINES];
line_bits_t gold[MAX_LINES];

// Outstanding request per line
bit l2_out[MAX_LINES];
cz_l2_op_e l2_out_op[MAX_LINES];
longint unsigned l2_out_start[MAX_LINES];
int unsigned l2_out_count;

// Data the L2 last handed out for a line, by probe response or eviction
line_bits_t given[MAX_LINES];
bit given_dirty[MAX_LINES];

// Error bit home set on the Data of each line's current request, and the
// Data, Grant, InvAck and AmoResult messages for it not yet handed to the
// agent
bit expect_fill_err[MAX_LINES];
int unsigned rsp_undelivered[MAX_LINES];

// The AMO each line has outstanding, and the old value home returned for it
cz_l2_req_t l2_amo[MAX_LINES];
logic [63:0] expect_amo_old[MAX_LINES];

// Share of AMOs that are misaligned or name no operation
int unsigned amo_bad_pct;

// Request channel
cz_l2_req_t req_beats[$];
bit req_v;
cz_l2_req_t req_cur;
int unsigned req_gap;

// Fill channel
bit fill_open;
int unsigned fill_beat;
cz_l2_fill_t fill_first;
line_bits_t fill_bits;
int unsigned fill_stall;

// Probes in flight and their responses
typedef struct {
  probe_id_t id;
  cz_l2_state_e state;
  line_bits_t data;
  longint unsigned due;
} presp_entry_t;
presp_entry_t presp_q[$];
bit probe_busy[AGENT_PROBES];
bit presp_open;
presp_entry_t presp_cur;
int unsigned presp_beat;
int unsigned probe_stall;

// Counters
longint unsigned l2_completed;
longint unsigned l2_issued;
longint unsigned l2_last_progress;

function automatic int line_index(input cz_line_t line);
  for (int unsigned i = 0; i < num_lines; i++) begin
    if (line_of(i) == line) begin
      return int'(i);
    end
  end
  return -1;
endfunction

task automatic l2_reset();
  for (int unsigned i = 0; i < MAX_LINES; i++) begin
    l2_st[i] = L2_STATE_I;
    l2_out[i] = 1'b0;
    given_dirty[i] = 1'b0;
  end
  l2_out_count = 0;
  req_beats.delete();
  req_v = 1'b0;
  req_gap = 0;
  fill_open = 1'b0;
  fill_beat = 0;
  fill_stall = 0;
  presp_q.delete();
  for (int unsigned p = 0; p < AGENT_PROBES; p++) begin
    probe_busy[p] = 1'b0;
  end
  presp_open = 1'b0;
  presp_beat = 0;
  probe_stall = 0;
  l2_req_valid <= 1'b0;
  l2_fill_ready <= 1'b0;
  l2_probe_ready <= 1'b0;
  l2_presp_valid <= 1'b0;
endtask

// Request generation
// One request per line. A Put keeps the line, frozen, until its last beat
// is accepted.
task automatic l2_issue(input int unsigned idx, input cz_l2_op_e op);
  cz_l2_req_t beat;
  beat = '0;
  beat.op = op;
  beat.line = line_of(idx);
  beat.last = 1'b1;
  if (op == L2_AMO) begin
    beat.amo_op = cz_amo_e'($urandom % 9);
    beat.amo_dw = 1'($urandom % 2);
    beat.offset = beat.amo_dw ? 6'(($urandom % 8) << 3) : 6'(($urandom % 16) << 2);
    beat.data = {$urandom, $urandom, $urandom, $urandom};
    if (chance(amo_bad_pct)) begin
      if (chance(50)) begin
        beat.amo_op = cz_amo_e'(rand_range(9, 15));
      end else begin
        beat.offset = beat.offset | 6'(rand_range(1, beat.amo_dw ? 7 : 3));
      end
    end
    l2_amo[idx] = beat;
  end
  if (op == L2_PUTE || op == L2_PUTM) begin
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      beat.data = l2_data[idx][b*PAYLOAD_W+:PAYLOAD_W];
      beat.last = b == BEATS_PER_LINE - 1;
      req_beats.push_back(beat);
    end
  end else begin
    req_beats.push_back(beat);
  end
  l2_out[idx] = 1'b1;
  l2_out_op[idx] = op;
  l2_out_start[idx] = cycle;
  l2_out_count++;
  l2_issued++;
  l2_last_progress = cycle;
endtask

task automatic l2_new_request();
  int unsigned idx;
  cz_l2_op_e op;
  idx = $urandom % num_lines;
  if (l2_out[idx] || l2_out_count >= max_outstanding) begin
    return;
  end
  if (chance(amo_pct)) begin
    op = L2_AMO;
  end else begin
    unique case (l2_st[idx])
      L2_STATE_I: op = chance(getm_pct) ? L2_GETM : L2_GETS;
      L2_STATE_S: begin
        if (chance(50)) begin
          op = L2_UPGRADE;
        end else begin
          // Silent eviction of a shared line
          l2_st[idx] = L2_STATE_I;
          return;
        end
      end
      L2_STATE_E: op = L2_PUTE;
      default: op = L2_PUTM;
    endcase
  end
  l2_issue(idx, op);
endtask

// A store hits only an E or M line with nothing outstanding
task automatic l2_store_line(input int unsigned idx);
  if (l2_out[idx] || !(l2_st[idx] == L2_STATE_E || l2_st[idx] == L2_STATE_M)) begin
    return;
  end
  l2_data[idx] = rand_line_data();
  gold[idx] = l2_data[idx];
  l2_st[idx] = L2_STATE_M;
endtask

task automatic l2_store();
  l2_store_line($urandom % num_lines);
endtask

task automatic l2_req_step();
  int idx;
  if (req_v && l2_req_ready) begin
    req_v = 1'b0;
    void'(req_beats.pop_front());
    req_gap = chance(gap_pct) ? rand_range(1, 4) : 0;
    if (req_cur.last) begin
      idx = line_index(req_cur.line);
      if (req_cur.op == L2_PUTE || req_cur.op == L2_PUTM) begin
        // The eviction is accepted: the line leaves the cache
        given[idx] = l2_data[idx];
        given_dirty[idx] = req_cur.op == L2_PUTM;
        l2_st[idx] = L2_STATE_I;
        l2_out[idx] = 1'b0;
        l2_out_count--;
        l2_completed++;
        l2_last_progress = cycle;
      end
    end
  end
  if (!req_v && req_gap > 0) begin
    req_gap--;
  end
  if (!req_v && req_gap == 0 && req_beats.size() == 0 && generating && chance(req_pct)) begin
    l2_new_request();
  end
  if (!req_v && req_gap == 0 && req_beats.size() > 0) begin
    req_v = 1'b1;
    req_cur = req_beats[0];
  end
  l2_req_valid <= req_v;
  l2_req <= req_v ? req_cur : cz_l2_req_t'('0);
endtask

// Fills
task automatic l2_fill_install(input cz_l2_fill_t first, input line_bits_t bits);
  int idx;
  idx = line_index(first.line);
  if (idx < 0 || !l2_out[idx]) begin
    fail($sformatf("fill for line %h without a request", first.line));
    return;
  end
  unique case (l2_out_op[idx])
    L2_GETS: begin
      if (first.kind != FILL_S && first.kind != FILL_E) begin
        fail($sformatf("GetS of line %h completed by fill kind %0d", first.line, first.kind));
      end
    end
    L2_GETM: begin
      if (first.kind != FILL_M) begin
        fail($sformatf("GetM of line %h completed by fill kind %0d", first.line, first.kind));
      end
    end
    L2_UPGRADE: begin
      if (first.kind != FILL_M && first.kind != FILL_UPGRADE) begin
        fail($sformatf("Upgrade of line %h completed by fill kind %0d", first.line, first.kind));
      end
      if (first.kind == FILL_UPGRADE && l2_st[idx] != L2_STATE_S) begin
        fail($sformatf("FILL_UPGRADE of line %h after its S copy was invalidated", first.line));
      end
    end
    L2_AMO: begin
`ifdef CZ_NO_AMO
      if (first.kind != FILL_AMO || !first.err) begin
        fail($sformatf("AMO of line %h completed by fill kind %0d err %0d", first.line,
                       first.kind, first.err));
      end
`else
      if (first.kind != FILL_AMO || first.err != expect_fill_err[idx]) begin
        fail($sformatf("AMO of line %h completed by fill kind %0d err %0d, expected err %0d",
                       first.line, first.kind, first.err, expect_fill_err[idx]));
      end else if (!first.err && bits[63:0] !== expect_amo_old[idx]) begin
        fail($sformatf("AMO of line %h returned %h, expected %h", first.line, bits[63:0],
                       expect_amo_old[idx]));
      end
      if (l2_st[idx] != L2_STATE_I) begin
        fail($sformatf("L2 kept line %h in %s across its own AMO", first.line,
                       state_name(l2_st[idx])));
      end
`endif
    end
    default: fail($sformatf("fill for line %h during its eviction", first.line));
  endcase
  if (fill_is_line(first.kind)) begin
    if (bits !== gold[idx]) begin
      fail($sformatf("fill data of line %h differs from the latest value", first.line));
    end
    if (first.err != expect_fill_err[idx]) begin
      fail($sformatf("fill err of line %h is %0d", first.line, first.err));
    end
    l2_data[idx] = bits;
  end
  unique case (first.kind)
    FILL_S: l2_st[idx] = L2_STATE_S;
    FILL_E: l2_st[idx] = L2_STATE_E;
    FILL_M, FILL_UPGRADE: l2_st[idx] = L2_STATE_M;
    default: ;
  endcase
  fill_done_hook(idx, first.kind);
  l2_out[idx] = 1'b0;
  l2_out_count--;
  l2_completed++;
  l2_last_progress = cycle;
endtask

task automatic l2_fill_step();
  if (l2_fill_valid && l2_fill_ready) begin
    if (!fill_open) begin
      int idx;
      idx = line_index(l2_fill.line);
      if (idx >= 0 && rsp_undelivered[idx] != 0) begin
        fail($sformatf("fill of line %h before its Data and every InvAck", l2_fill.line));
      end
      fill_first = l2_fill;
      fill_beat = 0;
      fill_open = 1'b1;
    end else if (l2_fill.kind != fill_first.kind || l2_fill.line != fill_first.line
                 || l2_fill.err != fill_first.err) begin
      fail("fill beats of one transfer differ in kind, line or err");
    end
    if (fill_beat < BEATS_PER_LINE) begin
      fill_bits[fill_beat*PAYLOAD_W+:PAYLOAD_W] = l2_fill.data;
    end
    if (fill_is_line(l2_fill.kind)) begin
      if (l2_fill.last != (fill_beat == BEATS_PER_LINE - 1)) begin
        fail("line fill with a misplaced last beat");
      end
    end else if (!l2_fill.last) begin
      fail("one-beat fill without last");
    end
    fill_beat++;
    if (l2_fill.last) begin
      fill_open = 1'b0;
      l2_fill_install(fill_first, fill_bits);
    end
  end
  if (fill_stall > 0) begin
    fill_stall--;
    l2_fill_ready <= 1'b0;
  end else begin
    if (chance(long_stall_pct)) begin
      fill_stall = rand_range(20, 80);
    end
    l2_fill_ready <= chance(fill_ready_pct);
  end
endtask

// Probes are answered from the state at their acceptance, in any order
task automatic l2_probe_step();
  int idx;
  presp_entry_t entry;
  if (l2_probe_valid && l2_probe_ready) begin
    idx = line_index(l2_probe.line);
    if (probe_busy[l2_probe.id]) begin
      fail($sformatf("probe id %0d reused before its response", l2_probe.id));
    end
    if (l2_fill_valid && l2_fill.line == l2_probe.line || fill_open && fill_first.line == l2_probe.line) begin
      fail($sformatf("probe of line %h during its fill (kind %0d)", l2_probe.line,
                     l2_fill_valid ? l2_fill.kind : fill_first.kind));
    end
    probe_busy[l2_probe.id] = 1'b1;
    entry.id = l2_probe.id;
    entry.state = idx < 0 ? L2_STATE_I : l2_st[idx];
    entry.data = idx < 0 ? '0 : l2_data[idx];
    entry.due = cycle + rand_range(0, probe_lat_max);
    if (idx >= 0) begin
      if (entry.state == L2_STATE_E || entry.state == L2_STATE_M) begin
        given[idx] = l2_data[idx];
        given_dirty[idx] = entry.state == L2_STATE_M;
      end
      unique case (l2_probe.kind)
        PROBE_SHARE: if (l2_st[idx] != L2_STATE_I) l2_st[idx] = L2_STATE_S;
        PROBE_INV: l2_st[idx] = L2_STATE_I;
        default: ;
      endcase
    end
    probe_hook(idx, l2_probe.kind, entry.state);
    presp_q.push_back(entry);
  end
  if (probe_stall > 0) begin
    probe_stall--;
    l2_probe_ready <= 1'b0;
  end else begin
    if (chance(long_stall_pct)) begin
      probe_stall = rand_range(10, 60);
    end
    l2_probe_ready <= chance(probe_ready_pct);
  end
endtask

task automatic l2_presp_step();
  int pick;
  cz_l2_presp_t beat;
  bit owned;
  if (presp_open && l2_presp_valid && l2_presp_ready) begin
    owned = presp_cur.state == L2_STATE_E || presp_cur.state == L2_STATE_M;
    presp_beat++;
    if (!owned || presp_beat == BEATS_PER_LINE) begin
      presp_open = 1'b0;
      probe_busy[presp_cur.id] = 1'b0;
    end
  end
  // A new response starts only after the previous one has finished
  if (!presp_open && presp_q.size() > 0) begin
    pick = -1;
    for (int i = 0; i < presp_q.size(); i++) begin
      if (presp_q[i].due <= cycle && (pick < 0 || chance(40))) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      presp_cur = presp_q[pick];
      presp_q.delete(pick);
      presp_open = 1'b1;
      presp_beat = 0;
    end
  end
  // Valid may drop between beats, but not under an offered beat
  if (presp_open && !(l2_presp_valid && !l2_presp_ready && presp_cur.id == l2_presp.id)
      && chance(gap_pct)) begin
    l2_presp_valid <= 1'b0;
  end else if (presp_open) begin
    owned = presp_cur.state == L2_STATE_E || presp_cur.state == L2_STATE_M;
    beat.id = presp_cur.id;
    beat.state = presp_cur.state;
    beat.data = owned ? presp_cur.data[presp_beat*PAYLOAD_W+:PAYLOAD_W] : '0;
    beat.last = !owned || presp_beat == BEATS_PER_LINE - 1;
    l2_presp_valid <= 1'b1;
    l2_presp <= beat;
  end else begin
    l2_presp_valid <= 1'b0;
  end
endtask

task automatic l2_step();
  l2_req_step();
  l2_fill_step();
  l2_probe_step();
  l2_presp_step();
  if (generating && chance(store_pct)) begin
    l2_store();
  end
endtask

// AXI master of the I/O port testbench, included in tb_iop.

// Memory
function automatic chunk_data_t chunk_now(input logic [PADDR_W-1:0] addr);
  longint unsigned key;
  key = longint'(addr >> 4);
  if (!memory.exists(key) || memory[key].versions.size() == 0) return init_chunk(addr, seed);
  return memory[key].versions[$].data;
endfunction

function automatic line_data_t line_now(input cz_line_t line);
  line_data_t data;
  for (int c = 0; c < BEATS_PER_LINE; c++) begin
    data[c*AXI_DATA_W+:AXI_DATA_W] = chunk_now({line, OFFSET_W'(c * 16)});
  end
  return data;
endfunction

function automatic void write_line(input cz_line_t line, input line_mask_t mask,
                                   input line_data_t data);
  for (int c = 0; c < BEATS_PER_LINE; c++) begin
    logic [PADDR_W-1:0] addr;
    longint unsigned key;
    version_t version;
    if (mask[c*16+:16] == '0) continue;
    addr = {line, OFFSET_W'(c * 16)};
    key = longint'(addr >> 4);
    version.data = chunk_now(addr);
    for (int k = 0; k < 16; k++) begin
      if (mask[c*16+k]) version.data[8*k+:8] = data[(c*16+k)*8+:8];
    end
    version.written = cycle;
    if (!memory.exists(key)) memory[key] = new();
    memory[key].versions.push_back(version);
  end
endfunction

// A read beat is right when the whole chunk equals one value that the chunk
// held at some time between the burst's acceptance and the beat
function automatic logic chunk_seen(input logic [PADDR_W-1:0] addr, input chunk_data_t value,
                                    input longint from);
  longint unsigned key;
  key = longint'(addr >> 4);
  if (!memory.exists(key) || memory[key].versions.size() == 0)
    return value == init_chunk(addr, seed);
  if (value == init_chunk(addr, seed) && memory[key].versions[0].written > from) return 1'b1;
  for (int i = 0; i < memory[key].versions.size(); i++) begin
    logic alive;
    alive = i + 1 == memory[key].versions.size() || memory[key].versions[i+1].written > from;
    if (alive && memory[key].versions[i].data == value) return 1'b1;
  end
  return 1'b0;
endfunction

// Lines that the home model answers with an error
function automatic logic poisoned(input cz_line_t line, input logic write);
  logic [31:0] h;
  h = (32'(line) ^ 32'(line >> 32) ^ (write ? 32'h5a5a5a5a : 32'h0)) * 32'h2545f491;
  return ((h >> 16) % 100) < err_pct;
endfunction

// Burst generation
function automatic logic [PADDR_W-1:0] random_addr();
  return pages[$urandom%pages.size()] | 48'(rand_range(0, num_lines * LINE_BYTES - 1));
endfunction

function automatic burst_c make_burst(input logic write);
  cz_axi_ax_t ax;
  int unsigned kind;
  ax = '0;
  ax.id = AXI_ID_W'(rand_range(0, num_ids - 1));
  ax.lock = chance(5);
  ax.cache = 4'($urandom);
  ax.prot = 3'($urandom);
  ax.size = chance(narrow_pct) ? 3'(rand_range(0, 3)) : 3'd4;
  if (chance(bad_pct)) begin
    ax.addr = random_addr();
    ax.len = chance(20) ? 8'($urandom) : 8'(rand_range(0, 7));
    kind = rand_range(0, 4);
    unique case (kind)
      0: ax.burst = AXI_BURST_FIXED;
      1: ax.burst = 2'b11;
      2: begin
        ax.burst = AXI_BURST_INCR;
        ax.size  = 3'(rand_range(5, 7));
      end
      3: begin
        ax.burst = AXI_BURST_WRAP;
        ax.len   = chance(50) ? 8'd0 : 8'(2 * rand_range(1, 7));
      end
      default: begin
        ax.burst = AXI_BURST_WRAP;
        ax.len   = 8'd3;
        ax.size  = 3'(rand_range(1, 4));
        ax.addr  = ax.addr | 48'd1;
      end
    endcase
  end else if (chance(wrap_pct)) begin
    ax.burst = AXI_BURST_WRAP;
    ax.len   = wrap_beats != 0 ? 8'(wrap_beats - 1) : 8'((2 << rand_range(0, 3)) - 1);
    ax.addr  = random_addr() & ~((48'd1 << ax.size) - 1);
    if (ax.addr[OFFSET_W-1:0] == '0 && chance(mid_line_pct)) begin
      ax.addr = ax.addr | 48'(rand_range(1, (LINE_BYTES >> ax.size) - 1) << ax.size);
    end
  end else begin
    longint unsigned aligned;
    longint unsigned room;
    ax.burst = AXI_BURST_INCR;
    ax.addr  = random_addr();
    if (chance(70)) ax.addr = ax.addr & ~((48'd1 << ax.size) - 1);
    ax.len = chance(long_pct) ? 8'(rand_range(8, 255)) : 8'(rand_range(0, 7));
    aligned = longint'(ax.addr) & ~((64'd1 << ax.size) - 1);
    room = ((aligned | 64'hfff) + 1 - aligned) >> ax.size;
    if (64'(ax.len) + 1 > room) ax.len = 8'(room - 1);
  end
  return finish_burst(ax, write);
endfunction

function automatic burst_c finish_burst(input cz_axi_ax_t ax, input logic write);
  burst_c burst;
  burst = new();
  burst.serial = serial++;
  burst.write = write;
  burst.ax = ax;
  burst.bad = burst_unsupported(ax);
  burst.train = 1'b0;
  if (burst.bad) begin
    beat_t beat;
    beat.addr  = ax.addr;
    beat.line  = ax.addr[PADDR_W-1:OFFSET_W];
    beat.chunk = 0;
    beat.lanes = '0;
    for (int n = 0; n <= int'(ax.len); n++) burst.beats.push_back(beat);
  end else begin
    burst_beats(ax, burst.beats);
  end
  if (write) begin
    for (int n = 0; n <= int'(ax.len); n++) begin
      cz_axi_w_t wbeat;
      wbeat.data = {$urandom, $urandom, $urandom, $urandom};
      wbeat.strb = burst.beats[n].lanes;
      if (chance(strb_pct)) wbeat.strb = wbeat.strb & 16'($urandom);
      if (chance(5)) wbeat.strb = wbeat.strb | 16'($urandom);
      if (burst.bad) wbeat.strb = 16'($urandom);
      wbeat.last = n == int'(ax.len);
      burst.wbeats.push_back(wbeat);
    end
  end
  return burst;
endfunction

// What the port sends for a burst: one read or one write for every line the
// burst touches
function automatic void burst_runs(input burst_c burst, ref line_write_c runs[$]);
  line_write_c run;
  runs.delete();
  for (int n = 0; n < burst.beats.size(); n++) begin
    beat_t beat;
    beat = burst.beats[n];
    run  = null;
    foreach (runs[i]) if (runs[i].line == beat.line) run = runs[i];
    if (run == null) begin
      run = new();
      run.burst = burst;
      run.run = runs.size();
      run.line = beat.line;
      run.mask = '0;
      run.data = '0;
      run.matched = 1'b0;
      runs.push_back(run);
    end
    if (burst.write) begin
      for (int k = 0; k < 16; k++) begin
        int unsigned offset;
        offset = int'(beat.addr[5:4]) * 16 + k;
        if (beat.lanes[k] && burst.wbeats[n].strb[k]) begin
          run.mask[offset] = 1'b1;
          run.data[offset*8+:8] = burst.wbeats[n].data[8*k+:8];
        end
      end
    end
  end
endfunction

// Write train: TRAIN_ROUNDS rounds of whole-line writes, one for each of
// min_writes_out AWIDs, halfway through the operations. New writes are held
// until every earlier write has been answered, because open writes that
// share AWIDs would otherwise keep the train below the floor at home.
function automatic logic train_waiting();
  return train_due && ops_made >= num_ops / 2;
endfunction

function automatic logic writes_idle();
  if (aw_queue.size() != 0) return 1'b0;
  for (int i = 0; i < IDS; i++) if (writes_out[i].size() != 0) return 1'b0;
  return 1'b1;
endfunction

function automatic void send_write_train();
  logic [AXI_ID_W-1:0] ids[$];
  while (ids.size() < min_writes_out) begin
    logic [AXI_ID_W-1:0] id;
    logic taken;
    id = AXI_ID_W'(rand_range(0, num_ids - 1));
    taken = 1'b0;
    foreach (ids[i]) if (ids[i] == id) taken = 1'b1;
    if (!taken) ids.push_back(id);
  end
  for (int round = 0; round < TRAIN_ROUNDS; round++) begin
    foreach (ids[i]) begin
      cz_axi_ax_t ax;
      burst_c burst;
      ax = '0;
      ax.id = ids[i];
      ax.burst = AXI_BURST_INCR;
      ax.size = 3'd4;
      ax.len = 8'(BEATS_PER_LINE - 1);
      ax.addr = random_addr() & ~48'(LINE_BYTES - 1);
      burst = finish_burst(ax, 1'b1);
      burst.train = 1'b1;
      aw_queue.push_back(burst);
      foreach (burst.wbeats[n]) w_queue.push_back(burst.wbeats[n]);
      ops_made++;
    end
  end
  train_due = 1'b0;
  cover_write_train++;
endfunction

function automatic void generate_traffic();
  int unsigned budget;
  if (train_waiting() && writes_idle()) send_write_train();
  budget = first_cycle ? 2 : (ops_made < num_ops ? 1 : 0);
  while (budget != 0 && ar_queue.size() + aw_queue.size() < 6) begin
    logic   write;
    burst_c burst;
    write = first_cycle ? aw_queue.size() == 0 : !chance(read_pct);
    if (train_waiting() && write) break;
    if (first_cycle && ar_queue.size() != 0 && aw_queue.size() != 0) break;
    burst = make_burst(write);
    if (write) begin
      aw_queue.push_back(burst);
      foreach (burst.wbeats[n]) w_queue.push_back(burst.wbeats[n]);
    end else begin
      ar_queue.push_back(burst);
    end
    ops_made++;
    budget--;
  end
endfunction

// Handshakes seen at this edge
function automatic void accept_burst(input burst_c burst);
  line_write_c runs[$];
  burst.accepted = cycle;
  burst.next_beat = 0;
  burst.runs_done = 0;
  burst.err = 1'b0;
  last_progress = cycle;
  if (burst.ax.lock) cover_exclusive++;
  if (burst.bad) begin
    burst.runs = 0;
    if (burst.write) cover_bad_write++;
    else cover_bad_read++;
    expect_errors.push_back('{code: ERR_DMA, msg: burst.write ? MSG_WRITEPARTIAL : MSG_READONCE,
                            line: burst.ax.addr[PADDR_W-1:OFFSET_W]});
  end else begin
    burst_runs(burst, runs);
    burst.runs = runs.size();
    if (burst.ax.burst == AXI_BURST_WRAP) cover_wrap++;
    if (burst.ax.burst == AXI_BURST_WRAP && runs.size() > 1) cover_wrap_lines++;
    if (burst.ax.burst == AXI_BURST_WRAP && runs.size() > 1
        && burst.ax.addr[OFFSET_W-1:0] != '0) begin
      if (burst.write) cover_wrap_split++;
      else cover_read_split++;
    end
    if (burst.ax.size < 3'd4) cover_narrow++;
    if ((burst.ax.addr & ((48'd1 << burst.ax.size) - 1)) != '0) cover_unaligned++;
    if (burst.ax.len >= 8'd16) cover_long++;
    foreach (runs[i]) begin
      if (burst.write) begin
        foreach (burst.beats[n]) begin
          if (burst.beats[n].line == runs[i].line) runs[i].last_w = w_offered + n;
        end
        expect_writes.push_back(runs[i]);
        open_writes.push_back(runs[i]);
      end else begin
        expect_reads[runs[i].line] = expect_reads.exists(runs[i].line) ?
            expect_reads[runs[i].line] + 1 : 1;
      end
    end
  end
  if (burst.write) w_offered += int'(burst.ax.len) + 1;
  if (burst.write) writes_out[burst.ax.id].push_back(burst);
  else reads_out[burst.ax.id].push_back(burst);
endfunction

function automatic void check_r();
  burst_c burst;
  beat_t  beat;
  logic   want_err;
  beats_read++;
  last_progress = cycle;
  if (reads_out[r.id].size() == 0) begin
    error($sformatf("R beat with RID %0d, which has no read outstanding", r.id));
    return;
  end
  if (r_mid_burst && r.id != last_r_id) cover_r_interleave++;
  r_mid_burst = !r.last;
  last_r_id = r.id;
  burst = reads_out[r.id][0];
  beat = burst.beats[burst.next_beat];
  want_err = burst.bad || poisoned(beat.line, 1'b0);
  if (r.last != (burst.next_beat == int'(burst.ax.len))) begin
    error($sformatf(
          "RID %0d beat %0d of %0d: RLAST %0b", r.id, burst.next_beat, burst.ax.len + 1, r.last));
  end
  if (want_err) begin
    if (r.resp != AXI_RESP_SLVERR || r.data != '0) begin
      error($sformatf(
            "RID %0d beat %0d at %h: resp %0d data %h, expected SLVERR and zero",
            r.id,
            burst.next_beat,
            beat.addr,
            r.resp,
            r.data
            ));
    end
  end else begin
    if (r.resp != AXI_RESP_OKAY) begin
      error($sformatf(
            "RID %0d beat %0d at %h: resp %0d, expected OKAY",
            r.id,
            burst.next_beat,
            beat.addr,
            r.resp
            ));
    end
    if (!chunk_seen(beat.addr, r.data, burst.accepted)) begin
      error($sformatf(
            "RID %0d beat %0d at %h: data %h was never in memory while the read ran",
            r.id,
            burst.next_beat,
            beat.addr,
            r.data
            ));
    end
  end
  burst.got.push_back(r.data);
  burst.next_beat++;
  if (burst.next_beat > int'(burst.ax.len)) begin
    check_one_answer(burst);
    void'(reads_out[r.id].pop_front());
  end
endfunction

// Every beat that a read burst took from one line must come from a single
// Data answer for that line, delivered after the burst was accepted. With
// CHURN_PCT the home model changes a line after each answer, so a line read
// twice shows here.
function automatic void check_one_answer(input burst_c burst);
  cz_line_t lines[$];
  if (burst.bad) return;
  foreach (burst.beats[n]) begin
    logic listed;
    listed = 1'b0;
    foreach (lines[i]) if (lines[i] == burst.beats[n].line) listed = 1'b1;
    if (!listed) lines.push_back(burst.beats[n].line);
  end
  foreach (lines[i]) begin
    logic found;
    if (poisoned(lines[i], 1'b0)) continue;
    found = 1'b0;
    if (deliveries.exists(lines[i])) begin
      for (int d = deliveries[lines[i]].body.size() - 1; d >= 0 && !found; d--) begin
        line_data_t body;
        if (deliveries[lines[i]].delivered[d] < burst.accepted) break;
        body  = deliveries[lines[i]].body[d];
        found = 1'b1;
        foreach (burst.beats[n]) begin
          if (burst.beats[n].line == lines[i]
              && burst.got[n] != body[burst.beats[n].chunk*AXI_DATA_W+:AXI_DATA_W]) begin
            found = 1'b0;
          end
        end
      end
    end
    if (!found) begin
      error($sformatf(
            "RID %0d burst at %h: the beats of line %h do not all come from one Data answer",
            burst.ax.id,
            burst.ax.addr,
            lines[i]
            ));
    end
  end
endfunction

function automatic void check_b();
  burst_c burst;
  last_progress = cycle;
  if (writes_out[b.id].size() == 0) begin
    error($sformatf("B with BID %0d, which has no write outstanding", b.id));
    return;
  end
  burst = writes_out[b.id].pop_front();
  if (burst.runs_done != burst.runs) begin
    error($sformatf("B for BID %0d after %0d of %0d WriteDone", b.id, burst.runs_done, burst.runs));
  end
  if (b.resp != ((burst.bad || burst.err) ? AXI_RESP_SLVERR : AXI_RESP_OKAY)) begin
    error($sformatf(
          "B for BID %0d: resp %0d, expected %s",
          b.id,
          b.resp,
          (burst.bad || burst.err) ? "SLVERR" : "OKAY"
          ));
  end
endfunction

function automatic void observe_master();
  if (ar_valid && ar_ready) accept_burst(ar_queue.pop_front());
  if (aw_valid && aw_ready) accept_burst(aw_queue.pop_front());
  if (w_valid && w_ready) begin
    void'(w_queue.pop_front());
    beats_written++;
    w_taken++;
    last_progress = cycle;
  end
  if (w_valid && !w_ready && w_leads_aw()) cover_w_before_aw++;
  if (ar_valid && !ar_ready && aw_valid && !aw_ready) cover_both_full++;
  if (r_valid && r_ready) check_r();
  if (b_valid && b_ready) check_b();
  if (err_valid) check_error();
endfunction

// The offered W beat belongs to a burst whose AW has not been accepted
function automatic logic w_leads_aw();
  int unsigned waiting;
  waiting = 0;
  foreach (aw_queue[i]) waiting += aw_queue[i].wbeats.size();
  return w_queue.size() <= waiting;
endfunction

function automatic void check_error();
  for (int i = 0; i < expect_errors.size(); i++) begin
    if (expect_errors[i] == err) begin
      expect_errors.delete(i);
      return;
    end
  end
  error($sformatf("unexpected error record code %0d msg %0d line %h", err.code, err.msg, err.line));
endfunction

// Drive the next cycle
function automatic void drive_master();
  if (!ar_valid || ar_ready) begin
    ar_valid <= 1'b0;
    if (ar_queue.size() != 0 && (first_cycle || !chance(gap_pct))) begin
      ar_valid <= 1'b1;
      ar <= ar_queue[0].ax;
    end
  end
  // Now and then the AW is held back until its W beats have been offered
  // for a while
  if (aw_lag != 0) begin
    if (w_valid && w_leads_aw()) aw_lag--;
  end else if (!aw_valid && !first_cycle && chance(aw_lag_pct)) aw_lag = rand_range(1, 24);
  if (!aw_valid || aw_ready) begin
    aw_valid <= 1'b0;
    if (aw_queue.size() != 0 && (first_cycle || (aw_lag == 0 && !chance(gap_pct)))) begin
      aw_valid <= 1'b1;
      aw <= aw_queue[0].ax;
    end
  end
  if (!w_valid || w_ready) begin
    w_valid <= 1'b0;
    if (w_queue.size() != 0 && !chance(gap_pct)) begin
      w_valid <= 1'b1;
      w <= w_queue[0];
    end
  end
  b_ready <= chance(b_ready_pct);
  r_ready <= chance(r_ready_pct);
endfunction

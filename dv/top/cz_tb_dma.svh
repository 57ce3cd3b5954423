// DMA master on the I/O port

// One burst, its data and what came back
class cz_tb_dma_xfer;
  int seq;
  bit write;
  cz_axi_ax_t ax;
  logic [AXI_DATA_W-1:0] wdata[$];
  logic [AXI_STRB_W-1:0] wstrb[$];
  logic [AXI_DATA_W-1:0] rdata[$];
  logic [1:0] rresp[$];
  logic [1:0] bresp;
  // Response the test demands, or -1 when the reference model decides
  int expect_resp = -1;
  bit accepted;
  bit done;
  bit dropped;
  longint unsigned submit_cycle;
  longint unsigned present_cycle;
  bit first_after_reset;
  longint unsigned accept_cycle;
  longint unsigned done_cycle;

  // Reference model's view, set when the address is accepted
  cz_line_t lines[$];
  int hist_start[cz_line_t];
  int read_err_at[cz_line_t];
  int write_err_at[cz_line_t];

  // Bytes of each line that the read has returned so far
  line_data_t line_data[cz_line_t];
  line_strb_t line_mask[cz_line_t];
  bit line_failed[cz_line_t];

  function int beats();
    return int'(ax.len) + 1;
  endfunction

  // Address of beat n by the AXI burst rules
  function logic [PADDR_W-1:0] beat_addr(int n);
    longint unsigned bytes;
    longint unsigned start;
    longint unsigned aligned;
    longint unsigned wrap_bytes;
    longint unsigned lower;
    longint unsigned addr;
    bytes = longint'(1) << ax.size;
    start = longint'(ax.addr);
    aligned = (start / bytes) * bytes;
    case (ax.burst)
      AXI_BURST_FIXED: addr = start;
      AXI_BURST_WRAP: begin
        wrap_bytes = bytes * longint'(beats());
        lower = (start / wrap_bytes) * wrap_bytes;
        addr = start + longint'(n) * bytes;
        if (addr >= lower + wrap_bytes) addr -= wrap_bytes;
      end
      default: begin
        addr = n == 0 ? start : aligned + longint'(n) * bytes;
        // The port wraps an INCR burst that runs past its 4 KB page back to
        // the start of that page
        addr = (start & ~64'hfff) | (addr & 64'hfff);
      end
    endcase
    return PADDR_W'(addr);
  endfunction

  // Byte lanes that beat n carries
  function logic [AXI_STRB_W-1:0] beat_lanes(int n);
    logic [PADDR_W-1:0] addr;
    int unsigned bytes;
    int unsigned low;
    int unsigned high;
    logic [AXI_STRB_W-1:0] lanes;
    addr = beat_addr(n);
    bytes = 1 << ax.size;
    low = int'(addr[3:0]);
    high = int'((addr & ~PADDR_W'(bytes - 1)) & 4'hf) + bytes - 1;
    lanes = '0;
    for (int l = 0; l < AXI_STRB_W; l++) lanes[l] = l >= int'(low) && l <= int'(high);
    return lanes;
  endfunction

  function cz_line_t beat_line(int n);
    return cz_line_t'(beat_addr(n) >> OFFSET_W);
  endfunction

  // Lines the burst touches, in beat order, each once
  function void find_lines();
    bit seen[cz_line_t];
    lines.delete();
    for (int n = 0; n < beats(); n++) begin
      cz_line_t line;
      line = beat_line(n);
      if (!seen.exists(line)) begin
        seen[line] = 1'b1;
        lines.push_back(line);
      end
    end
  endfunction

  function string describe();
    string kind;
    if (write) kind = "write";
    else kind = "read";
    return $sformatf(
        "%s #%0d id %0d addr %h len %0d size %0d burst %0d lock %0b",
        kind,
        seq,
        ax.id,
        ax.addr,
        ax.len,
        ax.size,
        ax.burst,
        ax.lock
    );
  endfunction
endclass

class cz_tb_dma;
  virtual cz_tb_axi_if #(1'b0) vif;
  cz_tb_ref rm;
  int timeout = 5000;
  longint unsigned cycle;
  bit in_reset = 1'b1;

  // Backpressure in percent of cycles: gaps before valid, ready held low
  int valid_gap;
  int ready_bp;

  int next_seq;
  cz_tb_dma_xfer ar_q[$];
  cz_tb_dma_xfer aw_q[$];
  cz_tb_dma_xfer w_q[$];
  cz_tb_dma_xfer rd_out[int][$];
  cz_tb_dma_xfer wr_out[int][$];
  int w_beat;
  int r_beat[int];
  bit ar_v;
  bit aw_v;
  bit w_v;
  bit r_rdy;
  bit b_rdy;

  longint unsigned release_cycle;
  int reads_done;
  int writes_done;
  int max_reads_out;
  int max_writes_out;

  function new(virtual cz_tb_axi_if #(1'b0) vif, cz_tb_ref rm);
    this.vif = vif;
    this.rm  = rm;
  endfunction

  function bit chance(int pct);
    return pct > 0 && ($urandom_range(99) < pct);
  endfunction

  function int outstanding(cz_tb_dma_xfer out[int][$]);
    int count;
    count = 0;
    foreach (out[id]) count += out[id].size();
    return count;
  endfunction

  function bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 &&
        outstanding(rd_out) == 0 && outstanding(wr_out) == 0;
  endfunction

  // Transfers in flight are lost in a reset; those not yet presented stay
  // queued and go out from the first cycle after it
  function void reset_state();
    foreach (rd_out[id, i]) drop(rd_out[id][i]);
    foreach (wr_out[id, i]) drop(wr_out[id][i]);
    foreach (w_q[i]) if (w_q[i].accepted) drop(w_q[i]);
    rd_out.delete();
    wr_out.delete();
    r_beat.delete();
    w_q.delete();
    foreach (aw_q[i]) w_q.push_back(aw_q[i]);
    w_beat = 0;
    ar_v = 1'b0;
    aw_v = 1'b0;
    w_v = 1'b0;
  endfunction

  function void drop(cz_tb_dma_xfer x);
    if (x.done) return;
    x.done = 1'b1;
    x.dropped = 1'b1;
    x.done_cycle = cycle;
    rm.hit("dma_dropped_by_reset");
  endfunction

  function void drive_idle();
    vif.aw_valid <= 1'b0;
    vif.aw <= '0;
    vif.w_valid <= 1'b0;
    vif.w <= '0;
    vif.b_ready <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.ar <= '0;
    vif.r_ready <= 1'b0;
  endfunction

  // Burst building

  function cz_axi_ax_t make_ax(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len,
                               logic [1:0] burst, int size = 4);
    cz_axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = burst;
    ax.cache = 4'b0011;
    return ax;
  endfunction

  function cz_tb_dma_xfer new_xfer(bit write, cz_axi_ax_t ax);
    cz_tb_dma_xfer x;
    x = new();
    x.seq = next_seq++;
    x.write = write;
    x.ax = ax;
    x.find_lines();
    return x;
  endfunction

  // Random data on the beat's lanes; strobes all set when full is asked
  function void fill_random(cz_tb_dma_xfer x, bit full = 1'b1);
    x.wdata.delete();
    x.wstrb.delete();
    for (int n = 0; n < x.beats(); n++) begin
      logic [AXI_STRB_W-1:0] lanes;
      lanes = x.beat_lanes(n);
      x.wdata.push_back({$urandom, $urandom, $urandom, $urandom});
      x.wstrb.push_back(full ? lanes : lanes & AXI_STRB_W'($urandom));
    end
    begin
      logic [AXI_STRB_W-1:0] any;
      any = '0;
      foreach (x.wstrb[n]) any |= x.wstrb[n];
      if (any == '0) x.wstrb[0] = x.beat_lanes(0);
    end
  endfunction

  function void submit(cz_tb_dma_xfer x);
    x.submit_cycle = cycle;
    if (x.write) begin
      if (x.wdata.size() != x.beats()) fill_random(x);
      aw_q.push_back(x);
      w_q.push_back(x);
    end else begin
      ar_q.push_back(x);
    end
  endfunction

  function cz_tb_dma_xfer read_start(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len,
                                     logic [1:0] burst, int size = 4, bit lock = 1'b0);
    cz_tb_dma_xfer x;
    cz_axi_ax_t ax;
    ax = make_ax(id, addr, len, burst, size);
    ax.lock = lock;
    x = new_xfer(1'b0, ax);
    submit(x);
    return x;
  endfunction

  function cz_tb_dma_xfer write_start(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len,
                                      logic [1:0] burst, int size = 4, bit full = 1'b1,
                                      bit lock = 1'b0);
    cz_tb_dma_xfer x;
    cz_axi_ax_t ax;
    ax = make_ax(id, addr, len, burst, size);
    ax.lock = lock;
    x = new_xfer(1'b1, ax);
    fill_random(x, full);
    submit(x);
    return x;
  endfunction

  task wait_xfer(cz_tb_dma_xfer x, int limit = 0);
    int waited;
    waited = 0;
    if (limit == 0) limit = timeout;
    while (!x.done && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!x.done) rm.error($sformatf("DMA %s not answered after %0d cycles", x.describe(), limit));
  endtask

  task wait_idle(int limit = 0);
    int waited;
    waited = 0;
    if (limit == 0) limit = timeout;
    while (!idle() && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!idle()) begin
      rm.error($sformatf("DMA port not idle after %0d cycles", limit));
      foreach (rd_out[id, i]) rm.note({"  waits: ", rd_out[id][i].describe()});
      foreach (wr_out[id, i]) rm.note({"  waits: ", wr_out[id][i].describe()});
    end
  endtask

  // Blocking read and write. The response given is demanded only where the
  // port answers everything with DECERR; otherwise the model decides.
  task read(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len, logic [1:0] burst,
            logic [1:0] expect_resp);
    cz_tb_dma_xfer x;
    x = read_start(id, addr, len, burst);
    x.expect_resp = rm.cfg.dma_expect_decerr ? int'(expect_resp) : -1;
    wait_xfer(x);
    if (x.done && !x.dropped) rm.hit("dma_read_answered");
  endtask

  task write(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len, logic [1:0] burst,
             logic [1:0] expect_resp);
    cz_tb_dma_xfer x;
    x = write_start(id, addr, len, burst);
    x.expect_resp = rm.cfg.dma_expect_decerr ? int'(expect_resp) : -1;
    wait_xfer(x);
    if (x.done && !x.dropped) rm.hit("dma_write_answered");
  endtask

  // Handshakes

  function void on_ar();
    cz_tb_dma_xfer x;
    x = ar_q.pop_front();
    ar_v = 1'b0;
    x.accepted = 1'b1;
    x.accept_cycle = cycle;
    rd_out[int'(x.ax.id)].push_back(x);
    if (outstanding(rd_out) > max_reads_out) max_reads_out = outstanding(rd_out);
    rm.dma_read_accepted(x);
  endfunction

  function void on_aw();
    cz_tb_dma_xfer x;
    x = aw_q.pop_front();
    aw_v = 1'b0;
    x.accepted = 1'b1;
    x.accept_cycle = cycle;
    wr_out[int'(x.ax.id)].push_back(x);
    if (outstanding(wr_out) > max_writes_out) max_writes_out = outstanding(wr_out);
    rm.dma_write_accepted(x);
  endfunction

  function void on_w();
    w_v = 1'b0;
    w_beat++;
    if (w_beat == w_q[0].beats()) begin
      void'(w_q.pop_front());
      w_beat = 0;
    end
  endfunction

  function void on_r(cz_axi_r_t r);
    cz_tb_dma_xfer x;
    int id;
    id = int'(r.id);
    if (!rd_out.exists(id) || rd_out[id].size() == 0) begin
      rm.error($sformatf("DMA R beat with RID %0d and no read outstanding on it", id));
      return;
    end
    x = rd_out[id][0];
    if (!r_beat.exists(id)) r_beat[id] = 0;
    x.rdata.push_back(r.data);
    x.rresp.push_back(r.resp);
    if (r.last != (r_beat[id] == x.beats() - 1)) begin
      rm.error($sformatf("DMA %s beat %0d has RLAST=%0b", x.describe(), r_beat[id], r.last));
    end
    rm.dma_read_beat(x, r_beat[id]);
    r_beat[id]++;
    if (r.last || r_beat[id] == x.beats()) begin
      r_beat[id] = 0;
      void'(rd_out[id].pop_front());
      x.done = 1'b1;
      x.done_cycle = cycle;
      reads_done++;
      if (x.first_after_reset) rm.hit("dma_first_cycle_after_reset");
      rm.dma_read_done(x);
    end
  endfunction

  function void on_b(cz_axi_b_t b);
    cz_tb_dma_xfer x;
    int id;
    id = int'(b.id);
    if (!wr_out.exists(id) || wr_out[id].size() == 0) begin
      rm.error($sformatf("DMA B with BID %0d and no write outstanding on it", id));
      return;
    end
    x = wr_out[id][0];
    if (w_q.size() > 0 && w_q[0].seq <= x.seq) begin
      rm.error($sformatf("DMA %s answered on B before its last W beat", x.describe()));
    end
    void'(wr_out[id].pop_front());
    x.bresp = b.resp;
    x.done = 1'b1;
    x.done_cycle = cycle;
    writes_done++;
    if (x.first_after_reset) rm.hit("dma_first_cycle_after_reset");
    rm.dma_write_done(x);
  endfunction

  // One clock edge: take the handshakes, then decide the next outputs
  function void step();
    bit ar_hs;
    bit aw_hs;
    bit w_hs;
    bit r_hs;
    bit b_hs;
    if (in_reset) begin
      if (vif.rst_n === 1'b0) begin
        if (vif.aw_ready === 1'b1 || vif.w_ready === 1'b1 || vif.ar_ready === 1'b1) begin
          rm.error("DMA port shows a ready while in reset");
        end else if (idle() == 1'b0) begin
          rm.hit("dma_refused_in_reset");
        end
      end
      release_cycle = 0;
      drive_idle();
      return;
    end
    if (release_cycle == 0) release_cycle = cycle;
    ar_hs = ar_v && vif.ar_ready === 1'b1;
    aw_hs = aw_v && vif.aw_ready === 1'b1;
    w_hs  = w_v && vif.w_ready === 1'b1;
    r_hs  = r_rdy && vif.r_valid === 1'b1;
    b_hs  = b_rdy && vif.b_valid === 1'b1;
    if (ar_hs) on_ar();
    if (aw_hs) on_aw();
    if (w_hs) on_w();
    if (r_hs) on_r(vif.r);
    if (b_hs) on_b(vif.b);
    drive();
  endfunction

  // W beats of a burst may go out as soon as its AW is presented
  function void drive();
    cz_axi_w_t w;
    if (!ar_v && ar_q.size() > 0 && (cycle == release_cycle || !chance(valid_gap))) begin
      ar_v = 1'b1;
      ar_q[0].present_cycle = cycle;
      ar_q[0].first_after_reset = cycle == release_cycle;
    end
    if (!aw_v && aw_q.size() > 0 && (cycle == release_cycle || !chance(valid_gap))) begin
      aw_v = 1'b1;
      aw_q[0].present_cycle = cycle;
      aw_q[0].first_after_reset = cycle == release_cycle;
    end
    if (!w_v && w_q.size() > 0 && (w_q[0].accepted || (aw_q.size() > 0 && aw_q[0] == w_q[0] && aw_v))
        && !chance(valid_gap)) begin
      w_v = 1'b1;
    end
    vif.ar_valid <= ar_v;
    vif.ar <= ar_v ? ar_q[0].ax : '0;
    vif.aw_valid <= aw_v;
    vif.aw <= aw_v ? aw_q[0].ax : '0;
    w = '0;
    if (w_v) begin
      w.data = w_q[0].wdata[w_beat];
      w.strb = w_q[0].wstrb[w_beat];
      w.last = w_beat == w_q[0].beats() - 1;
    end
    vif.w_valid <= w_v;
    vif.w <= w;
    // Draw no random numbers while nothing is outstanding, so that tests
    // without DMA traffic keep their random streams
    r_rdy = outstanding(rd_out) == 0 || !chance(ready_bp);
    b_rdy = outstanding(wr_out) == 0 || !chance(ready_bp);
    vif.r_ready <= r_rdy;
    vif.b_ready <= b_rdy;
  endfunction
endclass

// AXI4 memory slave behind one bridge
class cz_tb_axi_mem;
  int index;
  virtual cz_tb_axi_if #(1'b1) vif;
  cz_tb_memory mem;
  cz_tb_ref rm;
  cz_tb_cfg cfg;
  longint unsigned cycle;
  bit in_reset = 1'b1;

  // Lines whose next read or write is answered with an error
  bit fail_read[cz_line_t];
  bit fail_write[cz_line_t];

  // Lines with a transaction outstanding on any bridge, shared by all four
  static int line_busy[cz_line_t];

  // Read data of these lines is held back until the test releases it
  static bit hold_line[cz_line_t];

  typedef struct {
    cz_line_t line;
    line_data_t data;
    logic [2*BEATS_PER_LINE-1:0] resp;
    longint unsigned ready_at;
    int beat;
  } rd_t;
  rd_t rd[int];
  bit r_v;
  int r_id;

  cz_axi_ax_t aw_q[$];
  cz_axi_w_t w_q[$];
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned ready_at;
    cz_line_t line;
  } wr_t;
  wr_t b_q[$];
  bit aw_id_busy[int];
  bit b_v;
  int b_index;

  bit ar_rdy;
  bit aw_rdy;
  bit w_rdy;

  // Ready held low on one channel while a test asks
  bit hold_ar;
  bit hold_aw;
  bit hold_w;

  int reads;
  int writes;
  int partial_writes;
  int read_errors;
  int write_errors;
  int max_reads_out;
  int max_writes_out;
  int interleaved;

  function new(int index, virtual cz_tb_axi_if #(1'b1) vif, cz_tb_memory mem, cz_tb_ref rm,
               cz_tb_cfg cfg);
    this.index = index;
    this.vif = vif;
    this.mem = mem;
    this.rm = rm;
    this.cfg = cfg;
  endfunction

  function bit chance(int pct);
    return pct > 0 && ($urandom_range(99) < pct);
  endfunction

  function bit idle();
    return rd.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0;
  endfunction

  function void reset_state();
    foreach (rd[id]) line_release(rd[id].line);
    foreach (b_q[i]) line_release(b_q[i].line);
    foreach (aw_q[i]) line_release(cz_line_t'(aw_q[i].addr >> OFFSET_W));
    rd.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    aw_id_busy.delete();
    r_v = 1'b0;
    b_v = 1'b0;
  endfunction

  function void line_take(cz_line_t line, string what);
    if (line_busy.exists(line)) begin
      rm.error($sformatf(
               "bridge %0d %s of line %h while another transaction to it is outstanding",
               index,
               what,
               line
               ));
      line_busy[line]++;
    end else begin
      line_busy[line] = 1;
    end
  endfunction

  function void line_release(cz_line_t line);
    if (!line_busy.exists(line)) return;
    line_busy[line]--;
    if (line_busy[line] <= 0) line_busy.delete(line);
  endfunction

  // Address channel checks common to reads and writes
  function void check_ax(cz_axi_ax_t ax, string what);
    cz_line_t line;
    line = cz_line_t'(ax.addr >> OFFSET_W);
    if (ax.addr[OFFSET_W-1:0] != '0 || ax.len != 8'd3 || ax.size != 3'd4 ||
        ax.burst != AXI_BURST_INCR || ax.lock != 1'b0 || ax.cache != 4'b0010 ||
        ax.prot != 3'b000) begin
      rm.error($sformatf(
               "bridge %0d %s shape: addr %h len %0d size %0d burst %0d lock %0b cache %b prot %b",
               index,
               what,
               ax.addr,
               ax.len,
               ax.size,
               ax.burst,
               ax.lock,
               ax.cache,
               ax.prot
               ));
    end
    if (int'(cz_fold2(line)) != index) begin
      rm.error(
          $sformatf(
          "bridge %0d %s of line %h, which belongs to bridge %0d", index, what, line, cz_fold2(line)
          ));
    end
  endfunction

  function int latency();
    return $urandom_range(cfg.mem_lat_max, cfg.mem_lat_min);
  endfunction

  function void on_ar(cz_axi_ax_t ar);
    rd_t entry;
    cz_line_t line;
    bit aimed;
    line = cz_line_t'(ar.addr >> OFFSET_W);
    check_ax(ar, "read");
    if (rd.exists(int'(ar.id))) begin
      rm.error($sformatf("bridge %0d ARID %0d reused while outstanding", index, ar.id));
      return;
    end
    if (rd.size() >= 32) rm.error($sformatf("bridge %0d more than 32 reads outstanding", index));
    line_take(line, "read");
    entry.line = line;
    entry.data = mem.read(line);
    entry.resp = '0;
    aimed = fail_read.exists(line);
    if (aimed) fail_read.delete(line);
    if (chance(cfg.mem_read_err) || aimed) begin
      logic [1:0] code;
      code = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      if (chance(50)) entry.resp = {BEATS_PER_LINE{code}};
      else entry.resp[2*$urandom_range(BEATS_PER_LINE-1)+:2] = code;
      read_errors++;
      if (rm.read_err_injected.exists(line)) rm.read_err_injected[line]++;
      else rm.read_err_injected[line] = 1;
      rm.hit("axi_read_error_injected");
    end
    entry.ready_at = cycle + longint'(latency());
    entry.beat = 0;
    rd[int'(ar.id)] = entry;
    if (rm.mem_reads.exists(line)) rm.mem_reads[line]++;
    else rm.mem_reads[line] = 1;
    rm.mem_read_cycle[line] = cycle;
    reads++;
    if (rd.size() > max_reads_out) max_reads_out = rd.size();
  endfunction

  function void on_r();
    int id;
    id  = r_id;
    r_v = 1'b0;
    rd[id].beat++;
    if (rd[id].beat == BEATS_PER_LINE) begin
      line_release(rd[id].line);
      rd.delete(id);
    end
  endfunction

  function void on_aw(cz_axi_ax_t aw);
    check_ax(aw, "write");
    if (aw_id_busy.exists(int'(aw.id))) begin
      rm.error($sformatf("bridge %0d AWID %0d reused while outstanding", index, aw.id));
    end
    aw_id_busy[int'(aw.id)] = 1'b1;
    if (aw_id_busy.size() > 16)
      rm.error($sformatf("bridge %0d more than 16 writes outstanding", index));
    if (aw_id_busy.size() > max_writes_out) max_writes_out = aw_id_busy.size();
    line_take(cz_line_t'(aw.addr >> OFFSET_W), "write");
    if (rm.mem_writes.exists(cz_line_t'(aw.addr >> OFFSET_W))) begin
      rm.mem_writes[cz_line_t'(aw.addr>>OFFSET_W)]++;
    end else begin
      rm.mem_writes[cz_line_t'(aw.addr>>OFFSET_W)] = 1;
    end
    aw_q.push_back(aw);
    try_write();
  endfunction

  function void on_w(cz_axi_w_t w);
    w_q.push_back(w);
    try_write();
  endfunction

  // A write is performed once its AW and all four W beats are in
  function void try_write();
    cz_axi_ax_t aw;
    line_data_t data;
    line_strb_t strb;
    cz_line_t line;
    wr_t entry;
    bit aimed;
    if (aw_q.size() == 0 || w_q.size() < BEATS_PER_LINE) return;
    aw   = aw_q.pop_front();
    line = cz_line_t'(aw.addr >> OFFSET_W);
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      cz_axi_w_t w;
      w = w_q.pop_front();
      if (w.last != (b == BEATS_PER_LINE - 1)) begin
        rm.error($sformatf(
                 "bridge %0d write of line %h beat %0d has WLAST=%0b", index, line, b, w.last));
      end
      data[b*AXI_DATA_W+:AXI_DATA_W] = w.data;
      strb[b*AXI_STRB_W+:AXI_STRB_W] = w.strb;
    end
    // Only the I/O port sends partial writes
    if (strb != '1) begin
      partial_writes++;
      rm.hit("mem_partial_write");
      if (rm.cfg.dma_expect_decerr) begin
        rm.error($sformatf("bridge %0d write of line %h with partial strobes %h", index, line, strb));
      end
    end
    entry.id   = aw.id;
    entry.line = line;
    entry.resp = AXI_RESP_OKAY;
    aimed = fail_write.exists(line);
    if (aimed) fail_write.delete(line);
    if (chance(cfg.mem_write_err) || aimed) begin
      entry.resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      write_errors++;
      if (rm.write_err_injected.exists(line)) rm.write_err_injected[line]++;
      else rm.write_err_injected[line] = 1;
      rm.poison(line, "memory write answered with an error and not performed");
      rm.hit("axi_write_error_injected");
    end else begin
      mem.write(line, data, strb);
    end
    entry.ready_at = cycle + longint'(latency());
    b_q.push_back(entry);
    writes++;
  endfunction

  function void on_b();
    wr_t entry;
    entry = b_q[b_index];
    b_q.delete(b_index);
    b_v = 1'b0;
    aw_id_busy.delete(int'(entry.id));
    line_release(entry.line);
  endfunction

  function void step();
    bit ar_hs;
    bit aw_hs;
    bit w_hs;
    bit r_hs;
    bit b_hs;
    if (in_reset) begin
      drive_idle();
      return;
    end
    ar_hs = vif.ar_valid === 1'b1 && ar_rdy;
    aw_hs = vif.aw_valid === 1'b1 && aw_rdy;
    w_hs  = vif.w_valid === 1'b1 && w_rdy;
    r_hs  = r_v && vif.r_ready === 1'b1;
    b_hs  = b_v && vif.b_ready === 1'b1;
    if (ar_hs) on_ar(vif.ar);
    if (aw_hs) on_aw(vif.aw);
    if (w_hs) on_w(vif.w);
    if (r_hs) on_r();
    if (b_hs) on_b();
    drive();
  endfunction

  function void drive_idle();
    ar_rdy = 1'b0;
    aw_rdy = 1'b0;
    w_rdy  = 1'b0;
    vif.ar_ready <= 1'b0;
    vif.aw_ready <= 1'b0;
    vif.w_ready <= 1'b0;
    vif.r_valid <= 1'b0;
    vif.r <= '0;
    vif.b_valid <= 1'b0;
    vif.b <= '0;
  endfunction

  // Read beats of different IDs interleave at random, B in any order
  function void drive();
    cz_axi_r_t r;
    cz_axi_b_t b;
    ar_rdy = !chance(cfg.mem_ready_bp) && !hold_ar;
    aw_rdy = !chance(cfg.mem_ready_bp) && !hold_aw;
    w_rdy  = !chance(cfg.mem_ready_bp) && !hold_w;
    vif.ar_ready <= ar_rdy;
    vif.aw_ready <= aw_rdy;
    vif.w_ready  <= w_rdy;

    if (!r_v && !chance(cfg.mem_valid_gap)) begin
      int ready_ids[$];
      foreach (rd[id]) begin
        if (rd[id].ready_at <= cycle && !hold_line.exists(rd[id].line)) ready_ids.push_back(id);
      end
      if (ready_ids.size() > 0) begin
        int pick;
        pick = ready_ids[$urandom_range(ready_ids.size()-1)];
        // Two reads ready in the middle of a burst happen only a few times
        // in some tests, so the first such chance always interleaves
        if (interleaved == 0 && rd.exists(r_id) && rd[r_id].beat != 0) begin
          foreach (ready_ids[i]) if (ready_ids[i] != r_id) pick = ready_ids[i];
        end
        if (rd.exists(r_id) && rd[r_id].beat != 0 && pick != r_id) begin
          interleaved++;
          rm.hit("axi_read_interleaved");
        end
        r_id = pick;
        r_v  = 1'b1;
      end
    end
    r = '0;
    if (r_v) begin
      r.id   = AXI_ID_W'(r_id);
      r.data = rd[r_id].data[rd[r_id].beat*AXI_DATA_W+:AXI_DATA_W];
      r.resp = rd[r_id].resp[2*rd[r_id].beat+:2];
      r.last = rd[r_id].beat == BEATS_PER_LINE - 1;
    end
    vif.r_valid <= r_v;
    vif.r <= r;

    if (!b_v && !chance(cfg.mem_valid_gap)) begin
      int ready_index[$];
      foreach (b_q[i]) if (b_q[i].ready_at <= cycle) ready_index.push_back(i);
      if (ready_index.size() > 0) begin
        b_index = ready_index[$urandom_range(ready_index.size()-1)];
        if (b_index != 0) rm.hit("axi_write_response_reordered");
        b_v = 1'b1;
      end
    end
    b = '0;
    if (b_v) begin
      b.id   = b_q[b_index].id;
      b.resp = b_q[b_index].resp;
    end
    vif.b_valid <= b_v;
    vif.b <= b;
  endfunction
endclass

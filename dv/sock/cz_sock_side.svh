// One socket: its port models, its reset, its firmware and its link phase
class cz_sock_side;
  int s;
  int unsigned k;
  int unsigned tiles;
  cz_sock_cfg cfg;
  cz_sock_ref rm;
  cz_tb_memory mem;
  cz_sock_l2 l2[];
  cz_tb_axi_mem bridge[NUM_BRIDGES];
  cz_tb_apb apb;
  cz_tb_dma dma;
  virtual cz_tb_ctl_if ctl;
  virtual cz_sock_phy_if phy;

  longint unsigned cycle;
  int reset_left = 10;
  bit in_reset = 1'b1;
  longint unsigned reset_end_cycle;
  int resets;
  bit irq_allowed;
  bit irq_reported;

  // Firmware view: committed SOCKET fields, LINK_CTRL.ENABLE, remap table
  int sockets = 1;
  int sock_bit = SOCK_BIT_RESET;
  bit enabled;
  int remap_tile[64];

  // Link phase by epoch. A remote request must end as the phase of its
  // issue says only if no new epoch began before its answer.
  cz_sock_phase_e phase = PHASE_DOWN;
  longint unsigned epoch_start[$];
  cz_sock_phase_e epoch_phase[$];
  int err_completions;
  int err_dma;
  int junk_putms;

  // The last read of LINK_STATUS that showed UP, with the LinkDowns the end
  // had sent before it. The end sends one as it leaves UP, so while the
  // count stands the end is still in the session of that read.
  bit up_read;
  longint unsigned up_read_cycle;
  longint unsigned downs_at_up_read;

  // Memory masters may only see lines of this socket's home
  int foreign_lines;

  // Lines this socket's L2s had asked for with GetM or Upgrade when its last
  // reset came
  cz_line_t owned_asks_at_reset[$];

  function new(int s, int unsigned k, cz_sock_cfg cfg, cz_sock_ref rm, cz_tb_memory mem,
               virtual cz_tb_ctl_if ctl, virtual cz_tb_axi_if #(1'b1) mem_vif[NUM_BRIDGES],
               virtual cz_tb_axi_if #(1'b0) dma_vif, virtual cz_tb_apb_if apb_vif);
    this.s = s;
    this.k = k;
    this.tiles = k * k;
    this.cfg = cfg;
    this.rm = rm;
    this.mem = mem;
    this.ctl = ctl;
    l2 = new[tiles];
    foreach (l2[t]) begin
      l2[t] = new(s, t, k, rm, cfg);
      l2[t].side = this;
      rm.l2[s*tiles+t] = l2[t];
    end
    foreach (bridge[b]) bridge[b] = new(b, mem_vif[b], mem, rm, cfg);
    apb = new(apb_vif, rm);
    dma = new(dma_vif, rm);
    dma.valid_gap = cfg.dma_gap;
    dma.ready_bp = cfg.dma_bp;
    // The reference model tells DMA bursts apart by sequence number
    dma.next_seq = s * 1000000;
    plan_remap();
    epoch_start.push_back(0);
    epoch_phase.push_back(PHASE_DOWN);
  endfunction

  // Node K-1 is no home with two sockets, so the table leaves it out
  function void plan_remap();
    int homes[$];
    for (int t = 0; t < int'(tiles); t++) if (t != int'(k) - 1) homes.push_back(t);
    foreach (remap_tile[i]) remap_tile[i] = homes[i%homes.size()];
  endfunction

  function void set_phase(cz_sock_phase_e phase);
    this.phase = phase;
    epoch_start.push_back(cycle);
    epoch_phase.push_back(phase);
  endfunction

  function cz_sock_expect_e expectation(longint unsigned issued);
    if (epoch_start[$] > issued) return EXPECT_EITHER;
    case (phase)
      PHASE_UP:   return EXPECT_OK;
      PHASE_DOWN: return EXPECT_ERR;
      default:    return EXPECT_EITHER;
    endcase
  endfunction

  // One clock edge of every model of the socket
  function void step(longint unsigned now);
    cycle = now;
    if (reset_left > 0) begin
      ctl.rst_n <= 1'b0;
      if (!in_reset) enter_reset();
      reset_left--;
    end else if (in_reset) begin
      ctl.rst_n <= 1'b1;
      in_reset = 1'b0;
      reset_end_cycle = cycle + 1;
      foreach (l2[t]) l2[t].in_reset = 1'b0;
      foreach (bridge[b]) bridge[b].in_reset = 1'b0;
      dma.in_reset = 1'b0;
    end
    foreach (l2[t]) begin
      l2[t].cycle = cycle;
      l2[t].step();
    end
    foreach (bridge[b]) begin
      bridge[b].cycle = cycle;
      if (!in_reset && sockets == 2) begin
        if (bridge[b].vif.ar_valid === 1'b1)
          check_home(cz_line_t'(bridge[b].vif.ar.addr >> OFFSET_W), "read");
        if (bridge[b].vif.aw_valid === 1'b1)
          check_home(cz_line_t'(bridge[b].vif.aw.addr >> OFFSET_W), "write");
      end
      bridge[b].step();
    end
    dma.cycle = cycle;
    dma.step();
    if (!in_reset && !irq_allowed && apb.vif.irq === 1'b1 && !irq_reported) begin
      irq_reported = 1'b1;
      rm.error($sformatf("socket %0d raised its interrupt in a test step that expects no error", s
               ));
    end
  endfunction

  function void check_home(cz_line_t line, string what);
    if (rm.home_socket(line) == s) return;
    foreign_lines++;
    if (foreign_lines <= 5) begin
      rm.error($sformatf(
               "socket %0d memory %s of line %h, which socket %0d homes",
               s,
               what,
               line,
               rm.home_socket(
                   line
               )
               ));
    end
  endfunction

  // Reset drops every model's state. The lines this socket homes are what
  // its memory holds, as far as memory took the writes in flight.
  function void enter_reset();
    in_reset = 1'b1;
    resets++;
    owned_asks_at_reset.delete();
    foreach (l2[t]) begin
      foreach (l2[t].pend[line]) begin
        if (l2[t].pend[line].req == L2_GETM || l2[t].pend[line].req == L2_UPGRADE)
          owned_asks_at_reset.push_back(line);
      end
    end
    foreach (l2[t]) begin
      l2[t].in_reset = 1'b1;
      l2[t].reset_state();
      l2[t].junk.delete();
    end
    foreach (bridge[b]) begin
      bridge[b].in_reset = 1'b1;
      bridge[b].reset_state();
    end
    dma.in_reset = 1'b1;
    dma.reset_state();
    sockets  = 1;
    sock_bit = SOCK_BIT_RESET;
    enabled  = 1'b0;
    up_read  = 1'b0;
    set_phase(PHASE_DOWN);
  endfunction

  function void rebase_home_lines();
    cz_line_t lines[$];
    foreach (rm.golden[line]) if (rm.home_socket(line) == s) lines.push_back(line);
    foreach (lines[i]) begin
      if (rm.golden[lines[i]] !== mem.read(lines[i])) rm.hit("sock_reset_lost_writeback");
      rm.set_gold(lines[i], mem.read(lines[i]));
      rm.amo_pend.delete(lines[i]);
      rm.dma_pend.delete(lines[i]);
      rm.lost_pending.delete(lines[i]);
    end
  endfunction

  task reset(int cycles = 10);
    reset_left = cycles;
    do @(posedge ctl.clk); while (in_reset || reset_left > 0);
  endtask

  task wait_reset_done();
    while (in_reset || reset_left > 0) @(posedge ctl.clk);
  endtask

  // Firmware

  function logic [31:0] socket_word(int sockets, int sock_bit);
    return 32'(sockets) | (32'(sock_bit) << 8);
  endfunction

  // SOCKET, the remap table without node K-1, IRQ_ENABLE and COMMIT
  task configure(int sockets, bit write_remap = 1'b1);
    wait_reset_done();
    apb.write(REG_SOCKET, socket_word(sockets, cfg.sock_bit));
    if (write_remap) begin
      for (int i = 0; i < 64; i++) begin
        apb.write(12'(apb.REG_REMAP + 4 * i), 32'(tile_node(k, remap_tile[i])));
      end
    end
    apb.write(apb.REG_IRQ_ENABLE, IRQ_ALL);
    apb.commit(tiles);
    this.sockets = sockets;
    sock_bit = cfg.sock_bit;
    rm.sock_bit = cfg.sock_bit;
  endtask

  task enable_link(bit on);
    apb.write(REG_LINK_CTRL, 32'(on));
    enabled = on;
  endtask

  // Every read of LINK_STATUS goes through here. The LinkDown count is
  // taken before the read, because the end may leave UP during it.
  task read_link(output cz_link_state_e state, output logic [31:0] word);
    longint unsigned downs;
    downs = phy.downs_sent[s];
    apb.read(REG_LINK_STATUS, word);
    state = cz_link_state_e'(word[1:0]);
    note_link_state(state, word, downs);
  endtask

  // Outside UP the credit fields read zero. Once STATE reads UP no L2 of
  // the socket may hold a copy of an error completion, and none may still
  // be filled with one until the end leaves UP.
  function void note_link_state(cz_link_state_e state, logic [31:0] word, longint unsigned downs);
    if (state != LINK_UP) begin
      up_read = 1'b0;
      if (word[31:8] != '0) begin
        rm.error($sformatf(
                 "socket %0d LINK_STATUS %h in cycle %0d: STATE %s with credits %0d/%0d/%0d, expected zero outside UP",
                 s,
                 word,
                 cycle,
                 state.name(),
                 word[15:8],
                 word[23:16],
                 word[31:24]
                 ));
      end else if (state == LINK_TRAINING) begin
        rm.hit("sock_no_credits_in_training");
      end
      return;
    end
    if (!up_read || downs != downs_at_up_read) begin
      up_read = 1'b1;
      up_read_cycle = cycle;
      downs_at_up_read = downs;
    end
    rm.check_no_error_copies(s, $sformatf("LINK_STATUS.STATE read UP in cycle %0d", cycle));
    if (cfg.use_error_copies) foreach (l2[t]) l2[t].use_held_copies();
  endfunction

  function bit up_since_read();
    return up_read && phy.downs_sent[s] == downs_at_up_read;
  endfunction

  // Poll LINK_STATUS until its state is one of the mask's, or time out
  task wait_state(logic [3:0] states, longint unsigned timeout, output bit ok,
                  output logic [31:0] word);
    cz_link_state_e  state;
    longint unsigned start;
    start = cycle;
    do begin
      read_link(state, word);
      ok = states[state];
    end while (!ok && cycle - start < timeout);
  endtask

  // An idle link that is UP holds the full credit figures
  task check_up_figures(int unsigned link_delay);
    cz_link_state_e state;
    logic [31:0] word;
    int unsigned rsp;
    rsp = cz_rsp_credits(link_delay);
    read_link(state, word);
    if (word[1:0] != 2'(LINK_UP) || word[2] || word[15:8] != 8'(REQ_CREDITS) ||
        word[23:16] != 8'(SNP_CREDITS) || word[31:24] != 8'(rsp)) begin
      rm.error($sformatf(
               "socket %0d LINK_STATUS %h, expected UP without mismatch and credits %0d/%0d/%0d",
               s,
               word,
               REQ_CREDITS,
               SNP_CREDITS,
               rsp
               ));
    end else begin
      rm.hit("sock_link_up_credits_full");
    end
  endtask

  task read_link_err(output int downs, output int link_errs, output int err_compl, output int lost);
    logic [31:0] word;
    apb.read(REG_LINK_ERR, word);
    downs = int'(word[7:0]);
    link_errs = int'(word[15:8]);
    err_compl = int'(word[23:16]);
    lost = int'(word[31:24]);
  endtask

  task read_irq_status(output logic [31:0] causes);
    apb.read(apb.REG_IRQ_STATUS, causes);
  endtask

  // Error record of one node: VALID, CODE, MSG, COUNT and the line
  task read_record(int node, output logic [31:0] info, output cz_line_t line);
    logic [31:0] low;
    logic [31:0] high;
    apb.write(apb.REG_RB_NODE, 32'(node));
    apb.read(apb.REG_ERR_INFO, info);
    apb.read(apb.REG_ERR_LINE_LO, low);
    apb.read(apb.REG_ERR_LINE_HI, high);
    line = cz_line_t'({high[9:0], low});
  endtask

  // Causes seen at any node, by reading every record's ERR_CAUSE
  task clear_errors();
    apb.write(apb.REG_ERR_CLEAR, 32'h100);
    apb.write(apb.REG_IRQ_STATUS, IRQ_ALL);
    apb.write(REG_LINK_ERR, 32'h0);
  endtask

  function bit l2_idle();
    foreach (l2[t]) if (!l2[t].idle()) return 1'b0;
    return 1'b1;
  endfunction

  function bit idle();
    if (!l2_idle() || !dma.idle()) return 1'b0;
    foreach (bridge[b]) if (!bridge[b].idle()) return 1'b0;
    return 1'b1;
  endfunction

  function void start_random(int ops, cz_line_t pool[$]);
    foreach (l2[t]) begin
      l2[t].pool = pool;
      l2[t].random_left = ops;
      l2[t].random_on = 1'b1;
    end
  endfunction

  function void stop_random();
    foreach (l2[t]) begin
      l2[t].random_on   = 1'b0;
      l2[t].random_left = 0;
    end
  endfunction

  // Lines held in M by this socket's L2s, of the other socket's home
  function int dirty_remote_lines();
    bit seen[cz_line_t];
    foreach (l2[t]) begin
      foreach (l2[t].st[line]) begin
        if (l2[t].junk.exists(line)) continue;
        if (l2[t].st[line] == L2_STATE_M && rm.home_socket(line) != s) seen[line] = 1'b1;
      end
    end
    return seen.size();
  endfunction

  // Lines of the other home whose newest value no L2 of that home holds
  // and memory lacks, so it lives in this socket or on the link
  function void mark_lost_candidates(cz_sock_side home);
    int marked;
    marked = 0;
    foreach (rm.golden[line]) begin
      bit held;
      if (rm.home_socket(line) != home.s || rm.poisoned.exists(line)) continue;
      if (rm.golden[line] === home.mem.read(line)) continue;
      held = 1'b0;
      foreach (home.l2[t]) begin
        cz_l2_state_e state;
        state = home.l2[t].state_of(line);
        if (state == L2_STATE_E || state == L2_STATE_M) held = 1'b1;
      end
      if (!held) begin
        rm.lost_pending[line] = 1'b1;
        marked++;
      end
    end
    rm.note($sformatf("%0d lines of socket %0d may be lost with the link", marked, home.s));
  endfunction

  // After this socket's reset, the other home may still grant a request
  // that crossed the link before it, while its own end is UP. The owner's
  // data then goes to the restarted socket, which drops it, and the home
  // later serves memory's value and logs the line.
  function void mark_asked_candidates(cz_sock_side home);
    int marked;
    marked = 0;
    foreach (owned_asks_at_reset[i]) begin
      cz_line_t line;
      line = owned_asks_at_reset[i];
      if (rm.home_socket(line) != home.s || rm.poisoned.exists(line)) continue;
      if (rm.lost_pending.exists(line)) continue;
      rm.lost_pending[line] = 1'b1;
      marked++;
    end
    rm.note($sformatf("%0d more lines of socket %0d were asked for across the link", marked, home.s));
  endfunction
endclass

// Models of every port, the cycle loop, configuration and the end checks
class cz_tb_env;
  int unsigned k;
  int unsigned tiles;
  cz_tb_cfg cfg;
  cz_tb_memory mem;
  cz_tb_ref rm;
  cz_tb_l2 l2[];
  cz_tb_axi_mem bridge[NUM_BRIDGES];
  cz_tb_apb apb;
  cz_tb_dma dma;
  virtual cz_tb_ctl_if ctl;

  longint unsigned cycle;
  int reset_left;
  bit in_reset = 1'b1;
  longint unsigned reset_end_cycle;
  bit irq_allowed;
  bit irq_reported;
  bit committed;
  int resets;

  // The L2 interfaces are attached one by one after construction
  function new(int unsigned k, cz_tb_cfg cfg, virtual cz_tb_ctl_if ctl,
               virtual cz_tb_axi_if #(1'b1) mem_vif[NUM_BRIDGES],
               virtual cz_tb_axi_if #(1'b0) dma_vif, virtual cz_tb_apb_if apb_vif);
    this.k = k;
    this.tiles = k * k;
    this.cfg = cfg;
    this.ctl = ctl;
    mem = new(64'h5eed_0000_0000_0000 ^ longint'($urandom));
    rm = new(k, cfg, mem);
    l2 = new[tiles];
    foreach (l2[t]) begin
      l2[t] = new(t, k, null, rm, cfg);
      rm.l2[t] = l2[t];
    end
    foreach (bridge[b]) bridge[b] = new(b, mem_vif[b], mem, rm, cfg);
    apb = new(apb_vif, rm);
    dma = new(dma_vif, rm);
    dma.valid_gap = cfg.dma_gap;
    dma.ready_bp = cfg.dma_bp;
    reset_left = 10;
  endfunction

  // The cycle loop; models take handshakes and drive at each rising edge
  task run();
    apb.drive_idle();
    dma.drive_idle();
    foreach (l2[t]) l2[t].drive_idle();
    foreach (bridge[b]) bridge[b].drive_idle();
    ctl.rst_n <= 1'b0;
    forever begin
      @(posedge ctl.clk);
      cycle++;
      rm.cycle = cycle;
      while (reset_pin_errors.size() > 0) rm.error(reset_pin_errors.pop_front());
      while (reset_pin_covers.size() > 0) rm.hit(reset_pin_covers.pop_front());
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
        if (!in_reset && !l2[t].enabled && (l2[t].vif.fill_valid === 1'b1 ||
                                            l2[t].vif.probe_valid === 1'b1)) begin
          rm.error($sformatf("tile %0d is not live but its L2 port gets a fill or probe", t));
        end
        l2[t].step();
      end
      foreach (bridge[b]) begin
        bridge[b].cycle = cycle;
        bridge[b].step();
      end
      dma.cycle = cycle;
      dma.step();
      if (!in_reset && !irq_allowed && apb.vif.irq === 1'b1 && !irq_reported) begin
        irq_reported = 1'b1;
        rm.error("interrupt raised in a test that injects no error");
      end
      if (cycle > cfg.max_cycles) begin
        rm.report();
        $fatal(1, "cycle watchdog: test still running after %0d cycles", cfg.max_cycles);
      end
    end
  endtask

  function void enter_reset();
    in_reset  = 1'b1;
    committed = 1'b0;
    resets++;
    foreach (l2[t]) begin
      l2[t].in_reset = 1'b1;
      l2[t].reset_state();
    end
    foreach (bridge[b]) begin
      bridge[b].in_reset = 1'b1;
      bridge[b].reset_state();
    end
    dma.in_reset = 1'b1;
    dma.reset_state();
    rm.restart();
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge ctl.clk);
  endtask

  // Reset for some cycles, then wait until the first cycle after it
  task reset(int cycles = 10);
    reset_left = cycles;
    do @(posedge ctl.clk); while (in_reset || reset_left > 0);
  endtask

  task wait_reset_done();
    while (in_reset || reset_left > 0) @(posedge ctl.clk);
  endtask

  // Firmware view of the mesh: live tiles and a remap table onto them
  function logic [63:0] node_mask(bit only_live);
    logic [63:0] mask;
    mask = '0;
    for (int t = 0; t < int'(tiles); t++) begin
      if (!only_live || rm.tile_live[t]) mask[tile_node(k, t)] = 1'b1;
    end
    return mask;
  endfunction

  function void plan_remap();
    int live[$];
    foreach (rm.tile_live[t]) if (rm.tile_live[t]) live.push_back(t);
    foreach (rm.remap_tile[i]) rm.remap_tile[i] = live[i%live.size()];
  endfunction

  // Fault map by node: dead routers and failed east and south links
  logic [63:0] router_dead  = '0;
  logic [63:0] east_failed  = '0;
  logic [63:0] south_failed = '0;

  // Fault map, remap table and commit; interrupts enabled for every cause
  task configure(bit write_remap = 1'b0, bit wave = 1'b0);
    logic [63:0] live;
    logic [63:0] alive;
    wait_reset_done();
    live  = node_mask(1'b1) & ~router_dead;
    alive = node_mask(1'b0) & ~router_dead;
    apb.write(apb.REG_ROUTER_ALIVE_LO, alive[31:0]);
    apb.write(apb.REG_ROUTER_ALIVE_HI, alive[63:32]);
    apb.write(apb.REG_TILE_LIVE_LO, live[31:0]);
    apb.write(apb.REG_TILE_LIVE_HI, live[63:32]);
    apb.write(apb.REG_LINK_FAULT_H_LO, east_failed[31:0]);
    apb.write(apb.REG_LINK_FAULT_H_HI, east_failed[63:32]);
    apb.write(apb.REG_LINK_FAULT_V_LO, south_failed[31:0]);
    apb.write(apb.REG_LINK_FAULT_V_HI, south_failed[63:32]);
    if (write_remap) begin
      for (int i = 0; i < 64; i++) begin
        apb.write(12'(apb.REG_REMAP + 4 * i), 32'(tile_node(k, rm.remap_tile[i])));
      end
    end
    apb.write(apb.REG_IRQ_ENABLE, 32'h3f);
    apb.commit(tiles, wave);
    committed = 1'b1;
    foreach (l2[t]) l2[t].enabled = rm.tile_live[t];
  endtask

  function bit l2_idle();
    foreach (l2[t]) if (!l2[t].idle()) return 1'b0;
    return 1'b1;
  endfunction

  function bit mem_idle();
    foreach (bridge[b]) if (!bridge[b].idle()) return 1'b0;
    return 1'b1;
  endfunction

  // Wait until every L2 and every memory slave is idle for a while
  task wait_idle(int timeout = 100000, string what = "traffic");
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 50 && waited < timeout) begin
      @(posedge ctl.clk);
      waited++;
      if (l2_idle() && mem_idle() && dma.idle()) quiet++;
      else quiet = 0;
    end
    if (quiet < 50) begin
      rm.error($sformatf("%s did not drain within %0d cycles", what, timeout));
      foreach (l2[t]) begin
        foreach (l2[t].pend[line]) begin
          rm.note($sformatf(
                  "  tile %0d waits on %s for line %h since cycle %0d",
                  t,
                  l2[t].pend[line].req.name(),
                  line,
                  l2[t].pend[line].start
                  ));
        end
      end
    end
  endtask

  task wait_op(cz_tb_op op, int timeout = 20000);
    int waited;
    waited = 0;
    while (!op.done && waited < timeout) begin
      @(posedge ctl.clk);
      waited++;
    end
    if (!op.done)
      rm.error($sformatf(
               "operation %s on line %h not done after %0d cycles", op.kind.name(), op.line, timeout
               ));
  endtask

  // Evict every line of every L2, then drain
  task flush();
    foreach (l2[t]) begin
      l2[t].random_on = 1'b0;
      foreach (l2[t].st[line]) void'(l2[t].add_op(OP_EVICT, line));
    end
    wait_idle(100000, "flush");
  endtask

  // Every touched line must still be free: a GetS to each completes
  task leak_check();
    cz_line_t lines[$];
    int live[$];
    int n;
    foreach (rm.touched[line]) lines.push_back(line);
    foreach (rm.tile_live[t]) if (rm.tile_live[t]) live.push_back(t);
    n = 0;
    foreach (lines[i]) begin
      void'(l2[live[i%live.size()]].add_op(OP_LOAD, lines[i]));
      n++;
    end
    wait_idle(100000, "tracker-leak check");
    rm.note($sformatf("tracker-leak check: %0d lines read back", n));
    flush();
  endtask

  // Memory after the flush equals the golden memory
  function void check_memory();
    int checked;
    checked = 0;
    foreach (rm.touched[line]) begin
      if (rm.poisoned.exists(line)) continue;
      if (mem.read(line) !== rm.gold(line)) begin
        rm.error($sformatf(
                 "memory line %h after flush: %h, golden %h", line, mem.read(line), rm.gold(line)));
      end
      checked++;
    end
    rm.note($sformatf("memory check: %0d lines equal the golden memory", checked));
  endfunction

  // End of every test
  task finish();
    int reads;
    int writes;
    flush();
    leak_check();
    check_memory();
    rm.final_checks();
    reads  = 0;
    writes = 0;
    foreach (bridge[b]) begin
      reads += bridge[b].reads;
      writes += bridge[b].writes;
      rm.note($sformatf(
              "bridge %0d: %0d reads (max %0d out, %0d interleaved) %0d writes (max %0d out), errors %0d/%0d",
              b,
              bridge[b].reads,
              bridge[b].max_reads_out,
              bridge[b].interleaved,
              bridge[b].writes,
              bridge[b].max_writes_out,
              bridge[b].read_errors,
              bridge[b].write_errors
              ));
    end
    rm.report();
    rm.note($sformatf("%0d cycles, %0d errors", cycle, rm.errors));
  endtask
endclass

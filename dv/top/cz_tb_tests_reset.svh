// Included in cz_tb_tests_meet: resets asserted at chosen handshakes, and
// what the pins and registers show across them

typedef enum int {
  RESET_HELD_L2_FILL,
  RESET_HELD_L2_PROBE,
  RESET_HELD_MEM_AW,
  RESET_HELD_MEM_W,
  RESET_HELD_MEM_AR,
  RESET_HELD_DMA_B,
  RESET_HELD_DMA_R,
  RESET_BEAT_L2_REQ,
  RESET_BEAT_L2_PRESP,
  RESET_BEAT_MEM_B,
  RESET_BEAT_MEM_R,
  RESET_BEAT_DMA_AW,
  RESET_BEAT_DMA_W,
  RESET_BEAT_DMA_AR,
  RESET_APB_READ,
  RESET_APB_READ_LONG,
  RESET_APB_WRITE,
  RESET_LINK_FLIT
} reset_case_e;

localparam logic [11:0] RESET_REG_SOCKET = 12'h080;
localparam logic [11:0] RESET_REG_LINK_CTRL = 12'h084;
localparam logic [11:0] RESET_REG_LINK_STATUS = 12'h088;
localparam int unsigned RESET_REMAP_INDEX = 5;

int reset_probe_bp;
int reset_dma_bp;

// Backpressure that keeps one channel's valid up
function void reset_pressure(reset_case_e kind, bit on);
  case (kind)
    RESET_HELD_L2_FILL: foreach (env.l2[t]) env.l2[t].fill_hold_until = on ? '1 : 0;
    RESET_HELD_L2_PROBE: cfg.l2_probe_bp = on ? 100 : reset_probe_bp;
    RESET_HELD_MEM_AW: foreach (env.bridge[b]) env.bridge[b].hold_aw = on;
    RESET_HELD_MEM_W: foreach (env.bridge[b]) env.bridge[b].hold_w = on;
    RESET_HELD_MEM_AR: foreach (env.bridge[b]) env.bridge[b].hold_ar = on;
    RESET_HELD_DMA_B, RESET_HELD_DMA_R: env.dma.ready_bp = on ? 100 : reset_dma_bp;
    default: ;
  endcase
endfunction

// Read at a falling edge, so it tells what the next rising edge sees
function bit reset_case_seen(reset_case_e kind);
  case (kind)
    RESET_HELD_L2_FILL:
    foreach (env.l2[t]) begin
      if (env.l2[t].vif.fill_valid === 1'b1 && env.l2[t].vif.fill_ready === 1'b0) return 1'b1;
    end
    RESET_HELD_L2_PROBE:
    foreach (env.l2[t]) begin
      if (env.l2[t].vif.probe_valid === 1'b1 && env.l2[t].vif.probe_ready === 1'b0) return 1'b1;
    end
    RESET_BEAT_L2_REQ:
    foreach (env.l2[t]) begin
      if (env.l2[t].vif.req_valid === 1'b1 && env.l2[t].vif.req_ready === 1'b1) return 1'b1;
    end
    RESET_BEAT_L2_PRESP:
    foreach (env.l2[t]) begin
      if (env.l2[t].vif.presp_valid === 1'b1 && env.l2[t].vif.presp_ready === 1'b1) return 1'b1;
    end
    RESET_HELD_MEM_AW:
    foreach (env.bridge[b]) begin
      if (env.bridge[b].vif.aw_valid === 1'b1 && env.bridge[b].vif.aw_ready === 1'b0) return 1'b1;
    end
    RESET_HELD_MEM_W:
    foreach (env.bridge[b]) begin
      if (env.bridge[b].vif.w_valid === 1'b1 && env.bridge[b].vif.w_ready === 1'b0) return 1'b1;
    end
    RESET_HELD_MEM_AR:
    foreach (env.bridge[b]) begin
      if (env.bridge[b].vif.ar_valid === 1'b1 && env.bridge[b].vif.ar_ready === 1'b0) return 1'b1;
    end
    RESET_BEAT_MEM_B:
    foreach (env.bridge[b]) begin
      if (env.bridge[b].vif.b_valid === 1'b1 && env.bridge[b].vif.b_ready === 1'b1) return 1'b1;
    end
    RESET_BEAT_MEM_R:
    foreach (env.bridge[b]) begin
      if (env.bridge[b].vif.r_valid === 1'b1 && env.bridge[b].vif.r_ready === 1'b1) return 1'b1;
    end
    RESET_HELD_DMA_B: return env.dma.vif.b_valid === 1'b1 && env.dma.vif.b_ready === 1'b0;
    RESET_HELD_DMA_R: return env.dma.vif.r_valid === 1'b1 && env.dma.vif.r_ready === 1'b0;
    RESET_BEAT_DMA_AW: return env.dma.vif.aw_valid === 1'b1 && env.dma.vif.aw_ready === 1'b1;
    RESET_BEAT_DMA_W: return env.dma.vif.w_valid === 1'b1 && env.dma.vif.w_ready === 1'b1;
    RESET_BEAT_DMA_AR: return env.dma.vif.ar_valid === 1'b1 && env.dma.vif.ar_ready === 1'b1;
    default: ;
  endcase
  return 1'b0;
endfunction

function cz_line_t local_line();
  cz_line_t line;
  do line = new_line(); while (line[LINE_W-1]);
  return line;
endfunction

// Two sockets with a remap table that leaves node K-1 out, so the end
// trains alone and sends a LinkInit every 16 cycles. Only lines with
// A[47] clear are local then.
task link_enable();
  foreach (rm.remap_tile[i]) if (rm.remap_tile[i] == int'(env.k) - 1) rm.remap_tile[i] = 0;
  env.apb.write(RESET_REG_SOCKET, 32'h0000_2f02);
  env.configure(1'b1);
  env.apb.write(RESET_REG_LINK_CTRL, 32'h1);
endtask

// Reset asserted so that the next LinkInit would leave in the first reset
// cycle (pass 0), where it may still be seen, or in the second (pass 1),
// where the port must be quiet
task link_into_reset(int pass, int length);
  longint unsigned flits[$];
  longint unsigned due;
  for (int waited = 0; waited < 3000 && flits.size() < 2; waited++) begin
    @(negedge env.ctl.clk);
    if (env.ctl.sock_tx_valid === 1'b1) flits.push_back(env.cycle);
  end
  if (flits.size() < 2) begin
    rm.error($sformatf("the training link sent %0d LinkInits in 3000 cycles", flits.size()));
    env.reset_left = length;
    return;
  end
  if (flits[1] - flits[0] != 16) begin
    rm.error($sformatf("LinkInits %0d cycles apart while training, expected 16", flits[1] - flits[0]));
  end
  due = flits[1] + (flits[1] - flits[0]);
  while (env.cycle + 1 + longint'(pass) < due) @(negedge env.ctl.clk);
  env.reset_left = length;
  rm.hit("reset_on_link_flit_due");
endtask

// An APB access with reset asserted in the cycle in which PREADY is due.
// The same access without reset goes first and checks the wait states.
task apb_into_reset(logic [11:0] addr, bit write, int waits, int length);
  logic [31:0] data;
  logic [31:0] value;
  value = 32'(tile_node(env.k, 1));
  if (write) env.apb.write(addr, value, 1'b0, waits);
  else env.apb.read(addr, data, 1'b0, waits);
  @(posedge env.ctl.clk);
  env.apb.vif.psel <= 1'b1;
  env.apb.vif.penable <= 1'b0;
  env.apb.vif.pwrite <= write;
  env.apb.vif.paddr <= addr;
  env.apb.vif.pwdata <= value;
  @(posedge env.ctl.clk);
  env.apb.vif.penable <= 1'b1;
  repeat (waits - 1) @(posedge env.ctl.clk);
  @(negedge env.ctl.clk);
  env.reset_left = length;
  @(posedge env.ctl.clk);
  env.apb.drive_idle();
  rm.hit("reset_on_apb_pready_due");
endtask

// Registers after the reset, before the first commit
task reset_registers_check();
  env.apb.read_check(env.apb.REG_STATUS, 32'h4, '1, 1);
  env.apb.read_check(env.apb.REG_IRQ_ENABLE, 32'h0, '1, 1);
  env.apb.read_check(env.apb.REG_RB_NODE, 32'h0, '1, 1);
  env.apb.read_check(12'(env.apb.REG_REMAP + 4 * RESET_REMAP_INDEX),
                     32'(tile_node(env.k, RESET_REMAP_INDEX % env.tiles)), '1, 1);
  env.apb.read_check(RESET_REG_SOCKET, 32'h0000_2f01, '1, 1);
  env.apb.read_check(RESET_REG_LINK_CTRL, 32'h0, '1, 1);
  env.apb.read_check(RESET_REG_LINK_STATUS, 32'h0, '1, 4);
  rm.hit("reset_registers_restored");
endtask

task reset_round(reset_case_e kind, int length, int pass);
  cz_line_t pool[$];
  cz_tb_op first[$];
  cz_tb_dma_xfer first_dma[$];
  bit link;
  bit found;
  int req_gap;
  link = kind == RESET_LINK_FLIT;

  // Traffic of every kind, and registers that the reset must restore
  if (link) link_enable();
  for (int i = 0; i < cfg.lines; i++) pool.push_back(link ? local_line() : new_line());
  start_random(cfg.ops, pool);
  dma_stop = 1'b0;
  fork
    dma_random(pool, 1000, 8);
  join_none
  env.wait_cycles(100 + $urandom_range(300));
  env.apb.write(env.apb.REG_RB_NODE, 32'(tile_node(env.k, 1)));
  env.apb.write(12'(env.apb.REG_REMAP + 4 * RESET_REMAP_INDEX), 32'(tile_node(env.k, 2)));

  // Each branch leaves reset asserted at the next rising edge
  reset_pressure(kind, 1'b1);
  case (kind)
    RESET_APB_READ: apb_into_reset(env.apb.REG_ID, 1'b0, 1, length);
    RESET_APB_READ_LONG: apb_into_reset(env.apb.REG_ERR_INFO, 1'b0, 4, length);
    RESET_APB_WRITE: apb_into_reset(env.apb.REG_RB_NODE, 1'b1, 1, length);
    RESET_LINK_FLIT: link_into_reset(pass, length);
    default: begin
      found = 1'b0;
      for (int waited = 0; waited < 4000 && !found; waited++) begin
        @(negedge env.ctl.clk);
        found = reset_case_seen(kind);
      end
      if (!found) rm.note($sformatf("%s not seen in 4000 cycles, reset anyway", kind.name()));
      env.reset_left = length;
    end
  endcase
  dma_stop = 1'b1;

  // First reset cycle
  @(negedge env.ctl.clk);
  if (!env.in_reset) rm.error($sformatf("%s: reset not asserted", kind.name()));
  else rm.note($sformatf("reset asserted at the edge of cycle %0d", env.cycle));
  if (link && env.ctl.sock_tx_valid === 1'b1) rm.hit("link_flit_in_first_reset_cycle");
  reset_pressure(kind, 1'b0);
  if (link) foreach (rm.remap_tile[i]) rm.remap_tile[i] = i % env.tiles;
  rm.hit(length == 1 ? "reset_one_cycle_in_traffic" : "reset_several_cycles_in_traffic");

  // A request from every tile and an AR and AW in the first cycle after
  // reset. Bursts that waited at the port through the reset go first.
  req_gap = cfg.l2_req_gap;
  cfg.l2_req_gap = 0;
  foreach (env.l2[t]) begin
    if (rm.tile_live[t]) first.push_back(start(t, $urandom_range(1) ? OP_STORE : OP_LOAD, new_line()));
  end
  void'(submit_ax(env.dma.make_ax(5'd3, line_addr(new_line()), 3, AXI_BURST_INCR), 1'b0, 1'b1));
  void'(submit_ax(env.dma.make_ax(5'd4, line_addr(new_line()), 3, AXI_BURST_INCR), 1'b1, 1'b1));
  if (env.dma.ar_q.size() > 0) first_dma.push_back(env.dma.ar_q[0]);
  if (env.dma.aw_q.size() > 0) first_dma.push_back(env.dma.aw_q[0]);
  env.wait_reset_done();
  cfg.l2_req_gap = req_gap;
  foreach (first[i]) begin
    if (first[i].req_cycle + 1 != env.reset_end_cycle) begin
      rm.error($sformatf("request for line %h went out in cycle %0d, reset ended in %0d",
                         first[i].line, first[i].req_cycle, env.reset_end_cycle));
    end
  end

  // Nothing completes before the commit, then everything does
  reset_registers_check();
  env.wait_cycles(100);
  foreach (first[i]) begin
    if (first[i].done) rm.error($sformatf("request for line %h completed before the commit", first[i].line));
  end
  if (!cfg.dma_expect_decerr) begin
    foreach (first_dma[i]) begin
      if (first_dma[i].done) rm.error($sformatf("DMA %s answered before the commit", first_dma[i].describe()));
    end
  end
  env.configure();
  foreach (first[i]) begin
    env.wait_op(first[i]);
    if (first[i].done) rm.hit("reset_first_cycle_request_done");
  end

  // AWREADY and ARREADY are high in the first cycle after reset, in the
  // build with the I/O port
  foreach (first_dma[i]) begin
    env.dma.wait_xfer(first_dma[i]);
    if (!first_dma[i].first_after_reset) begin
      rm.error($sformatf("DMA %s was not offered in the first cycle after reset", first_dma[i].describe()));
    end else if (!cfg.dma_expect_decerr) begin
      if (first_dma[i].accept_cycle != first_dma[i].present_cycle + 1) begin
        rm.error($sformatf("DMA %s offered in the first cycle after reset was accepted %0d cycles later",
                           first_dma[i].describe(), first_dma[i].accept_cycle - first_dma[i].present_cycle));
      end else begin
        rm.hit("dma_first_cycle_accepted");
      end
    end
  end

  // Traffic again, to completion
  pool.delete();
  for (int i = 0; i < cfg.lines; i++) pool.push_back(new_line());
  start_random(cfg.ops / 2, pool);
  dma_stop = 1'b0;
  dma_random(pool, 10, 8);
  env.wait_idle(cfg.max_cycles, "traffic after reset");
endtask

task t_reset_pins();
  reset_case_e kinds[$];
  int shortest;
  shortest = 1;
  void'($value$plusargs("reset_min=%d", shortest));
  if (shortest < 1) shortest = 1;
  reset_probe_bp = cfg.l2_probe_bp;
  reset_dma_bp = env.dma.ready_bp;
  for (int i = 0; i <= int'(RESET_LINK_FLIT); i++) kinds.push_back(reset_case_e'(i));
`ifdef CZ_NO_SOCK
  void'(kinds.pop_back());
`endif
  env.configure();
  for (int pass = 0; pass < 2; pass++) begin
    foreach (kinds[i]) begin
      int length;
      length = (pass + i) % 2 == 0 ? shortest : (shortest > 2 ? shortest : 2) + $urandom_range(6);
      rm.note($sformatf("pass %0d: reset for %0d cycles at %s", pass, length, kinds[i].name()));
      reset_round(kinds[i], length, pass);
    end
  end
  if (reset_pin_samples == 0) rm.error("the reset checker at the pins took no sample");
  rm.note($sformatf("reset checker: %0d samples", reset_pin_samples));
  env.finish();
endtask

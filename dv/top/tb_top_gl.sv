// Netlist test of the 2 by 2 mesh: tb_top around the synthesized netlist
module tb_top_gl;
  localparam int unsigned K = 2;
  localparam int unsigned TILES = K * K;
  localparam int unsigned BRIDGES = 4;
  localparam int unsigned BUS_W = TILES > BRIDGES ? TILES : BRIDGES;
  localparam int unsigned PORT_CONTROLS = 4 * TILES + 5 * BRIDGES + 8;

  tb_top #(
      .K       (K),
      .DIR_SETS(64)
  ) u_tb ();

  // Every flip-flop and RAM word starts at X. From the first cycle after
  // reset on, no control output may be X or Z: a reset that synthesis lost
  // or a register that lacks one shows up here before it corrupts traffic.
  longint unsigned checked_cycles;
  int unsigned x_signals;
  int unsigned probes;
  int unsigned x_at_start;
  bit at_start;
  bit seen_x[string];

  function automatic void known(string name, logic value);
    if (!$isunknown(value)) return;
    if (at_start) begin
      x_at_start++;
      return;
    end
    if (seen_x.exists(name)) return;
    seen_x[name] = 1'b1;
    x_signals++;
    $error("X CHECK: %s is %b at cycle %0d after reset", name, value, checked_cycles);
  endfunction

  function automatic void known_bus(string name, logic [BUS_W-1:0] value, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      known($sformatf("%s[%0d]", name, i), value[count-1-i]);
    end
  endfunction

  function automatic void check_controls();
    // L2 ports
    known_bus("o_l2_req_ready", u_tb.u_dut.l2_req_ready, TILES);
    known_bus("o_l2_fill_valid", u_tb.u_dut.l2_fill_valid, TILES);
    known_bus("o_l2_probe_valid", u_tb.u_dut.l2_probe_valid, TILES);
    known_bus("o_l2_presp_ready", u_tb.u_dut.l2_presp_ready, TILES);

    // Memory masters
    known_bus("o_mem_aw_valid", u_tb.u_dut.mem_aw_valid, BRIDGES);
    known_bus("o_mem_w_valid", u_tb.u_dut.mem_w_valid, BRIDGES);
    known_bus("o_mem_b_ready", u_tb.u_dut.mem_b_ready, BRIDGES);
    known_bus("o_mem_ar_valid", u_tb.u_dut.mem_ar_valid, BRIDGES);
    known_bus("o_mem_r_ready", u_tb.u_dut.mem_r_ready, BRIDGES);

    // DMA slave
    known("o_dma_aw_ready", u_tb.u_dut.o_dma_aw_ready);
    known("o_dma_w_ready", u_tb.u_dut.o_dma_w_ready);
    known("o_dma_b_valid", u_tb.u_dut.o_dma_b_valid);
    known("o_dma_ar_ready", u_tb.u_dut.o_dma_ar_ready);
    known("o_dma_r_valid", u_tb.u_dut.o_dma_r_valid);

    // APB and interrupt
    known("o_apb_pready", u_tb.u_dut.o_apb_pready);
    known("o_apb_pslverr", u_tb.u_dut.o_apb_pslverr);
    known("o_irq", u_tb.u_dut.o_irq);

    // Link valids and credits inside the netlist, at the outputs of their
    // flip-flops. The run script writes this list from the netlist's
    // register names before it compiles.
    `define CZ_GL_PROBE(name, net) known(name, u_tb.u_dut.u_netlist.net);
    `include "cz_gl_probes.svh"
    `undef CZ_GL_PROBE
  endfunction

  // Count what is X before the first clock edge, to show that the run
  // really starts from X
  initial begin
    probes = 0;
    `define CZ_GL_PROBE(name, net) probes++;
    `include "cz_gl_probes.svh"
    `undef CZ_GL_PROBE
    #1;
    at_start = 1'b1;
    check_controls();
    at_start = 1'b0;
  end

  always @(posedge u_tb.clk) begin
    if (u_tb.rst_n === 1'b1) begin
      checked_cycles++;
      check_controls();
    end
  end

  final begin
    if (checked_cycles == 0) $error("X CHECK: reset never ended, nothing was checked");
    else if (x_at_start == 0)
      $error("X CHECK: no control signal was X before reset, so the run did not start from X");
    else if (probes == 0) $error("X CHECK: no link valid or credit was found in the netlist");
    else if (x_signals == 0)
      $display(
          "X CHECK PASSED: %0d ports and %0d link flip-flops (%0d of these X before reset) known on %0d cycles after reset",
          PORT_CONTROLS,
          probes,
          x_at_start,
          checked_cycles
      );
    else $display("X CHECK FAILED: %0d signals went X after reset", x_signals);
  end
endmodule

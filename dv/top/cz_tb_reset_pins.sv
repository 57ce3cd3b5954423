// Reset rules at the pins of cz_fabric, checked in every top-level test
module cz_tb_reset_pins #(
    parameter int unsigned TILES = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       l2_req_valid  [      TILES],
    input logic       l2_req_ready  [      TILES],
    input logic       l2_fill_valid [      TILES],
    input logic       l2_fill_ready [      TILES],
    input logic       l2_probe_valid[      TILES],
    input logic       l2_probe_ready[      TILES],
    input logic       l2_presp_valid[      TILES],
    input logic       l2_presp_ready[      TILES],
    input logic       mem_aw_valid  [cz_pkg::NUM_BRIDGES],
    input logic       mem_aw_ready  [cz_pkg::NUM_BRIDGES],
    input logic       mem_w_valid   [cz_pkg::NUM_BRIDGES],
    input logic       mem_w_ready   [cz_pkg::NUM_BRIDGES],
    input logic       mem_b_valid   [cz_pkg::NUM_BRIDGES],
    input logic       mem_b_ready   [cz_pkg::NUM_BRIDGES],
    input logic       mem_ar_valid  [cz_pkg::NUM_BRIDGES],
    input logic       mem_ar_ready  [cz_pkg::NUM_BRIDGES],
    input logic       mem_r_valid   [cz_pkg::NUM_BRIDGES],
    input logic       mem_r_ready   [cz_pkg::NUM_BRIDGES],
    input logic       dma_aw_valid,
    input logic       dma_aw_ready,
    input logic       dma_w_valid,
    input logic       dma_w_ready,
    input logic       dma_b_valid,
    input logic       dma_b_ready,
    input logic       dma_ar_valid,
    input logic       dma_ar_ready,
    input logic       dma_r_valid,
    input logic       dma_r_ready,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       apb_pready,
    input logic       irq,
    input logic       sock_tx_valid,
    input logic [2:0] sock_rx_credit
);
  import cz_pkg::*;

  // Handshakes seen at an edge, one bit per cover point below
  localparam int unsigned EVENTS = 15;

  int unsigned reported;

  function automatic string event_name(int unsigned index);
    case (index)
      0: return "reset_on_held_l2_fill";
      1: return "reset_on_held_l2_probe";
      2: return "reset_on_held_mem_aw";
      3: return "reset_on_held_mem_w";
      4: return "reset_on_held_mem_ar";
      5: return "reset_on_held_dma_b";
      6: return "reset_on_held_dma_r";
      7: return "reset_on_l2_req_beat";
      8: return "reset_on_l2_presp_beat";
      9: return "reset_on_mem_b_beat";
      10: return "reset_on_mem_r_beat";
      11: return "reset_on_dma_aw_beat";
      12: return "reset_on_dma_w_beat";
      13: return "reset_on_dma_ar_beat";
      default: return "reset_in_apb_access";
    endcase
  endfunction

  // A held valid is one the fabric must keep up past the edge, and a beat
  // is one that moves at the edge, after which ready tends to stay high
  function automatic logic [EVENTS-1:0] events_now();
    logic [EVENTS-1:0] seen;
    seen = '0;
    for (int t = 0; t < int'(TILES); t++) begin
      seen[0] |= l2_fill_valid[t] === 1'b1 && l2_fill_ready[t] === 1'b0;
      seen[1] |= l2_probe_valid[t] === 1'b1 && l2_probe_ready[t] === 1'b0;
      seen[7] |= l2_req_valid[t] === 1'b1 && l2_req_ready[t] === 1'b1;
      seen[8] |= l2_presp_valid[t] === 1'b1 && l2_presp_ready[t] === 1'b1;
    end
    for (int b = 0; b < NUM_BRIDGES; b++) begin
      seen[2] |= mem_aw_valid[b] === 1'b1 && mem_aw_ready[b] === 1'b0;
      seen[3] |= mem_w_valid[b] === 1'b1 && mem_w_ready[b] === 1'b0;
      seen[4] |= mem_ar_valid[b] === 1'b1 && mem_ar_ready[b] === 1'b0;
      seen[9] |= mem_b_valid[b] === 1'b1 && mem_b_ready[b] === 1'b1;
      seen[10] |= mem_r_valid[b] === 1'b1 && mem_r_ready[b] === 1'b1;
    end
    seen[5]  = dma_b_valid === 1'b1 && dma_b_ready === 1'b0;
    seen[6]  = dma_r_valid === 1'b1 && dma_r_ready === 1'b0;
    seen[11] = dma_aw_valid === 1'b1 && dma_aw_ready === 1'b1;
    seen[12] = dma_w_valid === 1'b1 && dma_w_ready === 1'b1;
    seen[13] = dma_ar_valid === 1'b1 && dma_ar_ready === 1'b1;
    seen[14] = apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b0;
    return seen;
  endfunction

  // Ready and valid outputs that are not low
  function automatic string loud_handshakes();
    string names;
    names = "";
    for (int t = 0; t < int'(TILES); t++) begin
      if (l2_req_ready[t] !== 1'b0) names = {names, $sformatf(" o_l2_req_ready[%0d]", t)};
      if (l2_fill_valid[t] !== 1'b0) names = {names, $sformatf(" o_l2_fill_valid[%0d]", t)};
      if (l2_probe_valid[t] !== 1'b0) names = {names, $sformatf(" o_l2_probe_valid[%0d]", t)};
      if (l2_presp_ready[t] !== 1'b0) names = {names, $sformatf(" o_l2_presp_ready[%0d]", t)};
    end
    for (int b = 0; b < NUM_BRIDGES; b++) begin
      if (mem_aw_valid[b] !== 1'b0) names = {names, $sformatf(" o_mem_aw_valid[%0d]", b)};
      if (mem_w_valid[b] !== 1'b0) names = {names, $sformatf(" o_mem_w_valid[%0d]", b)};
      if (mem_b_ready[b] !== 1'b0) names = {names, $sformatf(" o_mem_b_ready[%0d]", b)};
      if (mem_ar_valid[b] !== 1'b0) names = {names, $sformatf(" o_mem_ar_valid[%0d]", b)};
      if (mem_r_ready[b] !== 1'b0) names = {names, $sformatf(" o_mem_r_ready[%0d]", b)};
    end
    if (dma_aw_ready !== 1'b0) names = {names, " o_dma_aw_ready"};
    if (dma_w_ready !== 1'b0) names = {names, " o_dma_w_ready"};
    if (dma_b_valid !== 1'b0) names = {names, " o_dma_b_valid"};
    if (dma_ar_ready !== 1'b0) names = {names, " o_dma_ar_ready"};
    if (dma_r_valid !== 1'b0) names = {names, " o_dma_r_valid"};
    if (apb_pready !== 1'b0) names = {names, " o_apb_pready"};
    return names;
  endfunction

  // Registered outputs with a reset value, which they hold from the first
  // rising edge in reset through the first cycle after it
  function automatic string loud_registered();
    string names;
    names = "";
    if (sock_tx_valid !== 1'b0) names = {names, " o_sock_tx_valid"};
    if (sock_rx_credit !== 3'b0) names = {names, $sformatf(" o_sock_rx_credit=%b", sock_rx_credit)};
    if (irq !== 1'b0) names = {names, " o_irq"};
    return names;
  endfunction

  function automatic void check(string names, string when);
    cz_tb_pkg::reset_pin_samples++;
    if (names == "") return;
    if (reported < 20) begin
      cz_tb_pkg::reset_pin_errors.push_back($sformatf("reset pins %s at %0t:%s", when, $time, names));
    end
    reported++;
  endfunction

  // Each edge is sampled twice: before it, where the models take their
  // handshakes, and 1 time unit after it, once the fabric has settled on
  // the new reset level. The second sample is the one that sees the first
  // cycle of a reset at its start.
  logic last_edge_in_reset = 1'b0;
  always @(posedge clk) begin
    logic rst_before;
    logic [EVENTS-1:0] seen;
    rst_before = rst_n;
    seen = events_now();
    if (rst_before === 1'b0) check(loud_handshakes(), "before an edge in reset");
    if (last_edge_in_reset) check(loud_registered(), "before the edge after a reset edge");
    last_edge_in_reset = rst_before === 1'b0;

    #1;
    if (rst_n === 1'b0) begin
      check(loud_handshakes(), "after an edge in reset");
      if (rst_before === 1'b1) begin
        for (int unsigned i = 0; i < EVENTS; i++) begin
          if (seen[i]) cz_tb_pkg::reset_pin_covers.push_back(event_name(i));
        end
      end
    end
    if (last_edge_in_reset) check(loud_registered(), "after a reset edge");
  end
endmodule

// Separable VC allocator, input arbitration first. Each input port picks one
// waiting head and one free VC at that head's chosen port, then each output
// VC picks one of the input ports asking for it. Every arbiter rotates, and
// an input pointer moves only when its pick wins. As in the switch allocator,
// the head and input port named by the router's phase counters go first when
// that head waits. Ports travel one-hot inside, which keeps the request
// decode short.
module cz_rtr_valloc #(
    parameter int unsigned NUM_VC = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [$clog2(cz_pkg::NUM_PORTS)-1:0] i_port_phase,
    input logic [$clog2(NUM_VC)-1:0] i_vc_phase,
    input logic [cz_pkg::NUM_PORTS-1:0][NUM_VC-1:0] i_req,
    input cz_pkg::cz_port_e i_port[cz_pkg::NUM_PORTS][NUM_VC],
    input logic [cz_pkg::NUM_PORTS-1:0] i_port_mask[cz_pkg::NUM_PORTS][NUM_VC],
    input cz_rtr_pkg::cz_sub_mask_t i_subs[cz_pkg::NUM_PORTS][NUM_VC],
    output logic [cz_pkg::NUM_PORTS-1:0] o_grant,
    output logic [$clog2(NUM_VC)-1:0] o_vc[cz_pkg::NUM_PORTS],
    output cz_pkg::cz_port_e o_port[cz_pkg::NUM_PORTS],
    output logic o_sub[cz_pkg::NUM_PORTS],
    output logic [cz_pkg::NUM_PORTS-1:0][NUM_VC-1:0] o_claim
);

  import cz_pkg::*;
  import cz_rtr_pkg::*;

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  logic          [NUM_PORTS-1:0]                            in_valid;
  logic          [NUM_PORTS-1:0]                            turn;
  logic                                                     turn_valid;
  logic          [ VC_IDX_W-1:0]                            in_vc      [NUM_PORTS];
  logic                                                     in_sub     [NUM_PORTS];
  logic          [ VC_IDX_W-1:0]                            want_vc    [NUM_PORTS];
  cz_port_mask_t                                            want_port  [NUM_PORTS];
  logic          [NUM_PORTS-1:0][NUM_VC-1:0][NUM_PORTS-1:0] out_req;
  logic          [NUM_PORTS-1:0][NUM_VC-1:0][NUM_PORTS-1:0] out_grant;

  // Input stage
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    logic                             sub_valid;
    logic                             sub_idx;
    logic         [VCS_PER_CLASS-1:0] unused_sub_grant;
    logic         [       NUM_VC-1:0] vc_grant;
    cz_sub_mask_t                     subs;
    logic         [       NUM_VC-1:0] rr_vc_grant;
    logic         [     VC_IDX_W-1:0] rr_vc;

    cz_rr_arb #(
        .N(NUM_VC)
    ) u_vc_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (i_req[p]),
        .i_advance  (o_grant[p] && !turn[p]),
        .o_grant    (rr_vc_grant),
        .o_grant_idx(rr_vc),
        .o_valid    (in_valid[p])
    );

    // Turn of this port's phase VC
    assign turn[p]  = i_port_phase == PORT_IDX_W'(p) && i_req[p][i_vc_phase];
    assign vc_grant = turn[p] ? NUM_VC'(1) << i_vc_phase : rr_vc_grant;
    assign in_vc[p] = turn[p] ? i_vc_phase : rr_vc;

    // Fields of the winner, selected by the one-hot grant
    always_comb begin
      subs = '0;
      want_port[p] = '0;
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        if (vc_grant[v]) begin
          subs |= i_subs[p][v];
          want_port[p] |= i_port_mask[p][v];
        end
      end
    end

    cz_rr_arb #(
        .N(VCS_PER_CLASS)
    ) u_sub_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (subs),
        .i_advance  (o_grant[p]),
        .o_grant    (unused_sub_grant),
        .o_grant_idx(sub_idx),
        .o_valid    (sub_valid)
    );

    assign in_sub[p] = sub_idx;

    // Output VC in the head's own class
    if (NUM_VC > VCS_PER_CLASS) begin : g_classes
      assign want_vc[p] = {in_vc[p][VC_IDX_W-1:1], in_sub[p]};
    end else begin : g_one_class
      assign want_vc[p] = in_sub[p];
    end

    assign o_vc[p]   = in_vc[p];
    assign o_port[p] = i_port[p][in_vc[p]];
    assign o_sub[p]  = in_sub[p];

    a_sub_found :
    assert property (@(posedge i_clk) i_rst_n && in_valid[p] |-> sub_valid);
  end

  // Output stage, one arbiter per output VC
  assign turn_valid = turn[i_port_phase];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_port
    for (genvar u = 0; u < NUM_VC; u++) begin : g_out_vc
      logic                  valid;
      logic [PORT_IDX_W-1:0] unused_idx;
      logic [ NUM_PORTS-1:0] rr_grant;
      logic                  turn_here;

      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
        assign out_req[o][u][p] = in_valid[p] && want_port[p][o] && want_vc[p] == VC_IDX_W'(u);
      end

      // A turn won here leaves the pointer where it was
      assign turn_here = turn_valid && out_req[o][u][i_port_phase];

      cz_rr_arb #(
          .N(NUM_PORTS)
      ) u_arb (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_req      (out_req[o][u]),
          .i_advance  (!turn_here),
          .o_grant    (rr_grant),
          .o_grant_idx(unused_idx),
          .o_valid    (valid)
      );

      assign out_grant[o][u] = turn_here ? NUM_PORTS'(1) << i_port_phase : rr_grant;

      assign o_claim[o][u]   = valid;
    end
  end

  always_comb begin
    o_grant = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned u = 0; u < NUM_VC; u++) begin
        o_grant |= out_grant[o][u];
      end
    end
  end

  // Assertions
  a_turn_granted :
  assert property (@(posedge i_clk) i_rst_n && turn_valid |-> o_grant[i_port_phase]);
  a_lone_request_granted :
  assert property (@(posedge i_clk) i_rst_n && $onehot(i_req) |-> o_grant != '0);
  a_grant_requested :
  assert property (@(posedge i_clk) i_rst_n |-> (o_grant & ~in_valid) == '0);

endmodule

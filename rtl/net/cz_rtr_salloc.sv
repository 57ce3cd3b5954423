// Separable switch allocator, input arbitration first. Each input port picks
// one VC whose front flit can move, and each output port then picks one of
// the input ports asking for it, both in round robin. The VC and input port
// named by the router's phase counters go first in both stages when that VC
// asks, so a VC that keeps asking wins within one turn of the counters. A
// single-flit packet names its output VC here, among the free ones that the
// VC selection found. Grants also come out one-hot, because they steer the
// crossbar at the end of the cycle.
module cz_rtr_salloc #(
    parameter int unsigned NUM_VC = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [$clog2(cz_pkg::NUM_PORTS)-1:0] i_port_phase,
    input logic [$clog2(NUM_VC)-1:0] i_vc_phase,
    input logic [cz_pkg::NUM_PORTS-1:0][NUM_VC-1:0] i_req,
    input logic [cz_pkg::NUM_PORTS-1:0][NUM_VC-1:0] i_single,
    input logic [cz_pkg::NUM_PORTS-1:0] i_port_mask[cz_pkg::NUM_PORTS][NUM_VC],
    input cz_rtr_pkg::cz_sub_mask_t i_subs[cz_pkg::NUM_PORTS][NUM_VC],
    input logic i_sub[cz_pkg::NUM_PORTS][NUM_VC],
    output logic [$clog2(NUM_VC)-1:0] o_in_vc[cz_pkg::NUM_PORTS],
    output logic [NUM_VC-1:0] o_in_vc_mask[cz_pkg::NUM_PORTS],
    output logic [cz_pkg::NUM_PORTS-1:0] o_in_grant,
    output logic [cz_pkg::NUM_PORTS-1:0] o_out_valid,
    output logic [cz_pkg::NUM_PORTS-1:0] o_out_grant[cz_pkg::NUM_PORTS],
    output logic [$clog2(NUM_VC)-1:0] o_out_vc[cz_pkg::NUM_PORTS]
);

  import cz_pkg::*;
  import cz_rtr_pkg::*;

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  logic          [NUM_PORTS-1:0] in_valid;
  logic          [NUM_PORTS-1:0] turn;
  logic                          turn_valid;
  logic          [ VC_IDX_W-1:0] want_vc    [NUM_PORTS];
  cz_port_mask_t                 want_port  [NUM_PORTS];

  // Input stage
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    logic                             single;
    logic                             held_sub;
    logic                             sub;
    logic                             sub_valid;
    logic                             sub_idx;
    cz_sub_mask_t                     subs;
    logic         [VCS_PER_CLASS-1:0] unused_sub_grant;
    logic         [       NUM_VC-1:0] rr_vc_mask;
    logic         [     VC_IDX_W-1:0] rr_vc;

    // The pointer moves only when its own pick wins
    cz_rr_arb #(
        .N(NUM_VC)
    ) u_vc_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (i_req[p]),
        .i_advance  (o_in_grant[p] && !turn[p]),
        .o_grant    (rr_vc_mask),
        .o_grant_idx(rr_vc),
        .o_valid    (in_valid[p])
    );

    // Turn of this port's phase VC
    assign turn[p] = i_port_phase == PORT_IDX_W'(p) && i_req[p][i_vc_phase];
    assign o_in_vc_mask[p] = turn[p] ? NUM_VC'(1) << i_vc_phase : rr_vc_mask;
    assign o_in_vc[p] = turn[p] ? i_vc_phase : rr_vc;

    // Fields of the winner, selected by the one-hot grant
    always_comb begin
      single = 1'b0;
      held_sub = 1'b0;
      subs = '0;
      want_port[p] = '0;
      for (int unsigned v = 0; v < NUM_VC; v++) begin
        if (o_in_vc_mask[p][v]) begin
          single |= i_single[p][v];
          held_sub |= i_sub[p][v];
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
        .i_advance  (o_in_grant[p] && single),
        .o_grant    (unused_sub_grant),
        .o_grant_idx(sub_idx),
        .o_valid    (sub_valid)
    );

    assign sub = single ? sub_idx : held_sub;

    // Output VC in the packet's own class
    if (NUM_VC > VCS_PER_CLASS) begin : g_classes
      assign want_vc[p] = {o_in_vc[p][VC_IDX_W-1:1], sub};
    end else begin : g_one_class
      assign want_vc[p] = sub;
    end

    a_single_sub_found :
    assert property (@(posedge i_clk) i_rst_n && in_valid[p] && single |-> sub_valid);
    a_one_port :
    assert property (@(posedge i_clk) i_rst_n && in_valid[p] |-> $onehot(want_port[p]));
  end

  // Output stage
  assign turn_valid = turn[i_port_phase];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic [PORT_IDX_W-1:0] unused_src;
    logic [ NUM_PORTS-1:0] out_req;
    logic [ NUM_PORTS-1:0] rr_grant;
    logic                  turn_here;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
      assign out_req[p] = in_valid[p] && want_port[p][o];
    end

    // A turn won here leaves the pointer where it was
    assign turn_here = turn_valid && want_port[i_port_phase][o];

    cz_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (out_req),
        .i_advance  (!turn_here),
        .o_grant    (rr_grant),
        .o_grant_idx(unused_src),
        .o_valid    (o_out_valid[o])
    );

    assign o_out_grant[o] = turn_here ? NUM_PORTS'(1) << i_port_phase : rr_grant;

    always_comb begin
      o_out_vc[o] = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (o_out_grant[o][p]) o_out_vc[o] |= want_vc[p];
      end
    end
  end

  always_comb begin
    o_in_grant = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      o_in_grant |= o_out_grant[o];
    end
  end

  // Assertions
  a_turn_granted :
  assert property (@(posedge i_clk) i_rst_n && turn_valid |-> o_in_grant[i_port_phase]);
  a_lone_request_granted :
  assert property (@(posedge i_clk) i_rst_n && $onehot(i_req) |-> o_in_grant != '0);
  a_grant_requested :
  assert property (@(posedge i_clk) i_rst_n |-> (o_in_grant & ~in_valid) == '0);

endmodule

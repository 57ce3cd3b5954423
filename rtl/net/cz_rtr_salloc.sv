// Separable switch allocator, input arbitration first. Each input port picks
// one VC whose front flit can move, and each output port then picks one of
// the input ports asking for it. Both stages give first place to the VC and
// the input port that the router's phase counters name this cycle, so that a
// VC that keeps asking wins within one turn of the counters wherever its
// requests go. A single-flit packet names its output VC here, among the free
// ones that the VC selection found. Grants also come out one-hot, because
// they steer the crossbar at the end of the cycle.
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
  logic          [ VC_IDX_W-1:0] want_vc  [NUM_PORTS];
  cz_port_mask_t                 want_port[NUM_PORTS];

  // Input stage
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    logic                             single;
    logic                             held_sub;
    logic                             sub;
    logic                             sub_valid;
    logic                             sub_idx;
    cz_sub_mask_t                     subs;
    logic         [VCS_PER_CLASS-1:0] unused_sub_grant;

    // First requesting VC from the VC phase on
    always_comb begin
      o_in_vc_mask[p] = '0;
      o_in_vc[p] = '0;
      in_valid[p] = 1'b0;
      for (int unsigned offset = 0; offset < NUM_VC; offset++) begin
        logic [VC_IDX_W-1:0] v;
        v = i_vc_phase + VC_IDX_W'(offset);
        if (!in_valid[p] && i_req[p][v]) begin
          in_valid[p] = 1'b1;
          o_in_vc_mask[p][v] = 1'b1;
          o_in_vc[p] = v;
        end
      end
    end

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
    a_in_onehot :
    assert property (@(posedge i_clk) i_rst_n |-> $onehot0(o_in_vc_mask[p]));
  end

  // Output stage
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic [NUM_PORTS-1:0] out_req;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
      assign out_req[p] = in_valid[p] && want_port[p][o];
    end

    // First requesting input from the port phase on
    always_comb begin
      o_out_grant[o] = '0;
      o_out_valid[o] = 1'b0;
      for (int unsigned offset = 0; offset < NUM_PORTS; offset++) begin
        logic [PORT_IDX_W:0] index;
        index = {1'b0, i_port_phase} + (PORT_IDX_W + 1)'(offset);
        if (index >= (PORT_IDX_W + 1)'(NUM_PORTS)) begin
          index = index - (PORT_IDX_W + 1)'(NUM_PORTS);
        end
        if (!o_out_valid[o] && out_req[index[PORT_IDX_W-1:0]]) begin
          o_out_valid[o] = 1'b1;
          o_out_grant[o][index[PORT_IDX_W-1:0]] = 1'b1;
        end
      end
    end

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
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_checks
    a_out_onehot :
    assert property (@(posedge i_clk) i_rst_n |-> $onehot0(o_out_grant[o]));
  end

  a_lone_request_granted :
  assert property (@(posedge i_clk) i_rst_n && $onehot(i_req) |-> o_in_grant != '0);
  a_grant_requested :
  assert property (@(posedge i_clk) i_rst_n |-> (o_in_grant & ~in_valid) == '0);

endmodule

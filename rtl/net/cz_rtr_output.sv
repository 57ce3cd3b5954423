// Output port of the router: the output link register and, per output VC,
// a credit counter and a held bit. A credit that arrives can be spent by the
// switch allocator in the same cycle. A VC has a spare credit when it could
// take a flit and still have one left.
module cz_rtr_output #(
    parameter int unsigned NUM_VC = 2
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_good,
    input  cz_pkg::cz_credit_t                      i_credit,
    output logic               [        NUM_VC-1:0] o_credit_ok,
    output logic               [        NUM_VC-1:0] o_free,
    output logic               [        NUM_VC-1:0] o_spare,
    output logic               [        NUM_VC-1:0] o_held,
    input  logic               [        NUM_VC-1:0] i_claim,
    input  logic                                    i_send,
    input  logic               [$clog2(NUM_VC)-1:0] i_send_vc,
    input  logic                                    i_release,
    input  cz_pkg::cz_flit_t                        i_flit,
    output cz_pkg::cz_link_t                        o_link
);

  import cz_pkg::*;

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC);
  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);

  typedef logic [CREDIT_W-1:0] credit_count_t;

  logic                         credit_valid;
  logic          [  NUM_VC-1:0] credit_in;
  logic          [  NUM_VC-1:0] spend;
  credit_count_t                credits_r      [NUM_VC];
  logic          [  NUM_VC-1:0] held_r;

  logic                         link_valid_r;
  logic          [VC_IDX_W-1:0] link_vc_r;
  logic                         link_head_r;
  logic                         link_tail_r;
  cz_payload_t                  link_payload_r;

  // Receiver isolation
  assign credit_valid = i_credit.valid && i_good;

  // Output VC state
  for (genvar u = 0; u < NUM_VC; u++) begin : g_vc
    credit_count_t kept;
    credit_count_t spent;

    assign credit_in[u] = credit_valid && i_credit.vc[VC_IDX_W-1:0] == VC_IDX_W'(u);
    assign spend[u] = i_send && i_send_vc == VC_IDX_W'(u);
    assign o_credit_ok[u] = credits_r[u] != '0 || credit_in[u];
    assign o_free[u] = o_credit_ok[u] && !held_r[u];
    assign o_spare[u] = credits_r[u] > credit_count_t'(1) || credits_r[u] != '0 && credit_in[u];
    assign o_held[u] = held_r[u];

    // Both counts are ready before the switch allocator decides, which
    // comes late in the cycle
    assign kept = credits_r[u] + credit_count_t'(credit_in[u]);
    assign spent = kept - credit_count_t'(1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credits_r[u] <= credit_count_t'(VC_DEPTH);
        held_r[u] <= 1'b0;
      end else begin
        credits_r[u] <= spend[u] ? spent : kept;
        if (i_claim[u]) begin
          held_r[u] <= 1'b1;
        end else if (spend[u] && i_release) begin
          held_r[u] <= 1'b0;
        end
      end
    end

    a_credit_no_overflow :
    assert property (@(posedge i_clk)
        i_rst_n && credit_in[u] |-> credits_r[u] < credit_count_t'(VC_DEPTH) || spend[u]);
    a_credit_no_underflow :
    assert property (@(posedge i_clk) i_rst_n && spend[u] |-> o_credit_ok[u]);
    a_claim_free :
    assert property (@(posedge i_clk) i_rst_n && i_claim[u] |-> !held_r[u]);
    a_release_held :
    assert property (@(posedge i_clk) i_rst_n && spend[u] && i_release |-> held_r[u]);
  end

  // Output link register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= 1'b0;
      link_vc_r <= '0;
      link_head_r <= 1'b0;
      link_tail_r <= 1'b0;
    end else begin
      link_valid_r <= i_send;
      if (i_send) begin
        link_vc_r   <= i_send_vc;
        link_head_r <= i_flit.head;
        link_tail_r <= i_flit.tail;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_send) begin
      link_payload_r <= i_flit.payload;
    end
  end

  always_comb begin
    o_link = '0;
    o_link.valid = link_valid_r;
    o_link.vc = VC_W'(link_vc_r);
    o_link.flit.head = link_head_r;
    o_link.flit.tail = link_tail_r;
    o_link.flit.payload = link_payload_r;
  end

  a_credit_vc_range :
  assert property (@(posedge i_clk) i_rst_n && credit_valid |-> 32'(i_credit.vc) < NUM_VC);

endmodule

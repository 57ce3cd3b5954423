// Input port of the router. Each VC is a 3-slot flit buffer with its
// allocation state. A head is routed as it is written from the link, and the
// result replaces the header's route field in the buffer. The port returns a
// registered credit for every flit that wins the switch.
module cz_rtr_input #(
    parameter int unsigned NUM_VC = 2
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  cz_pkg::cz_node_t                                        i_node,
    input  logic                                                    i_good,
    input  cz_pkg::cz_link_t                                        i_link,
    output cz_pkg::cz_credit_t                                      o_credit,
    input  logic                       [cz_pkg::MAX_NODES-1:0][1:0] i_usable,
    input  logic                       [                  3:0]      i_nbr_pf,
    output cz_rtr_pkg::cz_ivc_status_t                              o_status    [NUM_VC],
    input  logic                                                    i_va_grant,
    input  logic                       [   $clog2(NUM_VC)-1:0]      i_va_vc,
    input  cz_pkg::cz_port_e                                        i_va_port,
    input  logic                                                    i_va_sub,
    input  logic                       [   $clog2(NUM_VC)-1:0]      i_sa_vc,
    input  logic                       [           NUM_VC-1:0]      i_sa_vc_mask,
    input  logic                                                    i_sa_grant,
    output logic                                                    o_sa_release,
    output cz_pkg::cz_flit_t                                        o_sa_flit
);

  import cz_pkg::*;
  import cz_rtr_pkg::*;

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC);
  localparam int unsigned SLOT_W = $clog2(VC_DEPTH);

  typedef logic [SLOT_W-1:0] slot_t;

  logic                      in_valid;
  logic       [VC_IDX_W-1:0] in_vc;
  cz_route_t                 in_route;
  logic                      in_tie;
  logic                      unroutable;
  cz_flit_t                  in_flit;
  logic                      tie_flip_r;

  cz_flit_t                  slots_r    [NUM_VC] [VC_DEPTH];
  slot_t                     rd_ptr_r   [NUM_VC];
  slot_t                     count_r    [NUM_VC];
  logic                      active_r   [NUM_VC];
  cz_port_e                  out_port_r [NUM_VC];
  logic                      out_sub_r  [NUM_VC];
  cz_flit_t                  front      [NUM_VC];
  logic                      write      [NUM_VC];
  logic                      read       [NUM_VC];
  slot_t                     wr_ptr     [NUM_VC];

  cz_credit_t                credit_r;

  // Receiver isolation
  assign in_valid = i_link.valid && i_good;
  assign in_vc = i_link.vc[VC_IDX_W-1:0];

  // Route computation
  cz_route u_route (
      .i_node      (i_node),
      .i_dst       (cz_hdr_dst(i_link.flit.payload)),
      .i_usable    (i_usable),
      .i_nbr_pf    (i_nbr_pf),
      .i_tie_flip  (tie_flip_r),
      .o_route     (in_route),
      .o_tie       (in_tie),
      .o_unroutable(unroutable)
  );

  always_comb begin
    in_flit = i_link.flit;
    if (i_link.flit.head) begin
      in_flit.payload = cz_hdr_set_route(i_link.flit.payload, in_route);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tie_flip_r <= 1'b0;
    end else if (in_valid && i_link.flit.head && in_tie) begin
      tie_flip_r <= !tie_flip_r;
    end
  end

  // VC buffers
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    assign write[v] = in_valid && in_vc == VC_IDX_W'(v);
    assign read[v]  = i_sa_grant && i_sa_vc == VC_IDX_W'(v);

    always_comb begin
      front[v] = '0;
      for (int unsigned slot = 0; slot < VC_DEPTH; slot++) begin
        if (rd_ptr_r[v] == slot_t'(slot)) begin
          front[v] |= slots_r[v][slot];
        end
      end
    end

    always_comb begin
      logic [SLOT_W:0] sum;
      sum = {1'b0, rd_ptr_r[v]} + {1'b0, count_r[v]};
      if (sum >= (SLOT_W + 1)'(VC_DEPTH)) begin
        sum = sum - (SLOT_W + 1)'(VC_DEPTH);
      end
      wr_ptr[v] = sum[SLOT_W-1:0];
    end

    for (genvar slot = 0; slot < VC_DEPTH; slot++) begin : g_slot
      always_ff @(posedge i_clk) begin
        if (write[v] && wr_ptr[v] == slot_t'(slot)) begin
          slots_r[v][slot] <= in_flit;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r[v] <= '0;
        count_r[v]  <= '0;
      end else begin
        if (read[v]) begin
          rd_ptr_r[v] <= (rd_ptr_r[v] == slot_t'(VC_DEPTH - 1)) ? '0 : rd_ptr_r[v] + 1'b1;
        end
        count_r[v] <= count_r[v] + slot_t'(write[v]) - slot_t'(read[v]);
      end
    end

    // Allocation state
    // A packet holds its output VC from the VC grant until its tail wins the
    // switch. Single-flit packets never hold one.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[v]   <= 1'b0;
        out_port_r[v] <= PORT_LOCAL;
        out_sub_r[v]  <= 1'b0;
      end else if (i_va_grant && i_va_vc == VC_IDX_W'(v)) begin
        active_r[v]   <= 1'b1;
        out_port_r[v] <= i_va_port;
        out_sub_r[v]  <= i_va_sub;
      end else if (read[v] && front[v].tail) begin
        active_r[v] <= 1'b0;
      end
    end

    assign o_status[v] = '{
            has_flit: count_r[v] != '0,
            head: front[v].head,
            tail: front[v].tail,
            ybit: cz_hdr_ybit(front[v].payload),
            route: cz_hdr_route(front[v].payload),
            active: active_r[v],
            out_port: out_port_r[v],
            out_sub: out_sub_r[v]
        };
  end

  // Switch input
  // The route field goes out clear, as the sender wrote it.
  always_comb begin
    o_sa_flit = '0;
    o_sa_release = 1'b0;
    for (int unsigned v = 0; v < NUM_VC; v++) begin
      if (i_sa_vc_mask[v]) begin
        o_sa_flit |= front[v];
        o_sa_release |= active_r[v] && front[v].tail;
      end
    end
    if (o_sa_flit.head) begin
      o_sa_flit.payload = cz_hdr_set_route(o_sa_flit.payload, '0);
    end
  end

  // Credit return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r.valid <= i_sa_grant;
      credit_r.vc <= VC_W'(i_sa_vc);
    end
  end

  assign o_credit = credit_r;

  // Assertions
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc_checks
    a_no_write_when_full :
    assert property (@(posedge i_clk) i_rst_n && write[v] |-> count_r[v] < slot_t'(VC_DEPTH));
    a_no_read_when_empty :
    assert property (@(posedge i_clk) i_rst_n && read[v] |-> count_r[v] != '0);
    a_body_follows_head :
    assert property (@(posedge i_clk)
        i_rst_n && count_r[v] != '0 && !front[v].head |-> active_r[v]);
    a_grant_to_idle_head :
    assert property (@(posedge i_clk)
        i_rst_n && i_va_grant && i_va_vc == VC_IDX_W'(v) |->
        !active_r[v] && count_r[v] != '0 && front[v].head && !front[v].tail);
  end

  a_vc_in_range :
  assert property (@(posedge i_clk) i_rst_n && in_valid |-> 32'(i_link.vc) < NUM_VC);
  a_route_known :
  assert property (@(posedge i_clk) i_rst_n && in_valid && i_link.flit.head |-> !unroutable);

endmodule

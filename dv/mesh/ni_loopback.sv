// Local port of a router, modelled for the NI testbench. Flits injected by
// the NI are buffered per VC against the credits the NI holds, and sent back
// on the ejection link as wormhole packets on a VC of the same class, with
// random interleaving and stalls.
module ni_loopback
  import cz_pkg::*;
  import mesh_tb_pkg::*;
#(
    parameter int NUM_VC = 2
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  cz_node_t   i_node,
    input  cz_link_t   i_link,
    output cz_credit_t o_credit,
    output cz_link_t   o_eject_link,
    input  cz_credit_t i_eject_credit
);

  cz_flit_t   queue         [NUM_VC] [$];
  bit         in_packet     [NUM_VC];
  int         bound         [NUM_VC];
  bit         out_busy      [NUM_VC];
  int         credits       [NUM_VC];
  int         move_pct = 70;
  cz_credit_t credit_r = '0;
  cz_link_t   eject_r = '0;

  assign o_credit = credit_r;
  assign o_eject_link = eject_r;

  initial begin
    void'($value$plusargs("move_pct=%d", move_pct));
  end

  function automatic int class_of(int vc);
    return NUM_VC == REQ_VCS ? 0 : vc / 2;
  endfunction

  always @(posedge i_clk) begin
    automatic cz_credit_t credit;
    automatic cz_link_t   eject;
    automatic int         order  [$];
    credit = '0;
    eject  = '0;

    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VC; v++) begin
        queue[v].delete();
        in_packet[v] = 1'b0;
        bound[v] = -1;
        out_busy[v] = 1'b0;
        credits[v] = VC_DEPTH;
      end
    end else begin
      // Credits from the NI may be spent at once
      if (i_eject_credit.valid) begin
        credits[i_eject_credit.vc]++;
        if (credits[i_eject_credit.vc] > VC_DEPTH) begin
          fail($sformatf("loopback: credit overflow on ejection VC %0d", i_eject_credit.vc));
        end
      end

      // Injected flit
      if (i_link.valid) begin
        automatic cz_hdr_t hdr;
        automatic int      vc;
        vc  = int'(i_link.vc);
        hdr = cz_hdr_t'(i_link.flit.payload);
        if (vc >= NUM_VC) begin
          fail($sformatf("loopback: flit on VC %0d", vc));
        end else begin
          if (queue[vc].size() == VC_DEPTH) begin
            fail($sformatf("loopback: flit into full VC %0d", vc));
          end
          if (i_link.flit.head == in_packet[vc]) begin
            fail($sformatf("loopback: packets interleaved on VC %0d", vc));
          end
          in_packet[vc] = !i_link.flit.tail;
          if (i_link.flit.head) begin
            if (hdr.src != i_node || hdr.ybit != cz_ybit(
                    i_node.x, hdr.dst.x
                ) || hdr.route != '0) begin
              fail($sformatf("loopback: header %h from node %0d", hdr, i_node));
            end
            if (NUM_VC == REQ_VCS && cz_msg_class(
                    hdr.msg
                ) != CLASS_Q || NUM_VC == RSP_VCS && cz_msg_class(
                    hdr.msg
                ) != (vc < 2 ? CLASS_F : CLASS_R)) begin
              fail($sformatf("loopback: %s on VC %0d", hdr.msg.name(), vc));
            end
          end
          queue[vc].push_back(i_link.flit);
        end
      end

      // One flit out per cycle, from a random VC that can move
      for (int v = 0; v < NUM_VC; v++) begin
        order.push_back(v);
      end
      order.shuffle();
      if ($urandom_range(99, 0) < move_pct) begin
        foreach (order[i]) begin
          automatic int v = order[i];
          if (queue[v].size() != 0 && !eject.valid) begin
            if (bound[v] < 0 && queue[v][0].head) begin
              automatic int choice[$];
              for (int o = 0; o < NUM_VC; o++) begin
                if (class_of(o) == class_of(v) && !out_busy[o] && credits[o] > 0) begin
                  choice.push_back(o);
                end
              end
              if (choice.size() != 0) begin
                choice.shuffle();
                bound[v] = choice[0];
                out_busy[bound[v]] = 1'b1;
              end
            end
            if (bound[v] >= 0 && credits[bound[v]] > 0) begin
              eject.valid = 1'b1;
              eject.vc = VC_W'(bound[v]);
              eject.flit = queue[v].pop_front();
              credits[bound[v]]--;
              credit.valid = 1'b1;
              credit.vc = VC_W'(v);
              if (eject.flit.tail) begin
                out_busy[bound[v]] = 1'b0;
                bound[v] = -1;
              end
            end
          end
        end
      end
    end
    credit_r <= credit;
    eject_r  <= eject;
  end

endmodule

// Packet source for a home input: due packets leave in random order, and
// valid drops between flits at random.
module tb_home_src
  import cz_pkg::*;
  import tb_home_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  longint   i_now,
    input  int       i_gap_pct,
    input  logic     i_in_order,
    output logic     o_valid,
    input  logic     i_ready,
    output cz_flit_t o_flit,
    output logic     o_idle,
    output logic     o_head_offer
);

  msg_c     pool[$];
  cz_flit_t flits[$];
  logic     gap;

  // Packets wait in the pool until due, then leave in random order
  function automatic void post(input msg_c m);
    pool.push_back(m);
  endfunction

  function automatic int unsigned pending();
    return pool.size() + (flits.size() != 0);
  endfunction

  function automatic void clear();
    pool.delete();
    flits.delete();
  endfunction

  function automatic void load(input longint now);
    int unsigned picks[$];
    int unsigned pick;
    msg_c m;
    int unsigned beats;
    foreach (pool[i]) if (pool[i].due <= now) picks.push_back(i);
    if (picks.size() == 0) return;
    pick = i_in_order ? picks[0] : picks[$urandom % picks.size()];
    m = pool[pick];
    pool.delete(pick);
    beats = cz_msg_data_flits(m.hdr.msg, m.hdr.partial);
    flits.push_back('{head: 1'b1, tail: beats == 0, payload: cz_payload_t'(m.hdr)});
    if (beats == 5) begin
      flits.push_back('{head: 1'b0, tail: 1'b0, payload: cz_payload_t'(m.mask)});
      beats = 4;
    end
    for (int b = 0; b < int'(beats); b++) begin
      flits.push_back('{head: 1'b0, tail: b == int'(beats) - 1,
                        payload: m.data[b*PAYLOAD_W+:PAYLOAD_W]});
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      flits.delete();
    end else begin
      if (o_valid && i_ready) begin
        void'(flits.pop_front());
      end
      if (flits.size() == 0) begin
        load(i_now + 1);
      end
      // A flit once offered stays until taken
      gap = (o_valid && !i_ready) ? 1'b0 : ($urandom % 100) < i_gap_pct;
      if (flits.size() != 0 && !gap) begin
        o_valid <= 1'b1;
        o_flit  <= flits[0];
      end else begin
        o_valid <= 1'b0;
      end
    end
  end

  assign o_idle = pool.size() == 0 && flits.size() == 0 && !o_valid;
  assign o_head_offer = o_valid && o_flit.head;

endmodule

// Network side of the agent testbench: stream drivers and receivers for the
// NI streams, and the home model behind them. Included in tb_agent.

typedef struct {
  cz_hdr_t hdr;
  line_bits_t data;
  longint unsigned due;
} pkt_t;

// Packets to the agent, delivered in any order once due
pkt_t f_q[$];
pkt_t r_q[$];
bit f_v;
pkt_t f_cur;
bit r_open;
pkt_t r_cur;
int unsigned r_flit;

// Packets from the agent
bit q_open;
cz_hdr_t q_hdr;
line_bits_t q_data;
int unsigned q_flit;
bit rr_open;
cz_hdr_t rr_hdr;
line_bits_t rr_data;
int unsigned rr_flit;

longint unsigned net_last_progress;
longint unsigned net_probes_answered;

function automatic int unsigned pick_due(ref pkt_t queue[$]);
  int pick;
  pick = -1;
  for (int i = 0; i < queue.size(); i++) begin
    if (queue[i].due <= cycle && !pkt_held(queue[i].hdr) && (pick < 0 || chance(30))) begin
      pick = i;
    end
  end
  return pick < 0 ? queue.size() : pick;
endfunction

task automatic send_f(input cz_hdr_t hdr, input int unsigned delay);
  pkt_t pkt;
  pkt.hdr = hdr;
  pkt.data = '0;
  pkt.due = cycle + delay;
  f_q.push_back(pkt);
endtask

task automatic send_r(input cz_hdr_t hdr, input line_bits_t data, input int unsigned delay);
  pkt_t pkt;
  pkt.hdr = hdr;
  pkt.data = data;
  pkt.due = cycle + delay;
  r_q.push_back(pkt);
endtask

task automatic net_streams_reset();
  f_q.delete();
  r_q.delete();
  f_v = 1'b0;
  r_open = 1'b0;
  r_flit = 0;
  q_open = 1'b0;
  q_flit = 0;
  rr_open = 1'b0;
  rr_flit = 0;
  rxf_valid <= 1'b0;
  rxf_flit <= '0;
  rxr_valid <= 1'b0;
  rxr_flit <= '0;
  txq_ready <= 1'b0;
  txr_ready <= 1'b0;
endtask

// Headers the agent sends leave the NI's fields zero
function automatic void check_out_header(input cz_hdr_t hdr);
  if (hdr.src != '0 || hdr.ybit != 1'b0 || hdr.route != '0) begin
    fail($sformatf("agent header %0d for line %h sets src, ybit or route", hdr.msg, hdr.line));
  end
endfunction

task automatic net_rx_step();
  int unsigned flits;
  // Class Q from the agent
  if (txq_valid && txq_ready) begin
    if (txq_flit.head != !q_open) begin
      fail("class Q flit with a wrong head bit");
    end
    if (txq_flit.head) begin
      q_hdr = cz_hdr_t'(txq_flit.payload);
      q_flit = 0;
      q_open = 1'b1;
      check_out_header(q_hdr);
    end else begin
      q_data[q_flit*PAYLOAD_W+:PAYLOAD_W] = txq_flit.payload;
      q_flit++;
    end
    flits = cz_msg_data_flits(q_hdr.msg, q_hdr.partial);
    if (txq_flit.tail != (q_flit == flits)) begin
      fail($sformatf("class Q message %0d with a wrong tail bit", q_hdr.msg));
    end
    if (txq_flit.tail) begin
      q_open = 1'b0;
      net_last_progress = cycle;
      net_on_q(q_hdr, q_data);
    end
  end
  txq_ready <= chance(txq_ready_pct);

  // Class R from the agent
  if (txr_valid && txr_ready) begin
    if (txr_flit.head != !rr_open) begin
      fail("class R flit with a wrong head bit");
    end
    if (txr_flit.head) begin
      rr_hdr = cz_hdr_t'(txr_flit.payload);
      rr_flit = 0;
      rr_open = 1'b1;
      check_out_header(rr_hdr);
    end else begin
      rr_data[rr_flit*PAYLOAD_W+:PAYLOAD_W] = txr_flit.payload;
      rr_flit++;
    end
    flits = cz_msg_data_flits(rr_hdr.msg, rr_hdr.partial);
    if (txr_flit.tail != (rr_flit == flits)) begin
      fail($sformatf("class R message %0d with a wrong tail bit", rr_hdr.msg));
    end
    if (txr_flit.tail) begin
      rr_open = 1'b0;
      net_last_progress = cycle;
      net_on_r(rr_hdr, rr_data);
    end
  end
  txr_ready <= chance(txr_ready_pct);
endtask

task automatic net_tx_step();
  int unsigned pick;
  int unsigned flits;
  // Class F, one flit each, held until taken
  if (f_v && rxf_ready) begin
    f_v = 1'b0;
    net_last_progress = cycle;
    note_f_taken(f_cur.hdr);
  end
  if (!f_v) begin
    pick = pick_due(f_q);
    if (pick < f_q.size()) begin
      f_cur = f_q[pick];
      f_q.delete(pick);
      f_v = 1'b1;
    end
  end
  rxf_valid <= f_v;
  rxf_flit <= f_v ? '{head: 1'b1, tail: 1'b1, payload: f_cur.hdr} : '0;

  // Class R, contiguous packets with gaps between flits
  if (rxr_valid && !rxr_ready) begin
    fail("agent holds class R");
  end
  if (!r_open) begin
    pick = pick_due(r_q);
    if (pick < r_q.size()) begin
      r_cur = r_q[pick];
      r_q.delete(pick);
      r_open = 1'b1;
      r_flit = 0;
    end
  end
  if (r_open && !chance(gap_pct)) begin
    flits = cz_msg_data_flits(r_cur.hdr.msg, r_cur.hdr.partial);
    rxr_valid <= 1'b1;
    rxr_flit.head <= r_flit == 0;
    rxr_flit.tail <= r_flit == flits;
    rxr_flit.payload <= r_flit == 0 ? cz_payload_t'(r_cur.hdr)
        : r_cur.data[(r_flit-1)*PAYLOAD_W+:PAYLOAD_W];
    if (r_flit == flits) begin
      r_open = 1'b0;
      net_last_progress = cycle;
      net_delivered_r(r_cur.hdr);
    end
    r_flit++;
  end else begin
    rxr_valid <= 1'b0;
  end
endtask

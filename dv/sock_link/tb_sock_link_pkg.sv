// Transaction-level model of the chip-to-chip link for the link layer testbench.
package tb_sock_link_pkg;
  import cz_pkg::*;
  import cz_sock_pkg::*;

  localparam int unsigned ENDS = 2;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned PHY_HOLD_MAX = 32;

  // Random holds of the PHY are kept this far apart. The paced mode gives
  // the worst case the PHY may take, a hold of 32 cycles after every beat.
  localparam int unsigned PHY_HOLD_SPACING = 64;

  // Transmit streams of one end. Each one arrives at the other end on its
  // own receive output: REQ on req_rx, SNP on snp_rx, the proxy home's RSP
  // (kinds 5 to 11) on rspa_rx and the proxy agent's RSP (kinds 0 to 4) on
  // rsph_rx.
  typedef enum int unsigned {
    STREAM_REQ  = 0,
    STREAM_SNP  = 1,
    STREAM_RSPH = 2,
    STREAM_RSPA = 3
  } stream_e;

  // Kinds of REQ packet a stream makes
  typedef enum int unsigned {
    REQ_ANY   = 0,
    REQ_PLAIN = 1,
    REQ_DATA  = 2
  } req_mode_e;

  // What one direction of the PHY carries in a cycle
  typedef struct packed {
    logic           valid;
    cz_sock_class_e sclass;
    cz_flit_t       flit;
    logic [2:0]     credit;
  } phy_beat_t;

  // Errors and cover counts
  int unsigned error_count;
  int unsigned cover_count[string];

  function automatic void fail(input string msg);
    error_count++;
    $error("%s", msg);
    if (error_count >= MAX_ERRORS) begin
      $fatal(1, "TEST FAILED after %0d errors", error_count);
    end
  endfunction

  function automatic void cover_hit(input string name);
    if (cover_count.exists(name)) begin
      cover_count[name]++;
    end else begin
      cover_count[name] = 1;
    end
  endfunction

  function automatic void cover_print();
    foreach (cover_count[name]) $display("COVER %s %0d", name, cover_count[name]);
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic cz_payload_t rand_payload();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic cz_flit_t rand_flit();
    cz_flit_t flit;
    flit.head = 1'($urandom);
    flit.tail = 1'($urandom);
    flit.payload = rand_payload();
    return flit;
  endfunction

  const
  string
  stream_names[STREAMS] = '{"REQ", "SNP", "RSP from the proxy home", "RSP from the proxy agent"};

  function automatic cz_sock_class_e class_of(input int unsigned stream);
    case (stream)
      STREAM_REQ: return SCLASS_REQ;
      STREAM_SNP: return SCLASS_SNP;
      default: return SCLASS_RSP;
    endcase
  endfunction

  // Credits of each class after link-up, from the class table
  function automatic int unsigned full_credits(input int unsigned sclass,
                                               input int unsigned link_delay);
    case (sclass)
      SCLASS_REQ: return REQ_CREDITS;
      SCLASS_SNP: return SNP_CREDITS;
      SCLASS_RSP: return cz_rsp_credits(link_delay);
      default: return 0;
    endcase
  endfunction

  function automatic logic [SKIND_W-1:0] random_kind(input int unsigned stream);
    case (stream)
      STREAM_REQ: return SKIND_W'(rand_range(REQ_GETS, REQ_DOWNGRADE));
      STREAM_SNP: return SKIND_W'(rand_range(SNP_FWDGETS, SNP_RECALL));
      STREAM_RSPH: return SKIND_W'(rand_range(RSP_INVACK, RSP_UNBLOCK));
      default: return SKIND_W'(rand_range(RSP_DATA, RSP_WRITEDONE));
    endcase
  endfunction

  // Answer of the far proxy agent to a REQ packet with data
  function automatic logic [SKIND_W-1:0] answer_kind(input logic [SKIND_W-1:0] req_kind);
    case (req_kind)
      REQ_AMO: return RSP_AMORESULT;
      REQ_WRITELINE, REQ_WRITEPARTIAL: return RSP_WRITEDONE;
      default: return RSP_ACK;
    endcase
  endfunction

  function automatic cz_flit_t ctrl_flit(input cz_sock_ctrl_e kind, input logic ack,
                                         input logic socket, input logic [5:0] sock_bit);
    cz_sock_ctrl_t ctrl;
    cz_flit_t flit;
    ctrl = '0;
    ctrl.kind = kind;
    ctrl.ack = ack;
    ctrl.socket = socket;
    ctrl.sock_bit = sock_bit;
    flit.head = 1'b1;
    flit.tail = 1'b1;
    flit.payload = ctrl;
    return flit;
  endfunction

  // One link packet as a transmit stream hands it to the link
  class link_packet;
    int unsigned serial;
    int unsigned stream;
    cz_sock_class_e sclass;
    logic [SKIND_W-1:0] kind;
    logic has_line;
    logic line_answer;
    int unsigned epoch;
    bit may_drop;
    cz_flit_t flits[$];

    function new(input int unsigned serial, input int unsigned stream,
                 input logic [SKIND_W-1:0] kind, input logic dirty, input logic line_answer);
      cz_sock_hdr_t hdr;
      cz_flit_t flit;
      int unsigned data_flits;
      this.serial = serial;
      this.stream = stream;
      this.sclass = class_of(stream);
      this.kind = kind;
      this.line_answer = line_answer;
      this.may_drop = 1'b0;
      hdr = '0;
      hdr.kind = kind;
      hdr.line = {10'($urandom), 32'(serial)};
      hdr.home_trk = SOCK_TRK_W'($urandom);
      hdr.agent_trk = SOCK_TRK_W'($urandom);
      hdr.slot = SLOT_W'($urandom);
      hdr.grant = cz_grant_e'(2'($urandom));
      hdr.err = 1'($urandom);
      hdr.dirty = dirty;
      hdr.owner = 1'($urandom);
      hdr.amo_op = cz_amo_e'(4'($urandom));
      hdr.amo_dw = 1'($urandom);
      hdr.offset = OFFSET_W'($urandom);
      data_flits = cz_sock_data_flits(sclass, kind, dirty);
      has_line = sclass == SCLASS_REQ && cz_sock_req_has_line(kind, dirty);
      flit.head = 1'b1;
      flit.tail = data_flits == 0;
      flit.payload = hdr;
      flits.push_back(flit);
      for (int unsigned i = 0; i < data_flits; i++) begin
        flit.head = 1'b0;
        flit.tail = i == data_flits - 1;
        flit.payload = rand_payload();
        flits.push_back(flit);
      end
    endfunction
  endclass

  // One direction of the PHY: at least the link delay, holds of up to 32
  // cycles, nothing lost or reordered. A test may cut it, which loses every
  // beat until it is joined again, or pace it to one beat every 33 cycles.
  class phy_channel;
    phy_beat_t beats[$];
    longint stamps[$];
    int unsigned delay;
    int unsigned hold_pct;
    int unsigned hold_left;
    int unsigned since_hold;
    int unsigned holds;
    int unsigned longest_backlog;
    bit cut;
    bit paced;
    int unsigned pace_count;
    int unsigned lost_beats;
    int unsigned lost_downs;

    function new(input int unsigned delay);
      this.delay = delay;
      hold_pct = 0;
      hold_left = 0;
      since_hold = PHY_HOLD_SPACING;
      holds = 0;
      longest_backlog = 0;
      cut = 1'b0;
      paced = 1'b0;
      pace_count = 0;
      lost_beats = 0;
      lost_downs = 0;
    endfunction

    // What the sender drove in cycle now
    function void push(input phy_beat_t beat, input longint now);
      cz_sock_ctrl_t ctrl;
      if (cut) begin
        ctrl = beat.flit.payload;
        if (beat.valid || beat.credit != 3'b000) lost_beats++;
        if (beat.valid && beat.sclass == SCLASS_CTRL && ctrl.kind == CTRL_DOWN) lost_downs++;
        return;
      end
      if (beat.valid || beat.credit != 3'b000) begin
        beats.push_back(beat);
        stamps.push_back(now);
        if (beats.size() > longest_backlog) longest_backlog = beats.size();
      end
    endfunction

    // What the receiver sees in cycle now
    function phy_beat_t pop(input longint now);
      phy_beat_t beat;
      beat = '0;
      if (cut) begin
        lost_beats += beats.size();
        beats.delete();
        stamps.delete();
        return beat;
      end
      if (paced) begin
        pace_count++;
        if (pace_count % (PHY_HOLD_MAX + 1) != 0) return beat;
      end else begin
        pace_count = 0;
      end
      if (hold_left == 0 && since_hold >= PHY_HOLD_SPACING && chance(hold_pct)) begin
        hold_left  = rand_range(1, PHY_HOLD_MAX);
        since_hold = 0;
        holds++;
      end
      if (hold_left > 0) begin
        hold_left--;
        return beat;
      end
      since_hold++;
      if (beats.size() > 0 && stamps[0] + longint'(delay) <= now) begin
        beat = beats.pop_front();
        void'(stamps.pop_front());
      end
      return beat;
    endfunction

    // The corruptor's flits go behind what the sender has sent
    function void inject(input phy_beat_t beat, input longint now);
      beats.push_back(beat);
      stamps.push_back(now);
    endfunction
  endclass

  // Expected deliveries. A packet is expected at the far end once the link
  // has taken its head. A packet taken while the link was not UP at both
  // ends, or still on its way when either end left UP, may be lost, but
  // never reordered, duplicated, changed or delivered in a later session.
  class link_scoreboard;
    link_packet expected[ENDS][STREAMS][$];
    int unsigned flit_pos[ENDS][STREAMS];
    int unsigned epoch;
    int unsigned up_epoch[ENDS];
    int unsigned sent_packets[ENDS][STREAMS];
    int unsigned delivered_packets[ENDS][STREAMS];
    int unsigned delivered_flits[ENDS][STREAMS];
    int unsigned lost_packets;
    int unsigned cut_packets;
    link_packet last_head;
    link_packet last_packet;

    function new();
      epoch = 0;
      lost_packets = 0;
      cut_packets = 0;
      for (int e = 0; e < ENDS; e++) begin
        up_epoch[e] = 0;
        for (int s = 0; s < STREAMS; s++) begin
          flit_pos[e][s] = 0;
          sent_packets[e][s] = 0;
          delivered_packets[e][s] = 0;
          delivered_flits[e][s] = 0;
        end
      end
    endfunction

    function void sent(input int unsigned sender, input link_packet packet, input bit session_up);
      packet.epoch = epoch;
      packet.may_drop = !session_up;
      expected[sender][packet.stream].push_back(packet);
      sent_packets[sender][packet.stream]++;
    endfunction

    function void session_break();
      epoch++;
      for (int e = 0; e < ENDS; e++) begin
        for (int s = 0; s < STREAMS; s++) begin
          for (int i = 0; i < expected[e][s].size(); i++) expected[e][s][i].may_drop = 1'b1;
        end
      end
    endfunction

    function void receiver_up(input int unsigned receiver);
      up_epoch[receiver] = epoch;
    endfunction

    // Packets that must still arrive
    function int unsigned owed();
      int unsigned count;
      count = 0;
      for (int e = 0; e < ENDS; e++) begin
        for (int s = 0; s < STREAMS; s++) begin
          for (int i = 0; i < expected[e][s].size(); i++) begin
            if (!expected[e][s][i].may_drop) count++;
          end
        end
      end
      return count;
    endfunction

    function int unsigned owed_on(input int unsigned sender, input int unsigned stream);
      int unsigned count;
      count = 0;
      for (int i = 0; i < expected[sender][stream].size(); i++) begin
        if (!expected[sender][stream][i].may_drop) count++;
      end
      return count;
    endfunction

    // A flit delivered at the receiver on the output of the sender's
    // stream. Bit 0 of the result says a head was taken (last_head), bit 1
    // that a packet ended (last_packet).
    function int unsigned delivered(input int unsigned receiver, input int unsigned stream,
                                    input cz_flit_t flit, input longint now);
      int unsigned sender;
      int unsigned result;
      string where;
      link_packet packet;
      sender = 1 - receiver;
      result = 0;
      where  = $sformatf("cycle %0d: %s", now, stream_names[stream]);
      delivered_flits[sender][stream]++;

      // Inside a packet
      if (flit_pos[sender][stream] != 0) begin
        packet = expected[sender][stream][0];
        if (flit === packet.flits[flit_pos[sender][stream]]) begin
          flit_pos[sender][stream]++;
          if (flit_pos[sender][stream] == packet.flits.size()) begin
            void'(expected[sender][stream].pop_front());
            flit_pos[sender][stream] = 0;
            delivered_packets[sender][stream]++;
            last_packet = packet;
            result = 2;
          end
          return result;
        end
        if (flit.head && packet.may_drop) begin
          void'(expected[sender][stream].pop_front());
          flit_pos[sender][stream] = 0;
          cut_packets++;
        end else begin
          fail($sformatf(
               "%s flit %0d of packet %0d (end %0d to %0d) is %h, expected %h",
               where,
               flit_pos[sender][stream],
               packet.serial,
               sender,
               receiver,
               flit,
               packet.flits[flit_pos[sender][stream]]
               ));
          return result;
        end
      end

      // A head
      if (!flit.head) begin
        fail($sformatf(
             "%s data flit %h delivered at end %0d outside a packet", where, flit, receiver));
        return result;
      end
      while (expected[sender][stream].size() > 0 && expected[sender][stream][0].flits[0] !== flit
             && expected[sender][stream][0].may_drop) begin
        void'(expected[sender][stream].pop_front());
        lost_packets++;
      end
      if (expected[sender][stream].size() == 0) begin
        fail($sformatf("%s head %h delivered at end %0d, none expected", where, flit, receiver));
        return result;
      end
      packet = expected[sender][stream][0];
      if (flit !== packet.flits[0]) begin
        fail($sformatf(
             "%s head %h delivered at end %0d, expected packet %0d head %h",
             where,
             flit,
             receiver,
             packet.serial,
             packet.flits[0]
             ));
        void'(expected[sender][stream].pop_front());
        return result;
      end
      if (packet.epoch < up_epoch[receiver]) begin
        fail($sformatf(
             "%s packet %0d of an earlier session delivered at end %0d",
             where,
             packet.serial,
             receiver
             ));
      end
      last_head = packet;
      result = 1;
      if (packet.flits.size() == 1) begin
        void'(expected[sender][stream].pop_front());
        delivered_packets[sender][stream]++;
        last_packet = packet;
        result = 3;
      end else begin
        flit_pos[sender][stream] = 1;
      end
      return result;
    endfunction
  endclass

endpackage

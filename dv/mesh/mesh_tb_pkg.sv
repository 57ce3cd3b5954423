// Traffic settings, scoreboard and statistics of the mesh testbenches.
package mesh_tb_pkg;

  import cz_pkg::*;

  // Transmit streams of a tile
  localparam int TX_STREAMS = 7;
  localparam int TX_AGENT_Q = 0;
  localparam int TX_IOP_Q = 1;
  localparam int TX_HOME_F = 2;
  localparam int TX_AGENT_R = 3;
  localparam int TX_HOME_R = 4;
  localparam int TX_MEM_R = 5;
  localparam int TX_IOP_R = 6;

  // Receive streams of a tile
  localparam int RX_STREAMS = 6;
  localparam int RX_HOME_Q = 0;
  localparam int RX_AGENT_F = 1;
  localparam int RX_MEM_F = 2;
  localparam int RX_AGENT_R = 3;
  localparam int RX_HOME_R = 4;
  localparam int RX_IOP_R = 5;

  // Traffic patterns
  localparam int PAT_RANDOM = 0;
  localparam int PAT_TRANSPOSE = 1;
  localparam int PAT_UNIFORM_R1 = 2;
  localparam int PAT_DIRECTED = 3;

  // Settings, written by the top before reset is released
  int k = 2;
  int pattern = PAT_RANDOM;
  int inject_pct = 20;
  int gap_pct = 10;
  int stall_pct = 20;
  int long_stall_pm = 2;
  int packets_per_stream = 10;
  bit self_traffic = 1'b1;
  bit check_dst = 1'b1;
  bit generate_in_reset = 1'b1;
  bit gen_enable = 1'b1;
  bit reach_ok[MAX_NODES][MAX_NODES];
  bit rx_hold[RX_STREAMS];
  longint rx_count[RX_STREAMS];

  // Scoreboard
  typedef struct packed {
    cz_hdr_t     hdr;
    logic [2:0]  rx;
    logic [3:0]  flits;
    logic        drop;
    logic [31:0] injected;
  } pkt_t;

  pkt_t pending[int];
  int next_id = 1;
  longint cycle;
  longint created;
  longint delivered;
  longint dropped;
  longint flits_delivered;
  longint last_progress;
  int first_cycle_accepts;
  int failures;
  int latency[int];

  // Directed packets, one queue per node and stream
  typedef struct packed {
    cz_msg_e  msg;
    cz_node_t dst;
    cz_unit_e dunit;
  } directed_t;

  directed_t directed[MAX_NODES][TX_STREAMS][$];
  int directed_count;

  function automatic void add_directed(int node, int stream, directed_t order);
    directed[node][stream].push_back(order);
    directed_count++;
  endfunction

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  function automatic int node_of(int tile);
    return ((tile / k) << COORD_W) | (tile % k);
  endfunction

  function automatic int tile_of(cz_node_t node);
    return int'(node.y) * k + int'(node.x);
  endfunction

  function automatic int packet_flits(cz_hdr_t hdr);
    return 1 + int'(cz_msg_data_flits(hdr.msg, hdr.partial));
  endfunction

  // Consumer stream a message must reach
  function automatic int expected_rx(cz_hdr_t hdr);
    unique case (cz_msg_class(
        hdr.msg
    ))
      CLASS_Q: return RX_HOME_Q;
      CLASS_F: return (hdr.msg == MSG_MEMREAD || hdr.msg == MSG_MEMWRITE) ? RX_MEM_F : RX_AGENT_F;
      default: begin
        unique case (hdr.dunit)
          UNIT_HOME: return RX_HOME_R;
          UNIT_IOP:  return RX_IOP_R;
          default:   return RX_AGENT_R;
        endcase
      end
    endcase
  endfunction

  // Data beat contents, a hash of the packet and beat
  function automatic cz_payload_t beat_data(int id, int beat);
    logic [31:0] h;
    cz_payload_t data;
    h = 32'(id) * 32'h9e37_79b9 ^ 32'(beat) * 32'h85eb_ca6b;
    for (int w = 0; w < PAYLOAD_W / 32; w++) begin
      h ^= h << 13;
      h ^= h >> 17;
      h ^= h << 5;
      data[w*32+:32] = h;
    end
    return data;
  endfunction

  // Message types each source may send
  function automatic cz_msg_e pick_msg(int stream, bit single_flit);
    cz_msg_e q_agent[6] = '{MSG_GETS, MSG_GETM, MSG_UPGRADE, MSG_PUTE, MSG_PUTM, MSG_AMO};
    cz_msg_e q_iop[3] = '{MSG_READONCE, MSG_WRITELINE, MSG_WRITEPARTIAL};
    cz_msg_e f_home[7] = '{
        MSG_FWDGETS,
        MSG_FWDGETM,
        MSG_FWDREADONCE,
        MSG_INV,
        MSG_RECALL,
        MSG_MEMREAD,
        MSG_MEMWRITE
    };
    cz_msg_e r_agent[6] = '{
        MSG_DATA,
        MSG_INVACK,
        MSG_RECALLACK,
        MSG_RECALLDATA,
        MSG_COPYBACK,
        MSG_UNBLOCK
    };
    cz_msg_e r_home[6] = '{
        MSG_DATA,
        MSG_GRANT,
        MSG_INVACK,
        MSG_PUTACK,
        MSG_AMORESULT,
        MSG_WRITEDONE
    };
    cz_msg_e r_mem[2] = '{MSG_DATA, MSG_MEMWRITEACK};
    cz_msg_e r_single[7] = '{
        MSG_GRANT,
        MSG_INVACK,
        MSG_RECALLACK,
        MSG_PUTACK,
        MSG_UNBLOCK,
        MSG_MEMWRITEACK,
        MSG_WRITEDONE
    };
    if (single_flit) begin
      return r_single[$urandom_range(6, 0)];
    end
    unique case (stream)
      TX_AGENT_Q: return q_agent[$urandom_range(5, 0)];
      TX_IOP_Q: return q_iop[$urandom_range(2, 0)];
      TX_HOME_F: return f_home[$urandom_range(6, 0)];
      TX_AGENT_R: return r_agent[$urandom_range(5, 0)];
      TX_HOME_R: return r_home[$urandom_range(5, 0)];
      TX_MEM_R: return r_mem[$urandom_range(1, 0)];
      default: return MSG_UNBLOCK;
    endcase
  endfunction

  function automatic cz_unit_e pick_unit(cz_msg_e msg);
    unique case (cz_msg_class(
        msg
    ))
      CLASS_Q: return UNIT_HOME;
      CLASS_F: return (msg == MSG_MEMREAD || msg == MSG_MEMWRITE) ? UNIT_MEM : UNIT_AGENT;
      default: begin
        unique case ($urandom_range(
            2, 0
        ))
          0: return UNIT_AGENT;
          1: return UNIT_HOME;
          default: return UNIT_IOP;
        endcase
      end
    endcase
  endfunction

  // Destination for the current pattern; returns 0 when the tile sends nothing
  function automatic bit pick_dst(int tile, output cz_node_t dst);
    int x;
    int y;
    int other;
    x = tile % k;
    y = tile / k;
    unique case (pattern)
      PAT_TRANSPOSE: begin
        if (x == y) begin
          return 1'b0;
        end
        other = x * k + y;
      end
      PAT_UNIFORM_R1: begin
        other = $urandom_range(k * k - 2, 0);
        if (other >= tile) begin
          other++;
        end
      end
      default: begin
        do begin
          other = $urandom_range(k * k - 1, 0);
        end while (!self_traffic && other == tile && k > 1);
      end
    endcase
    dst = cz_node_t'(node_of(other));
    return 1'b1;
  endfunction

  // A header as a unit would write it: random fields, the id in the line,
  // source, Y bit and route left zero
  function automatic cz_hdr_t make_hdr(int id, cz_msg_e msg, cz_node_t dst, cz_unit_e dunit);
    cz_hdr_t hdr;
    hdr = cz_hdr_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    hdr.dst = dst;
    hdr.src = '0;
    hdr.ybit = 1'b0;
    hdr.route = '0;
    hdr.msg = msg;
    hdr.dunit = dunit;
    hdr.line[31:0] = 32'(id);
    hdr.grant = cz_grant_e'($urandom_range(2, 0));
    hdr.amo_op = cz_amo_e'($urandom_range(8, 0));
    return hdr;
  endfunction

  // Record a packet offered by tile `tile'
  function automatic void record(int tile, cz_hdr_t hdr);
    pkt_t pkt;
    int id;
    cz_node_t src;
    id = int'(hdr.line[31:0]);
    src = cz_node_t'(node_of(tile));
    pkt.hdr = hdr;
    pkt.hdr.src = src;
    pkt.hdr.ybit = cz_ybit(src.x, hdr.dst.x);
    pkt.rx = 3'(expected_rx(hdr));
    pkt.flits = 4'(packet_flits(hdr));
    pkt.drop = 1'b0;
    pkt.injected = '1;
    pending[id] = pkt;
    created++;
  endfunction

  // The NI takes its drop decision as it accepts the head
  function automatic void note_injected(int tile, int id);
    if (pending.exists(id)) begin
      pkt_t pkt;
      pkt = pending[id];
      pkt.injected = 32'(cycle);
      pkt.drop = !reach_ok[node_of(tile)][pkt.hdr.dst];
      pending[id] = pkt;
    end
  endfunction

  // Head delivered to consumer stream rx of tile `tile'
  function automatic int head_delivered(int tile, int rx, cz_hdr_t hdr);
    int id;
    pkt_t pkt;
    cz_hdr_t seen;
    id = int'(hdr.line[31:0]);
    if (!pending.exists(id)) begin
      fail($sformatf("tile %0d rx %0d: packet %0d unknown or delivered twice", tile, rx, id));
      return -1;
    end
    pkt = pending[id];
    seen = hdr;
    seen.route = '0;
    if (pkt.drop) begin
      fail($sformatf("tile %0d: packet %0d to an unreachable node was delivered", tile, id));
    end
    if (int'(pkt.rx) != rx) begin
      fail($sformatf(
           "tile %0d: packet %0d (%s) on rx %0d, expected rx %0d",
           tile,
           id,
           hdr.msg.name(),
           rx,
           pkt.rx
           ));
    end
    if (check_dst && node_of(tile) != int'(hdr.dst)) begin
      fail($sformatf("tile %0d: packet %0d for node %0d", tile, id, hdr.dst));
    end
    if (seen != pkt.hdr) begin
      fail($sformatf("tile %0d: packet %0d header %h, expected %h", tile, id, seen, pkt.hdr));
    end
    latency[id] = int'(cycle - longint'(pkt.injected));
    return id;
  endfunction

  function automatic void tail_delivered(int id);
    if (pending.exists(id)) begin
      rx_count[pending[id].rx]++;
    end
    pending.delete(id);
    delivered++;
    last_progress = cycle;
  endfunction

  // Unreachable report from tile `tile'
  function automatic void drop_reported(int tile, cz_err_rec_t err);
    int id;
    id = int'(err.line[31:0]);
    if (err.code != ERR_UNREACHABLE) begin
      fail($sformatf("tile %0d: error code %0d", tile, err.code));
      return;
    end
    if (!pending.exists(id)) begin
      fail($sformatf("tile %0d: drop of unknown packet %0d", tile, id));
      return;
    end
    if (!pending[id].drop || int'(pending[id].hdr.src) != node_of(tile)) begin
      fail($sformatf("tile %0d: packet %0d dropped but reachable", tile, id));
    end
    if (pending[id].hdr.msg != err.msg || pending[id].hdr.line != err.line) begin
      fail($sformatf("tile %0d: drop report of packet %0d has msg %s", tile, id, err.msg.name()));
    end
    pending.delete(id);
    dropped++;
    last_progress = cycle;
  endfunction

  // Everything in flight is lost in a reset
  function automatic void clear();
    pending.delete();
    latency.delete();
    for (int n = 0; n < MAX_NODES; n++) begin
      for (int s = 0; s < TX_STREAMS; s++) begin
        directed[n][s].delete();
      end
    end
    directed_count = 0;
  endfunction

  function automatic void set_all_reachable();
    for (int s = 0; s < MAX_NODES; s++) begin
      for (int d = 0; d < MAX_NODES; d++) begin
        reach_ok[s][d] = 1'b1;
      end
    end
  endfunction

endpackage

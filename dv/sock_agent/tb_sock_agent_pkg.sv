// Helpers of the proxy agent testbench.
package tb_sock_agent_pkg;
  import cz_pkg::*;
  import cz_sock_pkg::*;

  typedef logic [LINE_BITS-1:0] line_bits_t;

  // Up to five data flits follow a header
  localparam int unsigned MAX_DATA_FLITS = 5;
  typedef logic [MAX_DATA_FLITS*PAYLOAD_W-1:0] pkt_data_t;

  typedef struct packed {
    cz_payload_t     hdr;
    pkt_data_t       data;
    logic [2:0]      flits;
    longint unsigned due;
  } pkt_t;

  // A broken design can repeat one error every cycle, so the test stops
  // once this many have been logged
  localparam int unsigned MAX_ERRORS = 10;

  // Node K-1 of an 8 by 8 mesh
  localparam cz_node_t DUT_NODE = 6'd7;

  // Far proxy home trackers that the link model numbers its requests with
  localparam int unsigned FAR_TRACKERS = SOCK_HOME_REQ_TRACKERS;

  int unsigned error_count;

  function automatic void fail(input string msg);
    error_count++;
    $error("%s", msg);
    if (error_count >= MAX_ERRORS) begin
      $fatal(1, "TEST FAILED after %0d errors", error_count);
    end
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic cz_payload_t rand_payload();
    cz_payload_t value;
    for (int w = 0; w < PAYLOAD_W / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic pkt_data_t rand_data();
    pkt_data_t value;
    for (int f = 0; f < MAX_DATA_FLITS; f++) begin
      value[f*PAYLOAD_W+:PAYLOAD_W] = rand_payload();
    end
    return value;
  endfunction

  function automatic cz_line_t rand_line();
    return cz_line_t'({$urandom, $urandom});
  endfunction

  // A home node, never node K-1
  function automatic cz_node_t rand_home();
    cz_node_t node;
    node = cz_node_t'($urandom % MAX_NODES);
    return node == DUT_NODE ? node + 6'd1 : node;
  endfunction

  function automatic string req_name(input logic [SKIND_W-1:0] kind);
    case (kind)
      REQ_GETS: return "RemoteGetS";
      REQ_GETM: return "RemoteGetM";
      REQ_UPGRADE: return "RemoteUpgrade";
      REQ_READONCE: return "RemoteReadOnce";
      REQ_AMO: return "RemoteAMO";
      REQ_WRITELINE: return "RemoteWriteLine";
      REQ_WRITEPARTIAL: return "RemoteWritePartial";
      REQ_PUTE: return "RemotePutE";
      REQ_PUTM: return "RemotePutM";
      default: return "Downgrade";
    endcase
  endfunction

  // Network request that stands for a REQ kind, written from the REQ table
  // of the bridge specification
  function automatic cz_msg_e expected_msg(input logic [SKIND_W-1:0] kind);
    case (kind)
      REQ_GETS: return MSG_GETS;
      REQ_GETM: return MSG_GETM;
      REQ_UPGRADE: return MSG_UPGRADE;
      REQ_READONCE: return MSG_READONCE;
      REQ_AMO: return MSG_AMO;
      REQ_WRITELINE: return MSG_WRITELINE;
      REQ_WRITEPARTIAL: return MSG_WRITEPARTIAL;
      REQ_PUTE: return MSG_PUTE;
      REQ_PUTM: return MSG_PUTM;
      default: return MSG_DOWNGRADE;
    endcase
  endfunction

  function automatic logic is_read(input logic [SKIND_W-1:0] kind);
    return kind <= REQ_READONCE;
  endfunction

endpackage

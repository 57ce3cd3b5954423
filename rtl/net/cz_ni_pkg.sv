// Consumer numbering and ejection decode of the network interface.
package cz_ni_pkg;

  import cz_pkg::*;

  localparam int unsigned CONSUMER_W = 3;

  // Request network consumers; the proxy home's only at the bridge's node
  localparam int unsigned REQ_CONSUMERS = 1;
  localparam int unsigned REQ_CONSUMERS_SOCK = 2;
  localparam int unsigned CONSUMER_HOME_Q = 0;
  localparam int unsigned CONSUMER_SOCK_HOME_Q = 1;

  // Response network consumers; the bridge's three only at its node
  localparam int unsigned RSP_CONSUMERS = 5;
  localparam int unsigned RSP_CONSUMERS_SOCK = 8;
  localparam int unsigned CONSUMER_AGENT_F = 0;
  localparam int unsigned CONSUMER_MEM_F = 1;
  localparam int unsigned CONSUMER_AGENT_R = 2;
  localparam int unsigned CONSUMER_HOME_R = 3;
  localparam int unsigned CONSUMER_IOP_R = 4;
  localparam int unsigned CONSUMER_SOCK_AGENT_F = 5;
  localparam int unsigned CONSUMER_SOCK_AGENT_R = 6;
  localparam int unsigned CONSUMER_SOCK_HOME_R = 7;

  // Transmit sources per class, and the bridge's extra ones
  localparam int unsigned Q_SOURCES = 2;
  localparam int unsigned F_SOURCES = 1;
  localparam int unsigned R_SOURCES = 4;
  localparam int unsigned F_SOURCES_SOCK = 2;
  localparam int unsigned R_SOURCES_SOCK = 6;

  // Whether consumer stream c can take packets from VC v. Response VCs 0
  // and 1 carry class F and VCs 2 and 3 class R, so each stream reads half
  // of them, and logic that pairs a stream with a VC of the other class is
  // left out.
  function automatic bit cz_ni_can_own(input bit response, input int unsigned c,
                                       input int unsigned v);
    if (!response) begin
      return 1'b1;
    end
    return (v < 2) == (c == CONSUMER_AGENT_F || c == CONSUMER_MEM_F || c == CONSUMER_SOCK_AGENT_F);
  endfunction

  // Consumer of a head flit waiting in a request VC. Only the bridge's node
  // splits class Q, by the unit field.
  function automatic logic [CONSUMER_W-1:0] cz_ni_req_consumer(input bit sock,
                                                               input cz_unit_e dunit);
    if (sock && dunit == UNIT_SOCK_HOME) begin
      return CONSUMER_W'(CONSUMER_SOCK_HOME_Q);
    end
    return CONSUMER_W'(CONSUMER_HOME_Q);
  endfunction

  // Consumer of a head flit waiting in a response VC. The VC gives the class,
  // so class F is split by message type and class R by the unit field. The
  // bridge's units are told apart only at its own node, so elsewhere every
  // other unit still goes to the agent.
  function automatic logic [CONSUMER_W-1:0] cz_ni_rsp_consumer(
      input bit sock, input logic [VC_W-1:0] vc, input cz_msg_e msg, input cz_unit_e dunit);
    if (vc == VC_F0 || vc == VC_F1) begin
      if (msg == MSG_MEMREAD || msg == MSG_MEMWRITE) begin
        return CONSUMER_W'(CONSUMER_MEM_F);
      end
      if (sock && dunit == UNIT_SOCK_AGENT) begin
        return CONSUMER_W'(CONSUMER_SOCK_AGENT_F);
      end
      return CONSUMER_W'(CONSUMER_AGENT_F);
    end
    unique case (dunit)
      UNIT_HOME: return CONSUMER_W'(CONSUMER_HOME_R);
      UNIT_IOP: return CONSUMER_W'(CONSUMER_IOP_R);
      UNIT_SOCK_AGENT: return CONSUMER_W'(sock ? CONSUMER_SOCK_AGENT_R : CONSUMER_AGENT_R);
      UNIT_SOCK_HOME: return CONSUMER_W'(sock ? CONSUMER_SOCK_HOME_R : CONSUMER_AGENT_R);
      default: return CONSUMER_W'(CONSUMER_AGENT_R);
    endcase
  endfunction

endpackage

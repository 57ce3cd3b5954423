// Consumer numbering and ejection decode of the network interface.
package cz_ni_pkg;

  import cz_pkg::*;

  localparam int unsigned CONSUMER_W = 3;

  // Request network consumers
  localparam int unsigned REQ_CONSUMERS = 1;
  localparam int unsigned CONSUMER_HOME_Q = 0;

  // Response network consumers
  localparam int unsigned RSP_CONSUMERS = 5;
  localparam int unsigned CONSUMER_AGENT_F = 0;
  localparam int unsigned CONSUMER_MEM_F = 1;
  localparam int unsigned CONSUMER_AGENT_R = 2;
  localparam int unsigned CONSUMER_HOME_R = 3;
  localparam int unsigned CONSUMER_IOP_R = 4;

  // Transmit sources per class
  localparam int unsigned Q_SOURCES = 2;
  localparam int unsigned F_SOURCES = 1;
  localparam int unsigned R_SOURCES = 4;

  // Whether consumer stream c can take packets from VC v. Response VCs 0
  // and 1 carry class F and VCs 2 and 3 class R, so each stream reads half
  // of them, and logic that pairs a stream with a VC of the other class is
  // left out.
  function automatic bit cz_ni_can_own(input bit response, input int unsigned c,
                                       input int unsigned v);
    if (!response) begin
      return 1'b1;
    end
    return (v < 2) == (c == CONSUMER_AGENT_F || c == CONSUMER_MEM_F);
  endfunction

  // Consumer of a head flit waiting in a response VC. The VC gives the class,
  // so class F is split by message type and class R by the unit field.
  function automatic logic [CONSUMER_W-1:0] cz_ni_rsp_consumer(
      input logic [VC_W-1:0] vc, input cz_msg_e msg, input cz_unit_e dunit);
    if (vc == VC_F0 || vc == VC_F1) begin
      if (msg == MSG_MEMREAD || msg == MSG_MEMWRITE) begin
        return CONSUMER_W'(CONSUMER_MEM_F);
      end
      return CONSUMER_W'(CONSUMER_AGENT_F);
    end
    unique case (dunit)
      UNIT_HOME: return CONSUMER_W'(CONSUMER_HOME_R);
      UNIT_IOP:  return CONSUMER_W'(CONSUMER_IOP_R);
      default:   return CONSUMER_W'(CONSUMER_AGENT_R);
    endcase
  endfunction

endpackage

// Types private to the coherence agent.
package cz_agent_pkg;
  import cz_pkg::*;

  // Resource numbering
  localparam int unsigned MSHR_W = $clog2(AGENT_MSHRS);
  localparam int unsigned WB_W = $clog2(AGENT_WBS);
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned MISS_ADDR_W = MSHR_W + BEAT_W;
  localparam int unsigned MISS_DEPTH = AGENT_MSHRS * BEATS_PER_LINE;

  typedef logic [MSHR_W-1:0] mshr_id_t;
  typedef logic [WB_W-1:0] wb_id_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [PROBE_ID_W-1:0] probe_id_t;
  typedef logic [MISS_ADDR_W-1:0] miss_addr_t;
  typedef cz_payload_t [BEATS_PER_LINE-1:0] line_data_t;

  localparam beat_t BEAT_LAST = beat_t'(BEATS_PER_LINE - 1);

  // Error sources, each its own entry of the tile's error log, in the order
  // the log prefers them for its record
  localparam int unsigned AGENT_ERR_INTAKE = 0;
  localparam int unsigned AGENT_ERR_REPLY = 1;
  localparam int unsigned AGENT_ERR_TRACKER = 2;
  localparam int unsigned AGENT_ERR_PUTACK = 3;
  localparam int unsigned AGENT_ERR_SOURCES = 4;

  // Transaction numbers on outgoing requests. Trackers use their own index,
  // and writeback buffers sit above them so that a PutAck names its buffer.
  localparam logic [TXN_W-1:0] TXN_WB_BASE = TXN_W'(AGENT_MSHRS);

  // Signed acknowledgement balance. InvAcks can arrive before the Data or
  // Grant that carries the count, so the balance goes negative.
  localparam int unsigned ACK_BAL_W = ACK_W + 1;
  typedef logic signed [ACK_BAL_W-1:0] ack_bal_t;

  // Miss data RAM address of a tracker's beat
  function automatic miss_addr_t miss_addr(input mshr_id_t id, input beat_t beat);
    return {id, beat};
  endfunction

  // Fills that carry a whole line
  function automatic logic fill_is_line(input cz_fill_e kind);
    return kind == FILL_S || kind == FILL_E || kind == FILL_M;
  endfunction

endpackage

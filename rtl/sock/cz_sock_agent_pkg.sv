// Types private to the proxy agent.
package cz_sock_agent_pkg;
  import cz_pkg::*;
  import cz_sock_pkg::*;

  // Resource numbering
  localparam int unsigned SA_TRK_W = $clog2(SOCK_AGENT_TRACKERS);
  localparam int unsigned SA_BUF_W = $clog2(SOCK_AGENT_LINE_BUFS);
  localparam int unsigned SA_BEAT_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned SA_RAM_DEPTH = SOCK_AGENT_TRACKERS * BEATS_PER_LINE;
  localparam int unsigned SA_RAM_ADDR_W = $clog2(SA_RAM_DEPTH);
  localparam int unsigned SIDE_W = 64;

  typedef logic [SA_TRK_W-1:0] sa_trk_t;
  typedef logic [SA_BUF_W-1:0] sa_buf_t;
  typedef logic [SA_BEAT_W-1:0] sa_beat_t;
  typedef logic [SA_RAM_ADDR_W-1:0] sa_ram_addr_t;
  typedef cz_payload_t [BEATS_PER_LINE-1:0] sa_line_data_t;

  // Request tracker states. A tracker in TRK_WAIT whose responses are all
  // in is ready to send its answer over RSP. TRK_GIVE waits to send the
  // PutE or PutM that hands back a line granted after the link went down.
  typedef enum logic [2:0] {
    TRK_FREE         = 3'd0,
    TRK_FILL         = 3'd1,
    TRK_SEND         = 3'd2,
    TRK_WAIT         = 3'd3,
    TRK_UNBLOCK_WAIT = 3'd4,
    TRK_UNBLOCK      = 3'd5,
    TRK_GIVE         = 3'd6
  } sa_state_e;

  // Signed acknowledgement balance, as in the agent
  localparam int unsigned SA_BAL_W = ACK_W + 1;
  typedef logic signed [SA_BAL_W-1:0] sa_bal_t;

  // AMO fields of a RemoteAMO, kept beside its line buffer
  typedef struct packed {
    cz_amo_e             op;
    logic                dw;
    logic [OFFSET_W-1:0] offset;
  } sa_amo_t;

  // Snoop queue entry, one per home node
  localparam int unsigned SNP_KIND_W = 3;

  typedef struct packed {
    logic [SNP_KIND_W-1:0] kind;
    cz_line_t              line;
    cz_node_t              req;
    cz_unit_e              runit;
    logic [TXN_W-1:0]      txn;
    logic [TRK_W-1:0]      trk;
    logic                  owner;
  } sa_snoop_t;

  localparam int unsigned SNOOP_ENTRY_W = $bits(sa_snoop_t);

  // Data RAM address of a tracker's beat
  function automatic sa_ram_addr_t sa_ram_addr(input sa_trk_t trk, input sa_beat_t beat);
    return {trk, beat};
  endfunction

  // Request on the network for a REQ kind
  function automatic cz_msg_e sa_req_msg(input logic [SKIND_W-1:0] kind);
    unique case (kind)
      REQ_GETM: return MSG_GETM;
      REQ_UPGRADE: return MSG_UPGRADE;
      REQ_READONCE: return MSG_READONCE;
      REQ_AMO: return MSG_AMO;
      REQ_WRITELINE: return MSG_WRITELINE;
      REQ_WRITEPARTIAL: return MSG_WRITEPARTIAL;
      REQ_PUTE: return MSG_PUTE;
      REQ_PUTM: return MSG_PUTM;
      REQ_DOWNGRADE: return MSG_DOWNGRADE;
      default: return MSG_GETS;
    endcase
  endfunction

  // Requests that the global home closes with the requester's Unblock
  function automatic logic sa_needs_unblock(input logic [SKIND_W-1:0] kind);
    return kind == REQ_GETS || kind == REQ_GETM || kind == REQ_UPGRADE || kind == REQ_READONCE;
  endfunction

  // Payload of data flit f of a REQ packet, which is the same flit of the
  // network request. An AMO's operand and a partial write's byte mask come
  // first, from the side field.
  function automatic cz_payload_t sa_req_flit(input logic [SKIND_W-1:0] kind, input logic [2:0] f,
                                              input sa_line_data_t data,
                                              input logic [SIDE_W-1:0] side);
    if (kind == REQ_AMO || (kind == REQ_WRITEPARTIAL && f == 3'd0)) begin
      return cz_payload_t'(side);
    end
    if (kind == REQ_WRITEPARTIAL) begin
      return data[sa_beat_t'(f-3'd1)];
    end
    return data[sa_beat_t'(f)];
  endfunction

  // Snoop kind of an F message, and whether the proxy agent takes it
  function automatic logic sa_snoop_msg(input cz_msg_e msg);
    return msg == MSG_FWDGETS || msg == MSG_FWDGETM || msg == MSG_FWDREADONCE || msg == MSG_INV
        || msg == MSG_RECALL;
  endfunction

  function automatic logic [SNP_KIND_W-1:0] sa_snoop_kind(input cz_msg_e msg);
    unique case (msg)
      MSG_FWDGETM: return SNP_KIND_W'(SNP_FWDGETM);
      MSG_FWDREADONCE: return SNP_KIND_W'(SNP_FWDREADONCE);
      MSG_INV: return SNP_KIND_W'(SNP_INV);
      MSG_RECALL: return SNP_KIND_W'(SNP_RECALL);
      default: return SNP_KIND_W'(SNP_FWDGETS);
    endcase
  endfunction

  // Network type of a snoop answer from the link, for the error log
  function automatic cz_msg_e sa_answer_msg(input logic [SKIND_W-1:0] kind);
    unique case (kind)
      RSP_INVACK: return MSG_INVACK;
      RSP_RECALLACK: return MSG_RECALLACK;
      RSP_RECALLDATA: return MSG_RECALLDATA;
      RSP_COPYBACK: return MSG_COPYBACK;
      RSP_NOCOPY: return MSG_NOCOPY;
      RSP_UNBLOCK: return MSG_UNBLOCK;
      default: return MSG_DATA;
    endcase
  endfunction

endpackage

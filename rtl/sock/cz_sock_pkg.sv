// Types of the multi-socket bridge and its chip-to-chip link.
package cz_sock_pkg;

  import cz_pkg::*;

  // Link classes, in the order of the credit bits
  typedef enum logic [1:0] {
    SCLASS_REQ  = 2'd0,
    SCLASS_SNP  = 2'd1,
    SCLASS_RSP  = 2'd2,
    SCLASS_CTRL = 2'd3
  } cz_sock_class_e;

  localparam int unsigned SOCK_CREDIT_CLASSES = 3;

  // Link packet kinds, per class
  localparam int unsigned SKIND_W = 4;

  typedef enum logic [SKIND_W-1:0] {
    REQ_GETS         = 4'd0,
    REQ_GETM         = 4'd1,
    REQ_UPGRADE      = 4'd2,
    REQ_READONCE     = 4'd3,
    REQ_AMO          = 4'd4,
    REQ_WRITELINE    = 4'd5,
    REQ_WRITEPARTIAL = 4'd6,
    REQ_PUTE         = 4'd7,
    REQ_PUTM         = 4'd8,
    REQ_DOWNGRADE    = 4'd9
  } cz_sock_req_e;

  typedef enum logic [SKIND_W-1:0] {
    SNP_FWDGETS     = 4'd0,
    SNP_FWDGETM     = 4'd1,
    SNP_FWDREADONCE = 4'd2,
    SNP_INV         = 4'd3,
    SNP_RECALL      = 4'd4
  } cz_sock_snp_e;

  // Kinds 0 to 4 go to the proxy home, 5 to 11 to the proxy agent
  typedef enum logic [SKIND_W-1:0] {
    RSP_DATA       = 4'd0,
    RSP_GRANT      = 4'd1,
    RSP_ACK        = 4'd2,
    RSP_AMORESULT  = 4'd3,
    RSP_WRITEDONE  = 4'd4,
    RSP_INVACK     = 4'd5,
    RSP_RECALLACK  = 4'd6,
    RSP_RECALLDATA = 4'd7,
    RSP_COPYBACK   = 4'd8,
    RSP_FWDDATA    = 4'd9,
    RSP_NOCOPY     = 4'd10,
    RSP_UNBLOCK    = 4'd11
  } cz_sock_rsp_e;

  localparam logic [SKIND_W-1:0] RSP_LAST_HOME_KIND = 4'd4;

  typedef enum logic [SKIND_W-1:0] {
    CTRL_INIT = 4'd0,
    CTRL_IDLE = 4'd1,
    CTRL_DOWN = 4'd2
  } cz_sock_ctrl_e;

  // Tracker and credit counts
  localparam int unsigned SOCK_AGENT_TRACKERS = 48;
  localparam int unsigned SOCK_AGENT_LINE_BUFS = 4;
  localparam int unsigned SOCK_SNOOP_ENTRIES = MAX_NODES;
  localparam int unsigned SOCK_HOME_TRACKERS = 56;
  localparam int unsigned SOCK_HOME_SNOOP_TRACKERS = 4;
  localparam int unsigned SOCK_HOME_REQ_TRACKERS = SOCK_HOME_TRACKERS - SOCK_HOME_SNOOP_TRACKERS;
  localparam int unsigned SOCK_FILL_LINES = SOCK_HOME_REQ_TRACKERS;

  localparam int unsigned LINK_DELAY_DEFAULT = 8;

  localparam int unsigned REQ_CREDITS = SOCK_AGENT_TRACKERS;
  localparam int unsigned SNP_CREDITS = SOCK_HOME_SNOOP_TRACKERS;
  localparam int unsigned LINE_CREDITS = SOCK_AGENT_LINE_BUFS;

  // RSP credits cover the credit loop of one receive buffer slot
  function automatic int unsigned cz_rsp_credits(input int unsigned link_delay);
    return 2 * link_delay + 5;
  endfunction

  localparam int unsigned SOCK_TRK_W = 6;
  localparam int unsigned SLOT_W = NODE_W;
  localparam int unsigned LINK_HDR_RSVD_W = 48;

  // Header flit of a REQ, SNP or RSP packet
  typedef struct packed {
    logic [LINK_HDR_RSVD_W-1:0] rsvd;
    logic [OFFSET_W-1:0]        offset;
    logic                       amo_dw;
    cz_amo_e                    amo_op;
    logic                       owner;
    logic                       dirty;
    logic                       err;
    cz_grant_e                  grant;
    logic [SLOT_W-1:0]          slot;
    logic [SOCK_TRK_W-1:0]      agent_trk;
    logic [SOCK_TRK_W-1:0]      home_trk;
    cz_line_t                   line;
    logic [SKIND_W-1:0]         kind;
  } cz_sock_hdr_t;

  localparam int unsigned CTRL_RSVD_W = PAYLOAD_W - 12;

  // Header of a CTRL flit
  typedef struct packed {
    logic [CTRL_RSVD_W-1:0] rsvd;
    logic [5:0]             sock_bit;
    logic                   socket;
    logic                   ack;
    logic [SKIND_W-1:0]     kind;
  } cz_sock_ctrl_t;

  // Link states, as LINK_STATUS.STATE shows them
  typedef enum logic [1:0] {
    LINK_DOWN     = 2'd0,
    LINK_CLOSING  = 2'd1,
    LINK_TRAINING = 2'd2,
    LINK_UP       = 2'd3
  } cz_link_state_e;

  // ERR_LINK reasons in ERR_INFO.MSG
  typedef enum logic [2:0] {
    LINKERR_TIMEOUT  = 3'd0,
    LINKERR_RESTART  = 3'd1,
    LINKERR_DOWN     = 3'd2,
    LINKERR_RULE     = 3'd3,
    LINKERR_MISMATCH = 3'd4
  } cz_link_err_e;

  // Error sources of the bridge, in the tile's order after its own eight
  localparam int unsigned SOCK_ERR_SOURCES = 3;
  localparam int unsigned SOCK_ERR_HOME = 0;
  localparam int unsigned SOCK_ERR_AGENT = 1;
  localparam int unsigned SOCK_ERR_LINK = 2;

  // SOCK_BIT range and reset value
  localparam int unsigned SOCK_BIT_MIN = 15;
  localparam int unsigned SOCK_BIT_MAX = 47;
  localparam int unsigned SOCK_BIT_RESET = 47;

  // A line is remote when its home socket bit, picked by the one-hot mask of
  // the committed SOCK_BIT (zero with one socket), differs from our socket
  function automatic logic cz_sock_remote(input cz_line_t line, input cz_line_t mask,
                                          input logic socket);
    return |((line ^{LINE_W{socket}}) & mask);
  endfunction

  // Data flits after a link header
  function automatic logic [2:0] cz_sock_data_flits(
      input cz_sock_class_e sclass, input logic [SKIND_W-1:0] kind, input logic dirty);
    unique case (sclass)
      SCLASS_REQ: begin
        unique case (kind)
          REQ_AMO: return 3'd1;
          REQ_WRITELINE, REQ_PUTM: return 3'd4;
          REQ_WRITEPARTIAL: return 3'd5;
          REQ_DOWNGRADE: return dirty ? 3'd4 : 3'd0;
          default: return 3'd0;
        endcase
      end
      SCLASS_RSP: begin
        unique case (kind)
          RSP_DATA, RSP_RECALLDATA, RSP_COPYBACK, RSP_FWDDATA: return 3'd4;
          RSP_AMORESULT: return 3'd1;
          default: return 3'd0;
        endcase
      end
      default: return 3'd0;
    endcase
  endfunction

  // Largest kind of each class, for the receive checks
  function automatic logic cz_sock_kind_known(input cz_sock_class_e sclass,
                                              input logic [SKIND_W-1:0] kind);
    unique case (sclass)
      SCLASS_REQ: return kind <= REQ_DOWNGRADE;
      SCLASS_SNP: return kind <= SNP_RECALL;
      SCLASS_RSP: return kind <= RSP_UNBLOCK;
      default: return kind <= CTRL_DOWN;
    endcase
  endfunction

  // A REQ head that needs a line credit as well as a REQ credit
  function automatic logic cz_sock_req_has_line(input logic [SKIND_W-1:0] kind, input logic dirty);
    return kind == REQ_AMO || kind == REQ_WRITELINE || kind == REQ_WRITEPARTIAL
        || kind == REQ_PUTM || (kind == REQ_DOWNGRADE && dirty);
  endfunction

endpackage

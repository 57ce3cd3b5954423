// Shared types of the Carrizozo-DIR fabric.
package cz_pkg;

  // Mesh and node numbering
  // A node is named by its coordinates {y, x}, three bits each, so node
  // numbers are row-major on an 8-wide grid and equal the tile index at K = 8.
  localparam int unsigned COORD_W = 3;
  localparam int unsigned NODE_W = 2 * COORD_W;
  localparam int unsigned MAX_NODES = 1 << NODE_W;

  typedef logic [COORD_W-1:0] cz_coord_t;

  typedef struct packed {
    cz_coord_t y;
    cz_coord_t x;
  } cz_node_t;

  // Router ports
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_LOCAL = 3'd0,
    PORT_NORTH = 3'd1,
    PORT_EAST  = 3'd2,
    PORT_SOUTH = 3'd3,
    PORT_WEST  = 3'd4
  } cz_port_e;

  // Link directions in four-bit masks, bit i is port i+1
  localparam int unsigned DIR_NORTH = 0;
  localparam int unsigned DIR_EAST = 1;
  localparam int unsigned DIR_SOUTH = 2;
  localparam int unsigned DIR_WEST = 3;

  // Addresses
  localparam int unsigned PADDR_W = 48;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_W = PADDR_W - OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 8 * LINE_BYTES;

  typedef logic [LINE_W-1:0] cz_line_t;

  // Flits and links
  localparam int unsigned PAYLOAD_W = 128;
  localparam int unsigned BEATS_PER_LINE = LINE_BITS / PAYLOAD_W;
  localparam int unsigned VC_W = 2;
  localparam int unsigned REQ_VCS = 2;
  localparam int unsigned RSP_VCS = 4;
  localparam int unsigned VC_DEPTH = 3;
  localparam int unsigned MAX_PKT_FLITS = 6;

  typedef logic [PAYLOAD_W-1:0] cz_payload_t;

  typedef struct packed {
    logic        head;
    logic        tail;
    cz_payload_t payload;
  } cz_flit_t;

  localparam int unsigned FLIT_W = $bits(cz_flit_t);

  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
    cz_flit_t        flit;
  } cz_link_t;

  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
  } cz_credit_t;

  // Response network VCs: class F on 0-1, class R on 2-3
  localparam logic [VC_W-1:0] VC_F0 = 2'd0;
  localparam logic [VC_W-1:0] VC_F1 = 2'd1;

  // Message classes and types
  typedef enum logic [1:0] {
    CLASS_Q = 2'd0,
    CLASS_F = 2'd1,
    CLASS_R = 2'd2
  } cz_class_e;

  localparam int unsigned MSG_W = 5;

  typedef enum logic [MSG_W-1:0] {
    // class Q, request network
    MSG_GETS         = 5'd0,
    MSG_GETM         = 5'd1,
    MSG_UPGRADE      = 5'd2,
    MSG_PUTE         = 5'd3,
    MSG_PUTM         = 5'd4,
    MSG_AMO          = 5'd5,
    MSG_READONCE     = 5'd6,
    MSG_WRITELINE    = 5'd7,
    MSG_WRITEPARTIAL = 5'd8,
    // class F, response network VCs 0-1
    MSG_FWDGETS      = 5'd9,
    MSG_FWDGETM      = 5'd10,
    MSG_FWDREADONCE  = 5'd11,
    MSG_INV          = 5'd12,
    MSG_RECALL       = 5'd13,
    MSG_MEMREAD      = 5'd14,
    MSG_MEMWRITE     = 5'd15,
    // class R, response network VCs 2-3
    MSG_DATA         = 5'd16,
    MSG_GRANT        = 5'd17,
    MSG_INVACK       = 5'd18,
    MSG_RECALLACK    = 5'd19,
    MSG_RECALLDATA   = 5'd20,
    MSG_COPYBACK     = 5'd21,
    MSG_PUTACK       = 5'd22,
    MSG_UNBLOCK      = 5'd23,
    MSG_MEMWRITEACK  = 5'd24,
    MSG_AMORESULT    = 5'd25,
    MSG_WRITEDONE    = 5'd26,
    // two sockets: Downgrade is class Q, NoCopy class R
    MSG_DOWNGRADE    = 5'd27,
    MSG_NOCOPY       = 5'd28
  } cz_msg_e;

  // Unit a message is delivered to inside the destination tile
  typedef enum logic [2:0] {
    UNIT_AGENT      = 3'd0,
    UNIT_HOME       = 3'd1,
    UNIT_MEM        = 3'd2,
    UNIT_IOP        = 3'd3,
    UNIT_SOCK_AGENT = 3'd4,
    UNIT_SOCK_HOME  = 3'd5
  } cz_unit_e;

  typedef enum logic [1:0] {
    GRANT_S = 2'd0,
    GRANT_E = 2'd1,
    GRANT_M = 2'd2
  } cz_grant_e;

  // RISC-V AMO operations (funct5 order is not kept)
  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } cz_amo_e;

  // Cycles from an operation entering the AMO unit to its merged beat
  localparam int unsigned AMO_LATENCY = 3;

  localparam int unsigned TXN_W = 6;
  localparam int unsigned TRK_W = 6;
  localparam int unsigned ACK_W = 7;
  localparam int unsigned ROUTE_W = 6;
  localparam int unsigned HDR_RSVD_W = 14;

  // Header flit payload. The router owns the route field: it writes its route
  // result there as the head enters an input VC, and senders leave it zero.
  // runit is the requester's unit: the sender of a class Q message, or the
  // unit at req that takes the answers of a forward or an Inv.
  typedef struct packed {
    cz_node_t              dst;
    cz_node_t              src;
    cz_msg_e               msg;
    logic                  ybit;
    logic [ROUTE_W-1:0]    route;
    cz_unit_e              dunit;
    cz_unit_e              runit;
    logic [TXN_W-1:0]      txn;
    logic [TRK_W-1:0]      trk;
    cz_line_t              line;
    cz_node_t              req;
    cz_grant_e             grant;
    logic [ACK_W-1:0]      acks;
    logic                  err;
    logic                  owner;
    logic                  dirty;
    logic                  partial;
    cz_amo_e               amo_op;
    logic                  amo_dw;
    logic [OFFSET_W-1:0]   offset;
    logic [HDR_RSVD_W-1:0] rsvd;
  } cz_hdr_t;

  // Directory geometry at the default size
  localparam int unsigned DIR_WAYS = 16;
  localparam int unsigned DIR_SETS = 512;
  localparam int unsigned DIR_PTRS = 4;
  localparam int unsigned SHARER_W = DIR_PTRS * NODE_W;
  localparam int unsigned COARSE_GROUP = 4;
  localparam int unsigned COARSE_W = MAX_NODES / COARSE_GROUP;
  localparam int unsigned ECC_W = 8;

  // DIR_X marks a way retired after a double-bit error, until reset
  typedef enum logic [2:0] {
    DIR_I  = 3'd0,
    DIR_O  = 3'd1,
    DIR_S1 = 3'd2,
    DIR_S2 = 3'd3,
    DIR_S3 = 3'd4,
    DIR_S4 = 3'd5,
    DIR_C  = 3'd6,
    DIR_X  = 3'd7
  } cz_dir_state_e;

  // Home tracker and line buffer counts
  localparam int unsigned HOME_TRACKERS = 32;
  localparam int unsigned HOME_LINE_BUFS = 8;

  // Agent resources
  localparam int unsigned AGENT_MSHRS = 16;
  localparam int unsigned AGENT_WBS = 4;
  localparam int unsigned AGENT_PROBES = 4;

  // L2 port
  typedef enum logic [2:0] {
    L2_GETS    = 3'd0,
    L2_GETM    = 3'd1,
    L2_UPGRADE = 3'd2,
    L2_PUTE    = 3'd3,
    L2_PUTM    = 3'd4,
    L2_AMO     = 3'd5
  } cz_l2_op_e;

  // A request is one beat, except PutE and PutM, which are four beats with
  // the same op and line and the data in line order. An AMO carries its
  // operand in data[63:0].
  typedef struct packed {
    cz_l2_op_e           op;
    cz_line_t            line;
    cz_amo_e             amo_op;
    logic                amo_dw;
    logic [OFFSET_W-1:0] offset;
    cz_payload_t         data;
    logic                last;
  } cz_l2_req_t;

  typedef enum logic [2:0] {
    FILL_S       = 3'd0,
    FILL_E       = 3'd1,
    FILL_M       = 3'd2,
    FILL_UPGRADE = 3'd3,
    FILL_AMO     = 3'd4
  } cz_fill_e;

  // Fills are four beats. An upgrade grant and an AMO result are one beat,
  // the result in data[63:0].
  typedef struct packed {
    cz_fill_e    kind;
    cz_line_t    line;
    cz_payload_t data;
    logic        err;
    logic        last;
  } cz_l2_fill_t;

  typedef enum logic [1:0] {
    PROBE_SHARE = 2'd0,
    PROBE_INV   = 2'd1,
    PROBE_READ  = 2'd2
  } cz_probe_e;

  localparam int unsigned PROBE_ID_W = 2;

  typedef struct packed {
    cz_probe_e             kind;
    cz_line_t              line;
    logic [PROBE_ID_W-1:0] id;
  } cz_l2_probe_t;

  typedef enum logic [1:0] {
    L2_STATE_I = 2'd0,
    L2_STATE_S = 2'd1,
    L2_STATE_E = 2'd2,
    L2_STATE_M = 2'd3
  } cz_l2_state_e;

  // A probe response is four beats when the line was in E or M before the
  // probe, and one beat otherwise.
  typedef struct packed {
    logic [PROBE_ID_W-1:0] id;
    cz_l2_state_e          state;
    cz_payload_t           data;
    logic                  last;
  } cz_l2_presp_t;

  // AXI4 channels, 128-bit data
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PADDR_W-1:0]  addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } cz_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } cz_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } cz_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } cz_axi_r_t;

  localparam int unsigned NUM_BRIDGES = 4;

  // Configuration broadcast from the register block to every tile
  typedef enum logic [1:0] {
    CFG_REMAP = 2'd0,
    CFG_LIVE  = 2'd1,
    CFG_TILE  = 2'd2,
    CFG_CTRL  = 2'd3
  } cz_cfg_kind_e;

  // CFG_REMAP: index = remap index, data[5:0] = home node.
  // CFG_LIVE: data = tile-live mask by node.
  // CFG_TILE: index = node, data holds that node's cz_tile_links_t.
  // CFG_CTRL: data[0] = injection enable, data[1] = wave start.
  typedef struct packed {
    logic         valid;
    cz_cfg_kind_e kind;
    logic [5:0]   index;
    logic [63:0]  data;
  } cz_cfg_bus_t;

  typedef struct packed {
    logic       alive;
    logic [3:0] link_good;
    logic       pf;
    logic [3:0] nbr_pf;
  } cz_tile_links_t;

  // Error records
  // A corrected directory error is counted but never recorded, so ERR_DIR_SBE
  // only keeps the numbering of codes and cause bits.
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_DIR_SBE     = 4'd1,
    ERR_DIR_DBE     = 4'd2,
    ERR_UNEXPECTED  = 4'd3,
    ERR_UNREACHABLE = 4'd4,
    ERR_AXI         = 4'd5,
    ERR_DMA         = 4'd6,
    ERR_LINK        = 4'd7,
    ERR_LINE_LOST   = 4'd8,
    ERR_CONFIG      = 4'd9
  } cz_err_e;

  typedef struct packed {
    cz_err_e  code;
    cz_msg_e  msg;
    cz_line_t line;
  } cz_err_rec_t;

  // Message class of a type
  function automatic cz_class_e cz_msg_class(input cz_msg_e msg);
    if (msg <= MSG_WRITEPARTIAL || msg == MSG_DOWNGRADE) begin
      return CLASS_Q;
    end
    if (msg <= MSG_MEMWRITE) begin
      return CLASS_F;
    end
    return CLASS_R;
  endfunction

  // Flits after the header. A Downgrade carries the line when it sets
  // partial, which stands for dirty there.
  function automatic logic [2:0] cz_msg_data_flits(input cz_msg_e msg, input logic partial);
    unique case (msg)
      MSG_AMO, MSG_AMORESULT: return 3'd1;
      MSG_PUTM, MSG_WRITELINE, MSG_DATA, MSG_RECALLDATA, MSG_COPYBACK: return 3'd4;
      MSG_WRITEPARTIAL: return 3'd5;
      MSG_MEMWRITE: return partial ? 3'd5 : 3'd4;
      MSG_DOWNGRADE: return partial ? 3'd4 : 3'd0;
      default: return 3'd0;
    endcase
  endfunction

  // Remap index of a line: XOR of its 6-bit groups
  function automatic logic [5:0] cz_fold6(input cz_line_t line);
    logic [5:0] fold;
    fold = '0;
    for (int unsigned g = 0; g < LINE_W / 6; g++) begin
      fold ^= line[g*6+:6];
    end
    return fold;
  endfunction

  // Bridge index of a line: XOR of its 2-bit groups
  function automatic logic [1:0] cz_fold2(input cz_line_t line);
    logic [1:0] fold;
    fold = '0;
    for (int unsigned g = 0; g < LINE_W / 2; g++) begin
      fold ^= line[g*2+:2];
    end
    return fold;
  endfunction

  // Node of bridge b on a k by k mesh: bit 0 picks the east column, bit 1
  // the lower of the two rows.
  function automatic cz_node_t cz_bridge_node(input int unsigned k, input logic [1:0] b);
    cz_node_t node;
    node.x = b[0] ? cz_coord_t'(k - 1) : '0;
    node.y = b[1] ? cz_coord_t'((3 * k) / 4) : cz_coord_t'(k / 4);
    return node;
  endfunction

  // Y-channel bit set at injection: 0 toward the east, 1 toward the west,
  // 0 within a column.
  function automatic logic cz_ybit(input cz_coord_t src_x, input cz_coord_t dst_x);
    return dst_x < src_x;
  endfunction

  // Lowest and highest set bit of a mask of up to 64 bits, one-hot, and the
  // index of a one-hot mask. Prefix ORs keep them at logarithmic depth,
  // where a scan would chain one select per bit.
  localparam int unsigned WIDE_MASK_W = 64;

  typedef logic [WIDE_MASK_W-1:0] cz_wide_mask_t;

  function automatic cz_wide_mask_t cz_lowest(input cz_wide_mask_t value);
    cz_wide_mask_t seen;
    seen = value;
    for (int unsigned step = 1; step < WIDE_MASK_W; step = step * 2) begin
      seen = seen | (seen << step);
    end
    return value & ~(seen << 1);
  endfunction

  function automatic cz_wide_mask_t cz_highest(input cz_wide_mask_t value);
    cz_wide_mask_t seen;
    seen = value;
    for (int unsigned step = 1; step < WIDE_MASK_W; step = step * 2) begin
      seen = seen | (seen >> step);
    end
    return value & ~(seen >> 1);
  endfunction

  function automatic logic [$clog2(WIDE_MASK_W)-1:0] cz_index(input cz_wide_mask_t onehot);
    logic [$clog2(WIDE_MASK_W)-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < WIDE_MASK_W; i++) begin
      if (onehot[i]) begin
        index = index | ($clog2(WIDE_MASK_W))'(i);
      end
    end
    return index;
  endfunction

endpackage

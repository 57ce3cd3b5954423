// Encodings shared by the register block and the tiles' configuration receivers.
package cz_csr_pkg;

  import cz_pkg::*;

  // CFG_CTRL commands, carried in the index field
  localparam logic [5:0] CTRL_SET = 6'd0;
  localparam logic [5:0] CTRL_CLEAR_CAUSE = 6'd1;
  localparam logic [5:0] CTRL_CLEAR_ERR = 6'd2;
  localparam logic [5:0] CTRL_LINK = 6'd3;

  // CTRL_SET data fields
  localparam int unsigned CTRL_INJECT_BIT = 0;
  localparam int unsigned CTRL_WAVE_BIT = 1;
  localparam int unsigned CTRL_IRQ_EN_LSB = 8;

  // CTRL_CLEAR_ERR data fields, beside the node in data[5:0]
  localparam int unsigned CTRL_CLEAR_ALL_BIT = 6;

  // CTRL_LINK data fields, taken by node K-1 only
  localparam int unsigned CTRL_LINK_ENABLE_BIT = 0;
  localparam int unsigned CTRL_LINK_CLEAR_BIT = 1;

  // Socket settings ride on every CFG_TILE message, above the link record,
  // so that they reach each tile ahead of the remap table
  localparam int unsigned CFG_TWO_SOCKETS_BIT = 32;
  localparam int unsigned CFG_SOCK_BIT_LSB = 33;

  // Error causes, bit c for error code c+1
  localparam int unsigned NUM_CAUSES = 9;

  typedef logic [NUM_CAUSES-1:0] cz_cause_t;

  localparam int unsigned CAUSE_DIR_SBE = 0;

  // Per-tile words on the readback bus
  typedef enum logic [3:0] {
    RB_ERR_INFO    = 4'd0,
    RB_ERR_LINE_LO = 4'd1,
    RB_ERR_LINE_HI = 4'd2,
    RB_CAUSE       = 4'd3,
    RB_SBE_COUNT   = 4'd4,
    RB_UNREACH_LO  = 4'd5,
    RB_UNREACH_HI  = 4'd6,
    RB_CAUSE_ALL   = 4'd8,
    RB_LINK_STATUS = 4'd9,
    RB_LINK_ERR    = 4'd10
  } cz_rb_reg_e;

  localparam int unsigned ERR_COUNT_W = 16;

  // Cause bit of an error code; ERR_NONE and unknown codes set nothing
  function automatic cz_cause_t cz_cause_of(input cz_err_e code);
    cz_cause_t cause;
    cause = '0;
    if (code != ERR_NONE && code <= ERR_CONFIG) begin
      cause[code-1] = 1'b1;
    end
    return cause;
  endfunction

  // Nodes that hold a tile on a k by k mesh
  function automatic logic [MAX_NODES-1:0] cz_real_mask(input int unsigned k);
    logic [MAX_NODES-1:0] mask;
    mask = '0;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      if ((n % 8) < k && (n / 8) < k) begin
        mask[n] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Nodes with an east neighbour, which own a horizontal link
  function automatic logic [MAX_NODES-1:0] cz_east_mask(input int unsigned k);
    logic [MAX_NODES-1:0] mask;
    mask = '0;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      if ((n % 8) + 1 < k && (n / 8) < k) begin
        mask[n] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Nodes with a south neighbour, which own a vertical link
  function automatic logic [MAX_NODES-1:0] cz_south_mask(input int unsigned k);
    logic [MAX_NODES-1:0] mask;
    mask = '0;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      if ((n % 8) < k && (n / 8) + 1 < k) begin
        mask[n] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Reset remap table: index i maps to the node of tile i mod k*k
  function automatic logic [MAX_NODES-1:0][NODE_W-1:0] cz_remap_reset(input int unsigned k);
    logic [MAX_NODES-1:0][NODE_W-1:0] table_out;
    for (int unsigned i = 0; i < MAX_NODES; i++) begin
      int unsigned tile;
      tile = i % (k * k);
      table_out[i] = NODE_W'(8 * (tile / k) + tile % k);
    end
    return table_out;
  endfunction

endpackage

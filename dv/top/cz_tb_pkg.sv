// Top-level testbench classes: L2, memory, DMA and APB models and the
// reference model they report to.
package cz_tb_pkg;
  import cz_pkg::*;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [BEATS_PER_LINE*AXI_STRB_W-1:0] line_strb_t;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_EVICT,
    OP_AMO
  } cz_tb_op_e;

  typedef class cz_tb_l2;
  typedef class cz_tb_ref;
  typedef class cz_tb_dma_xfer;

  // Tile index and node number
  function automatic cz_node_t tile_node(int unsigned k, int unsigned tile);
    cz_node_t node;
    node.x = cz_coord_t'(tile % k);
    node.y = cz_coord_t'(tile / k);
    return node;
  endfunction

  function automatic int unsigned node_tile(int unsigned k, cz_node_t node);
    return int'(node.y) * k + int'(node.x);
  endfunction

  // ReadOnce heads that the NIs hand to their homes, by line. The monitor in
  // tb_top counts them.
  int unsigned readonce_heads[cz_line_t];

  function automatic void readonce_seen(cz_line_t line);
    if (readonce_heads.exists(line)) readonce_heads[line]++;
    else readonce_heads[line] = 1;
  endfunction

  function automatic int unsigned readonce_count(cz_line_t line);
    return readonce_heads.exists(line) ? readonce_heads[line] : 0;
  endfunction

  // Findings of the reset checker at the fabric's pins, which the cycle
  // loop hands to the reference model
  string reset_pin_errors[$];
  string reset_pin_covers[$];
  longint unsigned reset_pin_samples;

  // One core operation given to an L2 model
  class cz_tb_op;
    int                             id;
    cz_tb_op_e                      kind;
    cz_line_t                       line;
    bit                             done;
    longint unsigned                issue_cycle;
    longint unsigned                done_cycle;
    bit                             has_expect;
    cz_fill_e                       expect_fill;
    bit                             got_fill;
    cz_fill_e                       fill_kind;
    bit                             fill_err;
    cz_amo_e                        amo_op;
    bit                             amo_dw;
    logic            [OFFSET_W-1:0] offset;
    logic            [        63:0] operand;
    logic            [        63:0] amo_old;
    longint unsigned                req_cycle;
    longint unsigned                accept_cycle;
    longint unsigned                fill_valid_cycle;

    function new(int id, cz_tb_op_e kind, cz_line_t line);
      this.id   = id;
      this.kind = kind;
      this.line = line;
    endfunction
  endclass

  `include "cz_tb_cfg.svh"
  `include "cz_tb_memory.svh"
  `include "cz_tb_dir_ctl.svh"
  `include "cz_tb_ref.svh"
  `include "cz_tb_l2.svh"
  `include "cz_tb_axi_mem.svh"
  `include "cz_tb_dma.svh"
  `include "cz_tb_apb.svh"
  `include "cz_tb_paths.svh"
  `include "cz_tb_die_ctl.svh"
  `include "cz_tb_env.svh"
  `include "cz_tb_tests.svh"
  `include "cz_tb_tests_amo.svh"
  `include "cz_tb_tests_dma.svh"
  `include "cz_tb_tests_meet.svh"
endpackage

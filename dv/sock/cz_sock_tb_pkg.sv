// Two-socket testbench classes on top of the one-socket models
package cz_sock_tb_pkg;
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import cz_tb_pkg::*;

  typedef class cz_sock_side;
  typedef class cz_sock_env;

  // Bridge registers
  localparam logic [11:0] REG_SOCKET = 12'h080;
  localparam logic [11:0] REG_LINK_CTRL = 12'h084;
  localparam logic [11:0] REG_LINK_STATUS = 12'h088;
  localparam logic [11:0] REG_LINK_ERR = 12'h08c;

  // Cause bits of the bridge errors, and STATUS.SOCK_CFG_ERR
  localparam int unsigned CAUSE_LINK = 6;
  localparam int unsigned CAUSE_LINE_LOST = 7;
  localparam int unsigned CAUSE_CONFIG = 8;
  localparam int unsigned STATUS_SOCK_CFG_ERR = 6;
  localparam int unsigned CONFIG_SOCK = 20;
  localparam logic [31:0] IRQ_ALL = 32'h1ff;

  // What the link promises a remote request
  typedef enum int {
    EXPECT_OK,
    EXPECT_ERR,
    EXPECT_EITHER
  } cz_sock_expect_e;

  // Link phases as the testbench knows them
  typedef enum int {
    PHASE_UP,
    PHASE_DOWN,
    PHASE_MOVING
  } cz_sock_phase_e;

  `include "cz_sock_cfg.svh"
  `include "cz_sock_ref.svh"
  `include "cz_sock_l2.svh"
  `include "cz_sock_side.svh"
  `include "cz_sock_env.svh"
  `include "cz_sock_tests.svh"
endpackage

// Tile end of the configuration broadcast. It keeps the tile's copies of
// the remap table, the live mask and its own link record, and it logs the
// tile's errors for the readback bus. The units' error reports come in as a
// vector. The lowest-numbered source that reports in a cycle is recorded
// when no record is held, every report is counted and sets its cause, and
// a report that does not become the record sets the lost flag. At node K-1
// of a build with the bridge it also keeps LINK_CTRL, checks the remap table
// against two sockets and returns the link's status words.
module cz_cfg_rx #(
    parameter int unsigned K = 8,
    parameter int unsigned ERR_SOURCES = 4,
    parameter bit SOCK = 1'b0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input cz_pkg::cz_node_t    i_node,
    input cz_pkg::cz_cfg_bus_t i_cfg,

    // Configuration copies
    output logic                   [cz_pkg::MAX_NODES-1:0][cz_pkg::NODE_W-1:0] o_remap,
    output logic                   [cz_pkg::MAX_NODES-1:0]                     o_live,
    output cz_pkg::cz_tile_links_t                                             o_links,
    output logic                                                               o_inject_en,
    output logic                                                               o_wave_start,

    // Committed socket settings, with the home socket's address bit decoded
    output logic                                  o_two_sockets,
    output logic             [cz_pkg::NODE_W-1:0] o_sock_bit,
    output cz_pkg::cz_line_t                      o_sock_mask,

    // Bridge controls and checks, used at node K-1 only
    output logic                       o_link_enable,
    output logic                       o_link_err_clear,
    output logic                       o_sock_cfg_err,
    output logic                       o_cfg_err_valid,
    output cz_pkg::cz_err_rec_t        o_cfg_err,
    input  logic                [31:0] i_link_status,
    input  logic                [31:0] i_link_err,

    // Error reports of the tile's units, one-cycle pulses
    input logic                [ERR_SOURCES-1:0] i_err_valid,
    input cz_pkg::cz_err_rec_t [ERR_SOURCES-1:0] i_err,
    input logic                                  i_sbe,

    // Destinations this tile cannot reach
    input logic [cz_pkg::MAX_NODES-1:0] i_unreach,

    // Readback
    input  logic                      i_rb_valid,
    input  logic [cz_pkg::NODE_W-1:0] i_rb_node,
    input  logic [               3:0] i_rb_reg,
    output logic [              31:0] o_rb_data,
    output logic                      o_err_sum,
    output logic                      o_err_lost
);

  import cz_pkg::*;
  import cz_csr_pkg::*;

  localparam logic [MAX_NODES-1:0] REAL_MASK = cz_real_mask(K);
  localparam logic [MAX_NODES-1:0][NODE_W-1:0] REMAP_RESET = cz_remap_reset(K);
  localparam int unsigned LINK_REC_W = $bits(cz_tile_links_t);
  localparam logic [ERR_COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned NEW_W = $clog2(ERR_SOURCES + 1);
  localparam int unsigned SOCK_BIT_LINE_MIN = cz_sock_pkg::SOCK_BIT_MIN - OFFSET_W;

  // Configuration copies
  logic [MAX_NODES-1:0][NODE_W-1:0] remap_r;
  logic [MAX_NODES-1:0] live_r;
  cz_tile_links_t links_r;
  logic inject_r;
  cz_cause_t irq_en_r;
  logic two_sockets_r;
  logic [NODE_W-1:0] sock_bit_r;
  cz_line_t sock_mask_r;
  cz_line_t sock_mask_nxt;

  // Error log
  logic rec_valid_r;
  cz_err_rec_t rec_r;
  logic [ERR_COUNT_W-1:0] err_count_r;
  logic [ERR_COUNT_W-1:0] sbe_count_r;
  cz_cause_t cause_r;
  logic err_sum_r;
  logic lost;

  // Reports of this cycle
  logic err_any;
  logic [NEW_W-1:0] err_new;
  cz_err_rec_t err_first;
  logic [ERR_COUNT_W:0] err_count_sum;
  logic [ERR_COUNT_W-1:0] err_count_nxt;

  // Decoded commands
  logic cmd_ctrl;
  logic cmd_set;
  logic cmd_clear_cause;
  logic cmd_clear_err;
  cz_cause_t clear_mask;
  cz_cause_t new_cause;

  // Readback
  logic rb_selected;
  logic [31:0] rb_word;
  logic [31:0] rb_data_r;

  assign cmd_ctrl = i_cfg.valid && i_cfg.kind == CFG_CTRL;
  assign cmd_set = cmd_ctrl && i_cfg.index == CTRL_SET;
  assign cmd_clear_cause = cmd_ctrl && i_cfg.index == CTRL_CLEAR_CAUSE;
  assign cmd_clear_err = cmd_ctrl && i_cfg.index == CTRL_CLEAR_ERR &&
      (i_cfg.data[CTRL_CLEAR_ALL_BIT] || i_cfg.data[NODE_W-1:0] == i_node);
  assign clear_mask = cmd_clear_cause ? i_cfg.data[NUM_CAUSES-1:0] : '0;

  // Reports of this cycle: count, causes and the first by source number
  always_comb begin
    err_new   = '0;
    err_first = '0;
    new_cause = '0;
    for (int s = ERR_SOURCES - 1; s >= 0; s--) begin
      if (i_err_valid[s]) begin
        err_new   = err_new + NEW_W'(1);
        err_first = i_err[s];
        new_cause = new_cause | cz_cause_of(i_err[s].code);
      end
    end
    new_cause[CAUSE_DIR_SBE] = new_cause[CAUSE_DIR_SBE] || i_sbe;
  end

  assign err_any = |i_err_valid;

  // Saturating error count, restarted by a clear
  assign err_count_sum = (cmd_clear_err ? '0 : {1'b0, err_count_r}) + (ERR_COUNT_W + 1)'(err_new);
  assign err_count_nxt = err_count_sum[ERR_COUNT_W] ? COUNT_MAX : err_count_sum[ERR_COUNT_W-1:0];

  // Home socket's address bit as a one-hot line mask, zero with one socket
  always_comb begin
    sock_mask_nxt = '0;
    for (int unsigned b = SOCK_BIT_LINE_MIN; b < LINE_W; b++) begin
      if (32'(i_cfg.data[CFG_SOCK_BIT_LSB+:NODE_W]) == b + OFFSET_W) begin
        sock_mask_nxt[b] = i_cfg.data[CFG_TWO_SOCKETS_BIT];
      end
    end
  end

  // Tables and controls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remap_r <= REMAP_RESET;
      live_r <= REAL_MASK;
      links_r <= '{alive: 1'b1, default: '0};
      inject_r <= 1'b0;
      irq_en_r <= '0;
      two_sockets_r <= 1'b0;
      sock_bit_r <= NODE_W'(cz_sock_pkg::SOCK_BIT_RESET);
      sock_mask_r <= '0;
    end else if (i_cfg.valid) begin
      unique case (i_cfg.kind)
        CFG_REMAP: remap_r[i_cfg.index] <= i_cfg.data[NODE_W-1:0];
        CFG_LIVE:  live_r <= i_cfg.data;
        CFG_TILE: begin
          if (i_cfg.index == i_node) begin
            links_r <= i_cfg.data[LINK_REC_W-1:0];
            two_sockets_r <= i_cfg.data[CFG_TWO_SOCKETS_BIT];
            sock_bit_r <= i_cfg.data[CFG_SOCK_BIT_LSB+:NODE_W];
            sock_mask_r <= sock_mask_nxt;
          end
        end
        CFG_CTRL: begin
          if (cmd_set) begin
            inject_r <= i_cfg.data[CTRL_INJECT_BIT];
            irq_en_r <= i_cfg.data[CTRL_IRQ_EN_LSB+:NUM_CAUSES];
          end
        end
        default:   ;
      endcase
    end
  end

  assign o_remap = remap_r;
  assign o_live = live_r;
  assign o_links = links_r;
  assign o_inject_en = inject_r;
  assign o_two_sockets = two_sockets_r;
  assign o_sock_bit = sock_bit_r;
  assign o_sock_mask = sock_mask_r;

  // Bridge controls and the remap check of node K-1
  if (SOCK) begin : g_sock
    logic cmd_link;
    logic link_en_r;
    logic link_clear_r;
    logic remap_hit;
    logic hits_r;
    logic cfg_err_r;
    logic cfg_err_valid_r;
    cz_err_rec_t cfg_err_rec_r;

    assign cmd_link  = cmd_ctrl && i_cfg.index == CTRL_LINK;
    assign remap_hit = i_cfg.valid && i_cfg.kind == CFG_REMAP && i_cfg.data[NODE_W-1:0] == i_node;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        link_en_r <= 1'b0;
        link_clear_r <= 1'b0;
        hits_r <= 1'b0;
        cfg_err_r <= 1'b0;
        cfg_err_valid_r <= 1'b0;
      end else begin
        link_clear_r <= cmd_link && i_cfg.data[CTRL_LINK_CLEAR_BIT];
        if (cmd_link) begin
          link_en_r <= i_cfg.data[CTRL_LINK_ENABLE_BIT];
        end

        // The flag covers the whole table of a commit, so it is decided
        // when the live mask that ends the table arrives
        if (i_cfg.valid && i_cfg.kind == CFG_REMAP && i_cfg.index == '0) begin
          hits_r <= remap_hit;
        end else if (remap_hit) begin
          hits_r <= 1'b1;
        end
        if (i_cfg.valid && i_cfg.kind == CFG_LIVE) begin
          cfg_err_r <= hits_r && two_sockets_r;
        end

        cfg_err_valid_r <= remap_hit && two_sockets_r;
      end
    end

    // One ERR_CONFIG per offending entry, with its index as the line
    always_ff @(posedge i_clk) begin
      if (remap_hit) begin
        cfg_err_rec_r.code <= ERR_CONFIG;
        cfg_err_rec_r.msg  <= cz_msg_e'('0);
        cfg_err_rec_r.line <= LINE_W'(i_cfg.index);
      end
    end

    assign o_link_enable = link_en_r;
    assign o_link_err_clear = link_clear_r;
    assign o_sock_cfg_err = cfg_err_r;
    assign o_cfg_err_valid = cfg_err_valid_r;
    assign o_cfg_err = cfg_err_rec_r;
  end else begin : g_no_sock
    assign o_link_enable = 1'b0;
    assign o_link_err_clear = 1'b0;
    assign o_sock_cfg_err = 1'b0;
    assign o_cfg_err_valid = 1'b0;
    assign o_cfg_err = '0;
  end

  // Every tile decodes the same bus word, so all waves start in one cycle
  assign o_wave_start = cmd_set && i_cfg.data[CTRL_WAVE_BIT];

  // Error log
  // A clear and an error in the same cycle keep the error, which then
  // becomes the first record after the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_r <= '0;
      err_count_r <= '0;
      sbe_count_r <= '0;
      cause_r <= '0;
      err_sum_r <= 1'b0;
    end else begin
      cause_r   <= (cause_r & ~clear_mask) | new_cause;
      err_sum_r <= |(cause_r & irq_en_r);

      if (err_any && (cmd_clear_err || !rec_valid_r)) begin
        rec_valid_r <= 1'b1;
        rec_r <= err_first;
      end else if (cmd_clear_err) begin
        rec_valid_r <= 1'b0;
        rec_r <= '0;
      end

      err_count_r <= err_count_nxt;
      if (cmd_clear_err) begin
        sbe_count_r <= ERR_COUNT_W'(i_sbe);
      end else if (i_sbe && sbe_count_r != COUNT_MAX) begin
        sbe_count_r <= sbe_count_r + 1'b1;
      end
    end
  end

  // Every report after the first is one that the record does not hold
  assign lost = err_count_r > ERR_COUNT_W'(1);

  assign o_err_sum = err_sum_r;
  assign o_err_lost = lost;

  // Readback word
  assign rb_selected = i_rb_valid && (i_rb_reg == RB_CAUSE_ALL || i_rb_node == i_node);

  always_comb begin
    unique case (i_rb_reg)
      RB_ERR_INFO: begin
        rb_word = {err_count_r, 3'd0, rec_r.msg, rec_r.code, 2'd0, lost, rec_valid_r};
      end
      RB_ERR_LINE_LO: rb_word = rec_r.line[31:0];
      RB_ERR_LINE_HI: rb_word = 32'(rec_r.line[LINE_W-1:32]);
      RB_CAUSE, RB_CAUSE_ALL: rb_word = 32'(cause_r);
      RB_SBE_COUNT: rb_word = 32'(sbe_count_r);
      RB_UNREACH_LO: rb_word = i_unreach[31:0];
      RB_UNREACH_HI: rb_word = i_unreach[63:32];
      RB_LINK_STATUS: rb_word = SOCK ? i_link_status : '0;
      RB_LINK_ERR: rb_word = SOCK ? i_link_err : '0;
      default: rb_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_data_r <= '0;
    end else begin
      rb_data_r <= rb_selected ? rb_word : '0;
    end
  end

  assign o_rb_data = rb_data_r;

  a_rb_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !rb_selected |=> o_rb_data == '0);
  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err_code
    a_err_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_err_valid[s] |-> i_err[s].code != ERR_NONE && i_err[s].code <= ERR_CONFIG);
  end
  a_ctrl_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_ctrl |-> i_cfg.index <= CTRL_LINK);
  a_sock_mask_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      sock_mask_r
  ) && (sock_mask_r != '0) == two_sockets_r);
  a_live_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.valid && i_cfg.kind == CFG_LIVE |-> (i_cfg.data & ~REAL_MASK) == '0);
  a_count_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid_r == (err_count_r != '0));
  // verilog_format: off
  a_count_step : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !cmd_clear_err && err_count_r != COUNT_MAX |=>
      err_count_r == $past(err_count_r) + ERR_COUNT_W'($past(err_new)) ||
      err_count_r == COUNT_MAX);
  // verilog_format: on

endmodule

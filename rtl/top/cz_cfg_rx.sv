// Tile end of the configuration broadcast. It keeps the tile's copies of
// the remap table, the live mask and its own link record, and it logs the
// tile's errors for the readback bus. The units' error reports come in as a
// vector. The lowest-numbered source that reports in a cycle is recorded
// when no record is held, every report is counted and sets its cause, and
// a report that does not become the record sets the lost flag.
module cz_cfg_rx #(
    parameter int unsigned K = 8,
    parameter int unsigned ERR_SOURCES = 4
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

  // Configuration copies
  logic [MAX_NODES-1:0][NODE_W-1:0] remap_r;
  logic [MAX_NODES-1:0] live_r;
  cz_tile_links_t links_r;
  logic inject_r;
  cz_cause_t irq_en_r;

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

  // Tables and controls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remap_r  <= REMAP_RESET;
      live_r   <= REAL_MASK;
      links_r  <= '{alive: 1'b1, default: '0};
      inject_r <= 1'b0;
      irq_en_r <= '0;
    end else if (i_cfg.valid) begin
      unique case (i_cfg.kind)
        CFG_REMAP: remap_r[i_cfg.index] <= i_cfg.data[NODE_W-1:0];
        CFG_LIVE:  live_r <= i_cfg.data;
        CFG_TILE: begin
          if (i_cfg.index == i_node) begin
            links_r <= i_cfg.data[LINK_REC_W-1:0];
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rb_selected |=> o_rb_data == '0);
  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err_code
    a_err_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_err_valid[s] |-> i_err[s].code != ERR_NONE && i_err[s].code <= ERR_DMA);
  end
  a_ctrl_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_ctrl |-> i_cfg.index <= CTRL_CLEAR_ERR);
  a_live_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.valid && i_cfg.kind == CFG_LIVE |-> (i_cfg.data & ~REAL_MASK) == '0);
  a_count_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid_r == (err_count_r != '0));
  // verilog_format: off
  a_count_step : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !cmd_clear_err && err_count_r != COUNT_MAX |=>
      err_count_r == $past(err_count_r) + ERR_COUNT_W'($past(err_new)) ||
      err_count_r == COUNT_MAX);
  // verilog_format: on

endmodule

// Directory array of one home slice: DIR_SETS rows of 16 entries, split into
// two single-port banks by the low set bit so that a row write and a read
// of the other bank proceed in one cycle. After reset the init sweep writes
// every row as invalid (all zeros, which is a valid codeword) in both banks
// at once, and the array takes no access until it ends.
module cz_dir #(
    parameter int unsigned DIR_SETS = 512,
    parameter int unsigned ROW_W = 1088,
    // Proofs that start from a chosen directory leave the sweep out
    parameter bit INIT_SWEEP = 1'b1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic                        o_ready,
    input  logic                        i_rd_valid,
    input  logic [$clog2(DIR_SETS)-1:0] i_rd_set,
    output logic [           ROW_W-1:0] o_rd_row,
    input  logic                        i_wr_valid,
    input  logic [$clog2(DIR_SETS)-1:0] i_wr_set,
    input  logic [           ROW_W-1:0] i_wr_row
);

  localparam int unsigned SET_W = $clog2(DIR_SETS);
  localparam int unsigned BANK_DEPTH = DIR_SETS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  logic                   sweep_r;
  bank_addr_t             sweep_addr_r;
  logic                   rd_bank_r;
  logic       [      1:0] bank_en;
  logic       [      1:0] bank_we;
  bank_addr_t             bank_addr    [2];
  logic       [ROW_W-1:0] bank_wdata   [2];
  logic       [ROW_W-1:0] bank_rdata   [2];

  // Init sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= INIT_SWEEP;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == bank_addr_t'(BANK_DEPTH - 1)) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_ready = !sweep_r;

  // Bank ports
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic rd_here;
    logic wr_here;

    assign rd_here = i_rd_valid && i_rd_set[0] == 1'(b);
    assign wr_here = i_wr_valid && i_wr_set[0] == 1'(b);
    assign bank_en[b] = sweep_r || rd_here || wr_here;
    assign bank_we[b] = sweep_r || wr_here;
    assign bank_addr[b] = sweep_r ? sweep_addr_r
        : wr_here ? i_wr_set[SET_W-1:1] : i_rd_set[SET_W-1:1];
    assign bank_wdata[b] = sweep_r ? '0 : i_wr_row;

    cz_ram_sp #(
        .WIDTH(ROW_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Read data of the bank read last cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bank_r <= 1'b0;
    end else if (i_rd_valid) begin
      rd_bank_r <= i_rd_set[0];
    end
  end

  assign o_rd_row = bank_rdata[rd_bank_r];

  // Port rules
  a_no_access_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_rd_valid && !i_wr_valid);
  a_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && i_wr_valid |-> i_rd_set[0] != i_wr_set[0]);

  if (DIR_SETS < 4 || (DIR_SETS & (DIR_SETS - 1)) != 0) begin : g_size_check
    $error("cz_dir: DIR_SETS must be a power of two of at least 4");
  end

endmodule

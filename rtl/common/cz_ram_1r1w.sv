// Two-port RAM wrapper, one read and one write a cycle, read data the next
// cycle and held until the next read. A read of the address being written
// returns the old word. An array of up to FLOP_MAX_BITS stays in
// flip-flops. A larger one is built from the PDK's register-file macros in
// columns of 64 bits: fakeregfile_64x64 for up to 64 words, else rows of
// fakeregfile_128x64.
module cz_ram_1r1w #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end
  end else begin : g_macros
    localparam int unsigned MACRO_W = 64;
    localparam bit SHALLOW = DEPTH <= 64;
    localparam int unsigned MACRO_DEPTH = SHALLOW ? 64 : 128;
    localparam int unsigned MACRO_ADDR_W = SHALLOW ? 6 : 7;
    localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] rdata_pad;

    // Padding bits above WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split: word within a macro, then the row of macros. The row
    // of the last read selects the held read data.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_r;

      assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
      assign read_row = i_raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = i_waddr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_row_r <= read_row;
        end
      end

      assign rdata_sel = rdata_pad[read_row_r];
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(i_raddr);
      assign macro_waddr = MACRO_ADDR_W'(i_waddr);
      assign read_row = '0;
      assign write_row = '0;
      assign rdata_sel = rdata_pad[0];
    end

    assign wdata_pad = PAD_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = i_re && read_row == ROW_W'(r);
      assign row_we = i_we && write_row == ROW_W'(r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (SHALLOW) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_pad[r][c*MACRO_W+:MACRO_W]),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ('1)
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_pad[r][c*MACRO_W+:MACRO_W]),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ('1)
          );
        end
      end
    end

    assign o_rdata = rdata_sel[WIDTH-1:0];

    a_raddr_range :
    assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH);
    a_waddr_range :
    assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH);
  end

endmodule

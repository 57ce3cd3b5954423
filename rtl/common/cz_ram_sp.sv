// Single-port RAM wrapper, one read or one write a cycle, read data the next
// cycle, whole-word writes. Large arrays map onto the kit's single-port
// macros in the layout build; this body is the simulation and synthesis model.
module cz_ram_sp #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [WIDTH-1:0]         i_wdata,
    output logic [WIDTH-1:0]         o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

endmodule

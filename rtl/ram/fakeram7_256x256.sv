// Simulation model of the PDK's fakeram7_256x256 macro: single port, 256 words of
// 256 bits, read data the cycle after a read, held until the next read. The
// module and pin names are the macro's own, so synthesis and layout put the
// macro in its place.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_r[256];

  // The array is written by a plain always block, because the RAM
  // wrapper's testbench backdoor also writes it
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end
  end

endmodule

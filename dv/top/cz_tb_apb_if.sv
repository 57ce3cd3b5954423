// APB3 configuration port
interface cz_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !pready);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready));
  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));
endinterface

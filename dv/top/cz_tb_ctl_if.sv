// Clock and reset of the top-level testbench
interface cz_tb_ctl_if (
    input logic clk
);
  logic rst_n;
  logic sock_tx_valid;
endinterface

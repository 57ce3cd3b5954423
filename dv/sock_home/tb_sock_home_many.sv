// Proxy home testbench with 56 agents, for the tracker count.
module tb_sock_home_many;
  tb_sock_home_env #(
      .DIR_SETS(64),
      .AGENTS  (56)
  ) u_env ();
endmodule

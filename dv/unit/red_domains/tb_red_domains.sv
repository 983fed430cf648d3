// The reduction testbench with random traffic spread over all eight domains.
module tb_red_domains;

  tb_red #(
      .RANDOM_DOMAINS(8)
  ) u_tb ();

endmodule

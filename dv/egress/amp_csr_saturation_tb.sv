// Register block testbench with narrow reject counters, so saturation is reached.
`timescale 1ns / 1ps

module amp_csr_saturation_tb;

  amp_csr_tb #(.CounterWidth(6)) u_tb ();

endmodule

// Solver testbench on the reduced build
module tb_solve_reduced;

  tb_solve u_tb ();

endmodule

// Equalizer testbench on the layout build
module tb_eq_layout;

  tb_eq u_tb ();

endmodule

// The RAM wrapper test run on the macro-mapped form of the wrappers.
module tb_ram_macros;
  tb_ram u_tb_ram ();
endmodule

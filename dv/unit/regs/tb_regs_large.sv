// Top of the register testbench, large build
module tb_regs_large;
  tb_regs #(.Large(1'b1)) tb ();
endmodule

// Top of the register testbench, small build
module tb_regs_small;
  tb_regs #(.Large(1'b0)) tb ();
endmodule

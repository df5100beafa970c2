// RAM wrapper testbench: flop and macro shapes of both wrappers under random traffic
module tb_ram;

  localparam int unsigned Checkers = 4;

  logic clk = 1'b0;
  logic [Checkers-1:0] done;
  int unsigned checks[Checkers];
  int unsigned errors[Checkers];
  int unsigned total_checks;
  int unsigned total_errors;

  always #5 clk = ~clk;

  // 300x40 takes five rows of macros in the one-port wrapper and three in the two-port one
  tb_ram_sp #(
      .Depth(300),
      .Width(40)
  ) u_sp_macros (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_ram_sp #(
      .Depth(48),
      .Width(20)
  ) u_sp_flops (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_ram_1r1w #(
      .Depth(300),
      .Width(40)
  ) u_1r1w_macros (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  tb_ram_1r1w #(
      .Depth(40),
      .Width(24)
  ) u_1r1w_flops (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  initial begin
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int k = 0; k < Checkers; k++) begin
      total_checks += checks[k];
      total_errors += errors[k];
      if (checks[k] < 1000) begin
        $display("tb_ram: checker %0d made only %0d checks", k, checks[k]);
        total_errors++;
      end
    end
    $display("tb_ram: %0d reads checked, %0d errors", total_checks, total_errors);
    if (total_errors != 0) $error("tb_ram: FAIL");
    else $display("tb_ram: PASS");
    $finish;
  end

  initial begin
    #1ms;
    $error("tb_ram: watchdog");
    $finish;
  end

endmodule

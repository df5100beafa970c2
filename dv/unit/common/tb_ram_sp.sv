// Random traffic on one tme_ram_sp against an array model
module tb_ram_sp #(
    parameter int unsigned Depth  = 64,
    parameter int unsigned Width  = 32,
    parameter int unsigned Cycles = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic                       en;
  logic                       we;
  logic        [AddrBits-1:0] addr;
  logic        [   Width-1:0] wdata;
  logic        [   Width-1:0] rdata;

  logic        [   Width-1:0] model     [Depth];
  bit                         written   [Depth];
  bit                         pending;
  logic        [   Width-1:0] expected;
  int unsigned                read_addr;

  tme_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i  (clk),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int b = 0; b < Width; b += 32) word = {word, $urandom()};
    return word;
  endfunction

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    pending = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    for (int n = 0; n < Depth + Cycles; n++) begin
      @(negedge clk);

      // Read data of the previous cycle
      if (pending) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10)
            $display(
                "tb_ram_sp %0dx%0d: address %0d read %h, expected %h",
                Depth,
                Width,
                read_addr,
                rdata,
                expected
            );
        end
      end

      // Every address is written once first. Later writes with en_i low must change nothing.
      addr  = AddrBits'(n < Depth ? n : $urandom_range(0, Depth - 1));
      wdata = random_word();
      if (n < Depth) begin
        en = 1'b1;
        we = 1'b1;
      end else begin
        en = $urandom_range(0, 9) < 7;
        we = $urandom_range(0, 9) < 4;
      end

      pending   = en && !we && written[addr];
      expected  = model[addr];
      read_addr = addr;
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end

    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule

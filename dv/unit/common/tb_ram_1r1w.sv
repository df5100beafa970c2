// Random traffic on one tme_ram_1r1w against an array model
module tb_ram_1r1w #(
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

  logic                       wr_en;
  logic        [AddrBits-1:0] wr_addr;
  logic        [   Width-1:0] wr_data;
  logic                       rd_en;
  logic        [AddrBits-1:0] rd_addr;
  logic        [   Width-1:0] rd_data;

  logic        [   Width-1:0] model     [Depth];
  bit                         written   [Depth];
  bit                         pending;
  logic        [   Width-1:0] expected;
  int unsigned                read_addr;

  tme_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i    (clk),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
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
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;

    for (int n = 0; n < Depth + Cycles; n++) begin
      @(negedge clk);

      // Read data of the previous cycle
      if (pending) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 10)
            $display(
                "tb_ram_1r1w %0dx%0d: address %0d read %h, expected %h",
                Depth,
                Width,
                read_addr,
                rd_data,
                expected
            );
        end
      end

      // Every address is written once first, then reads and writes meet at random, never on
      // one address because the wrapper does not allow it
      wr_addr = AddrBits'(n < Depth ? n : $urandom_range(0, Depth - 1));
      wr_data = random_word();
      wr_en   = n < Depth || $urandom_range(0, 9) < 5;
      rd_addr = AddrBits'($urandom_range(0, Depth - 1));
      rd_en   = n >= Depth && $urandom_range(0, 9) < 6;
      if (wr_en && rd_addr == wr_addr) rd_addr = AddrBits'((rd_addr + 1) % Depth);

      pending   = rd_en && written[rd_addr];
      expected  = model[rd_addr];
      read_addr = rd_addr;
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule

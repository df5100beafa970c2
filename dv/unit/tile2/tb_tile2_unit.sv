// Unit testbench of tme_tile2 over two stub engines
module tb_tile2_unit;
  import tme_pkg::*;
  import tb_tile2_pkg::*;

  localparam int Engines = 2;
  localparam int Words = 1024;
  localparam int PoolWords = 8;
  localparam int Accesses = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  apb_tile2_req_t req = '0;
  apb_rsp_t rsp;
  axi256_req_t [Engines-1:0] axi_req;
  axi256_rsp_t [Engines-1:0] axi_rsp = '0;
  rec_req_t [Engines-1:0] rec_req;
  rec_rsp_t [Engines-1:0] rec_rsp = '0;
  logic irq;

  always #5 clk = ~clk;

  tme_tile2 dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(req),
      .apb_rsp_o(rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .rec_req_o(rec_req),
      .rec_rsp_i(rec_rsp),
      .irq_o    (irq)
  );

  // Test state
  int errors = 0;
  int checks = 0;
  int stub_of[Engines] = '{0, 1};
  stub_control_t control[Engines];
  logic [31:0] model[Engines][Words];
  logic [9:0] pool[PoolWords];
  int error_answers = 0;
  int wait_answers = 0;
  int switches = 0;
  int last_engine = -1;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_tile2_unit: %s", what);
    end
  endtask

  // Stub access
  function automatic stub_status_t stub_status(input int stub);
    return stub == 0 ? dut.g_engine[0].u_engine.status : dut.g_engine[1].u_engine.status;
  endfunction

  function automatic stub_status_t engine_status(input int engine);
    return stub_status(stub_of[engine]);
  endfunction

  task automatic apply_control();
    dut.g_engine[0].u_engine.control = control[stub_of[0] == 0 ? 0 : 1];
    dut.g_engine[1].u_engine.control = control[stub_of[0] == 0 ? 1 : 0];
  endtask

  task automatic set_waits(input int engine, input int low, input int high, input int percent);
    control[engine].waits_min = 8'(low);
    control[engine].waits_max = 8'(high);
    control[engine].error_percent = 7'(percent);
    apply_control();
  endtask

  function automatic logic [2047:0] random_bits();
    logic [2047:0] bits;
    for (int w = 0; w < 64; w++) bits[32*w+:32] = $urandom();
    return bits;
  endfunction

  function automatic void reset_model();
    for (int e = 0; e < Engines; e++) for (int w = 0; w < Words; w++) model[e][w] = '0;
  endfunction

  // APB master: drives at the falling edge, samples at the rising edge and returns just after
  // it, so that the next call starts its setup phase in the following cycle. With release set, the
  // setup phase starts at once and reset is released in the same cycle.
  task automatic apb(input logic [12:0] addr, input bit write, input logic [31:0] wdata,
                     input bit release_reset = 1'b0);
    int engine;
    int other;
    int waits;
    logic [3:0] strb;
    logic [2:0] prot;
    logic [31:0] rdata;
    logic slverr;
    stub_status_t earlier;
    stub_status_t other_earlier;
    stub_status_t later;
    stub_status_t other_later;
    string name;

    engine = int'(addr[12]);
    other = 1 - engine;
    strb = write ? 4'($urandom()) : 4'h0;
    prot = 3'($urandom());
    name = $sformatf("%s 0x%04x", write ? "write" : "read", addr);

    if (release_reset) rst_n = 1'b1;
    else @(negedge clk);
    earlier = engine_status(engine);
    other_earlier = engine_status(other);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.paddr = addr;
    req.pwrite = write;
    req.pwdata = wdata;
    req.pstrb = strb;
    req.pprot = prot;
    @(negedge clk);
    req.penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (rsp.pready) break;
      waits++;
      if (waits > 300) break;
    end
    rdata  = rsp.prdata;
    slverr = rsp.pslverr;
    #1;
    req.psel = 1'b0;
    req.penable = 1'b0;
    later = engine_status(engine);
    other_later = engine_status(other);

    // The addressed engine saw this access alone, for its setup, waits and last cycle
    check(waits <= 300, $sformatf("%s never ends", name));
    check(later.accesses == earlier.accesses + 1, $sformatf(
          "%s completes %0d accesses at engine %0d", name, later.accesses - earlier.accesses, engine));
    check(later.psel_cycles == earlier.psel_cycles + 32'(2 + waits), $sformatf(
          "%s: engine %0d sees PSEL for %0d cycles, expected %0d", name, engine,
          later.psel_cycles - earlier.psel_cycles, 2 + waits));
    check(other_later.psel_cycles == other_earlier.psel_cycles && other_later.accesses ==
          other_earlier.accesses, $sformatf("%s: engine %0d sees PSEL", name, other));
    check(later.last.paddr == addr[11:0] && later.last.pwrite == write &&
          later.last.pstrb == strb && later.last.pprot == prot &&
          (!write || later.last.pwdata == wdata), $sformatf(
          "%s arrives at engine %0d as %p", name, engine, later.last));

    // Response of the addressed engine
    check(32'(waits) == 32'(later.last.waits) && waits >= int'(control[engine].waits_min) &&
          waits <= int'(control[engine].waits_max), $sformatf(
          "%s ends after %0d wait states, engine %0d gave %0d", name, waits, engine,
          later.last.waits));
    check(slverr == later.last.pslverr, $sformatf(
          "%s answers PSLVERR %0d, engine %0d gave %0d", name, slverr, engine, later.last.pslverr));
    if (!write) begin
      check(rdata == (slverr ? 32'h0 : model[engine][addr[11:2]]), $sformatf(
            "%s reads 0x%08x, expected 0x%08x", name, rdata,
            slverr ? 32'h0 : model[engine][addr[11:2]]));
    end else if (!slverr) begin
      for (int b = 0; b < 4; b++)
        if (strb[b]) model[engine][addr[11:2]][8*b+:8] = wdata[8*b+:8];
    end

    if (slverr) error_answers++;
    if (waits > 0) wait_answers++;
    if (last_engine >= 0 && last_engine != engine) switches++;
    last_engine = engine;
  endtask

  task automatic random_access(input int engine);
    logic [12:0] addr;
    addr = {1'(engine), $urandom_range(0, 9) < 8 ? pool[$urandom_range(0, PoolWords - 1)] :
            10'($urandom()), 2'($urandom())};
    apb(addr, 1'($urandom()), $urandom());
  endtask

  // AXI and record ports. Engine e is the one on AXI port e, so we find the stub behind each port
  // here, and the later tests reach each engine's stub through that map.
  task automatic test_pass_through();
    logic [2047:0] bits;
    axi256_rsp_t marker;
    int found;

    bits = random_bits();
    marker = bits[$bits(axi256_rsp_t)-1:0];
    @(negedge clk);
    axi_rsp[0] = marker;
    axi_rsp[1] = ~marker;
    #1;
    found = stub_status(0).axi == marker ? 0 : stub_status(1).axi == marker ? 1 : -1;
    check(found >= 0, "AXI responses of port 0 reach no engine");
    if (found >= 0) begin
      stub_of[0] = found;
      stub_of[1] = 1 - found;
    end
    check(stub_status(stub_of[1]).axi == ~marker, "AXI responses of port 1 reach no engine");

    for (int n = 0; n < 50; n++) begin
      @(negedge clk);
      for (int e = 0; e < Engines; e++) begin
        bits = random_bits();
        control[e].axi = bits[$bits(axi256_req_t)-1:0];
        bits = random_bits();
        control[e].rec = bits[$bits(rec_req_t)-1:0];
        bits = random_bits();
        axi_rsp[e] = bits[$bits(axi256_rsp_t)-1:0];
        rec_rsp[e] = rec_rsp_t'($urandom_range(0, 1));
      end
      apply_control();
      #1;
      for (int e = 0; e < Engines; e++) begin
        check(axi_req[e] == control[e].axi, $sformatf("AXI request of engine %0d", e));
        check(rec_req[e] == control[e].rec, $sformatf("record stream of engine %0d", e));
        check(engine_status(e).axi == axi_rsp[e], $sformatf("AXI response to engine %0d", e));
        check(engine_status(e).rec == rec_rsp[e], $sformatf("TREADY of engine %0d", e));
      end
    end
  endtask

  // Random traffic on both windows, then runs that alternate windows with no idle cycle
  task automatic test_random_traffic();
    for (int p = 0; p < PoolWords; p++) pool[p] = 10'($urandom());
    for (int n = 0; n < Accesses; n++) begin
      if (n % 100 == 0)
        for (int e = 0; e < Engines; e++) begin
          int low = $urandom_range(0, 2);
          set_waits(e, low, low + $urandom_range(0, 3), $urandom_range(10, 40));
        end
      random_access($urandom_range(0, 1));
      if ($urandom_range(0, 1) != 0) repeat ($urandom_range(1, 3)) @(negedge clk);
    end

    for (int e = 0; e < Engines; e++) set_waits(e, 0, 2, 25);
    for (int n = 0; n < 200; n++) begin
      if (n % 50 == 0) set_waits(n / 50 % 2, 0, 0, 25);
      random_access(n % 2);
    end
  endtask

  // Every pool word of both windows reads back as written
  task automatic test_read_back();
    for (int e = 0; e < Engines; e++) set_waits(e, 0, 1, 0);
    for (int e = 0; e < Engines; e++)
      for (int p = 0; p < PoolWords; p++) apb({1'(e), pool[p], 2'b00}, 1'b0, '0);
  endtask

  // Reset in the wait states of an access to one window, then a read of each window with its
  // setup phase in the first cycle after reset. The window not read answers at once with
  // PSLVERR, so that a response taken from it shows.
  task automatic test_reset();
    for (int engine = 0; engine < Engines; engine++) begin
      for (int first = 0; first < Engines; first++) begin
        set_waits(engine, 6, 6, 0);
        set_waits(1 - engine, 0, 0, 0);
        apb({1'(engine), pool[0], 2'b00}, 1'b1, 32'hA5A5_0000 | 32'(engine));
        @(negedge clk);
        req.psel = 1'b1;
        req.penable = 1'b0;
        req.paddr = {1'(engine), pool[1], 2'b00};
        req.pwrite = 1'b1;
        req.pwdata = $urandom();
        req.pstrb = 4'hF;
        @(negedge clk);
        req.penable = 1'b1;
        repeat (3) begin
          @(negedge clk);
          check(!rsp.pready, $sformatf("engine %0d ends an access before its wait states", engine));
        end
        rst_n = 1'b0;
        req = '0;
        reset_model();
        repeat (3) begin
          @(negedge clk);
          check(!rsp.pready, "PREADY high in reset");
        end

        set_waits(first, 2, 2, 0);
        set_waits(1 - first, 0, 0, 100);
        apb({1'(first), pool[1], 2'b00}, 1'b0, '0, 1'b1);
        apb({1'(engine), pool[0], 2'b00}, 1'b0, '0);
      end
    end
  endtask

  // The interrupt line for every pair of engine interrupts, from every other pair
  task automatic test_irq();
    for (int from = 0; from < 4; from++) begin
      for (int to = 0; to < 4; to++) begin
        foreach (control[e]) control[e].irq = from[e];
        @(negedge clk);
        apply_control();
        #1;
        check(irq == (from != 0), $sformatf("irq_o %0d with engine interrupts %02b", irq, from[1:0]));
        foreach (control[e]) control[e].irq = to[e];
        apply_control();
        #1;
        check(irq == (to != 0), $sformatf("irq_o %0d with engine interrupts %02b", irq, to[1:0]));
      end
    end
    foreach (control[e]) control[e].irq = 1'b0;
    apply_control();
  endtask

  initial begin
    foreach (control[e]) control[e] = '0;
    reset_model();
    repeat (3) @(negedge clk);
    check(!rsp.pready && !irq, "PREADY or irq_o high in reset");
    rst_n = 1'b1;

    test_pass_through();
    test_random_traffic();
    test_read_back();
    test_reset();
    test_irq();

    check(error_answers > 0 && wait_answers > 0 && switches > 0, $sformatf(
          "traffic too narrow: %0d PSLVERR, %0d with waits, %0d switches", error_answers,
          wait_answers, switches));
    $display("tb_tile2_unit: %0d checks, %0d errors, %0d PSLVERR, %0d with waits, %0d switches",
             checks, errors, error_answers, wait_answers, switches);
    if (errors != 0) $error("tb_tile2_unit: FAILED");
    $finish;
  end

  initial begin
    #10ms;
    $error("tb_tile2_unit: timeout");
    $finish;
  end

endmodule

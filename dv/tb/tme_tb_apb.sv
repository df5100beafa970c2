// APB4 requester; every write is mirrored to the reference model
module tme_tb_apb
  import tme_pkg::*;
  import tme_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);

  int unsigned errors;
  bit mirror = 1;
  semaphore bus = new(1);

  initial apb_req_o = '0;

  // Setup phase in the cycle after the call's first edge, access phase in the next
  task automatic access (input bit write, input int unsigned addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit slverr);
    bus.get();
    @(posedge clk_i);
    apb_req_o <= '{
        paddr: ApbAddrBits'(addr),
        pprot: 3'b000,
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        pwdata: wdata,
        pstrb: write ? 4'hF : 4'h0
    };
    @(posedge clk_i);
    apb_req_o.penable <= 1'b1;
    do begin
      @(posedge clk_i);
    end while (!apb_rsp_i.pready);
    rdata  = apb_rsp_i.prdata;
    slverr = apb_rsp_i.pslverr;
    apb_req_o <= '0;
    bus.put();
  endtask

  // Write; expect_err says whether PSLVERR is the right answer
  task automatic write(input int unsigned addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] unused;
    bit slverr;
    access (1, addr, data, unused, slverr);
    if (mirror) begin
      tme_model_apb_write(addr, data);
      if (slverr) tme_model_apb_refused();
    end
    if (slverr != expect_err) begin
      $error("APB write 0x%03h = 0x%08h: PSLVERR expected %0b seen %0b", addr, data, expect_err,
             slverr);
      errors++;
    end
  endtask

  task automatic read(input int unsigned addr, output logic [31:0] data, input bit expect_err = 0);
    bit slverr;
    access (0, addr, '0, data, slverr);
    if (slverr != expect_err) begin
      $error("APB read 0x%03h: PSLVERR expected %0b seen %0b", addr, expect_err, slverr);
      errors++;
    end
  endtask

  task automatic read_check(input int unsigned addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      $error("APB read 0x%03h: expected 0x%08h seen 0x%08h (mask 0x%08h)", addr, expected, data,
             mask);
      errors++;
    end
  endtask

  // Abandon a transfer cut off by reset
  task automatic abandon();
    apb_req_o <= '0;
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni && apb_rsp_i.pready) $error("APB: PREADY high in reset");
  end

  a_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_o.psel && apb_req_o.penable |-> apb_rsp_i.pready)
  else $error("APB: wait state in an access phase");

endmodule

// APB4 requester serving the tests' requests one at a time
module tme_tb_apb
  import tme_pkg::*;
  import tme_tb_pkg::*;
#(
    parameter type apb_req_t = tme_pkg::apb_req_t,
    parameter type apb_rsp_t = tme_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);

  // Rising edges counted as the testbench top counts them
  longint edge_count = 1;

  always @(posedge clk_i) edge_count <= edge_count + 1;

  // Setup phase in the cycle after the edge that follows the request, access phase next
  initial begin
    apb_req_o = '0;
    forever begin
      tme_apb_request request;
      bench.apb.get(request);
      @(posedge clk_i);
      // The address takes as many bits as the slave decodes
      apb_req_o.paddr   <= request.addr;
      apb_req_o.pprot   <= 3'b000;
      apb_req_o.psel    <= 1'b1;
      apb_req_o.penable <= 1'b0;
      apb_req_o.pwrite  <= request.write;
      apb_req_o.pwdata  <= request.wdata;
      apb_req_o.pstrb   <= request.write ? 4'hF : 4'h0;
      @(posedge clk_i);
      apb_req_o.penable <= 1'b1;
      do begin
        @(posedge clk_i);
      end while (!apb_rsp_i.pready);
      request.rdata  = apb_rsp_i.prdata;
      request.slverr = apb_rsp_i.pslverr;
      request.cycle  = edge_count;
      request.done   = 1;
      apb_req_o <= '0;
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni && apb_rsp_i.pready) $error("APB: PREADY high in reset");
  end

  a_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_o.psel && apb_req_o.penable |-> apb_rsp_i.pready)
  else $error("APB: wait state in an access phase");

endmodule

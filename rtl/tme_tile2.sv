// Two tile-build engines behind one APB slave
//
// Each engine searches one tile of a picture on its own AXI master and record stream. The APB
// address bit above the engine's map picks the engine, and only that engine sees PSEL. The
// response comes from the engine picked in the setup phase, which we keep in a flop so that no APB
// output depends on an APB input in the same cycle. The engines share nothing else but the clock,
// the reset and the interrupt line.
module tme_tile2
  import tme_pkg::*;
#(
    parameter type apb_req_t = tme_pkg::apb_tile2_req_t,
    parameter type apb_rsp_t = tme_pkg::apb_rsp_t,
    localparam int unsigned Engines = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  apb_req_t                           apb_req_i,
    output apb_rsp_t                           apb_rsp_o,
    output tme_pkg::axi256_req_t [Engines-1:0] axi_req_o,
    input  tme_pkg::axi256_rsp_t [Engines-1:0] axi_rsp_i,
    output tme_pkg::rec_req_t    [Engines-1:0] rec_req_o,
    input  tme_pkg::rec_rsp_t    [Engines-1:0] rec_rsp_i,
    output logic                               irq_o
);

  localparam int unsigned EngineBits = $clog2(Engines);
  localparam int unsigned EngineAddrBits = ApbAddrBits;

  logic              [EngineBits-1:0] engine_sel;
  logic              [EngineBits-1:0] engine_sel_q;
  logic              [   Engines-1:0] engine_psel;
  tme_pkg::apb_req_t [   Engines-1:0] engine_apb_req;
  tme_pkg::apb_rsp_t [   Engines-1:0] engine_apb_rsp;
  logic              [   Engines-1:0] engine_irq;

  // Address decode
  assign engine_sel = apb_req_i.paddr[EngineAddrBits+:EngineBits];

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      engine_psel[engine] = apb_req_i.psel && (engine_sel == EngineBits'(engine));
      engine_apb_req[engine].paddr = apb_req_i.paddr[EngineAddrBits-1:0];
      engine_apb_req[engine].pprot = apb_req_i.pprot;
      engine_apb_req[engine].psel = engine_psel[engine];
      engine_apb_req[engine].penable = apb_req_i.penable;
      engine_apb_req[engine].pwrite = apb_req_i.pwrite;
      engine_apb_req[engine].pwdata = apb_req_i.pwdata;
      engine_apb_req[engine].pstrb = apb_req_i.pstrb;
    end
  end

  // Response select, taken whenever PSEL is high. PADDR holds from the setup phase to the end of
  // the access, so the flop names the accessed engine in every access phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_sel_q <= '0;
    end else if (apb_req_i.psel) begin
      engine_sel_q <= engine_sel;
    end
  end

  assign apb_rsp_o = engine_apb_rsp[engine_sel_q];

  // Engines. We take them through the tile build's wrapper, since the linter reports the units'
  // function arguments as hiding signals of tme_top when tme_top is placed here directly.
  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    tme_top_tile u_engine (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .apb_req_i(engine_apb_req[engine]),
        .apb_rsp_o(engine_apb_rsp[engine]),
        .axi_req_o(axi_req_o[engine]),
        .axi_rsp_i(axi_rsp_i[engine]),
        .rec_req_o(rec_req_o[engine]),
        .rec_rsp_i(rec_rsp_i[engine]),
        .irq_o    (engine_irq[engine])
    );
  end

  assign irq_o = |engine_irq;

`ifndef SYNTHESIS
  // Assertions
  logic apb_setup;
  logic apb_access;
  logic apb_wait;
  logic apb_continues;
  apb_req_t apb_request;

  assign apb_setup = apb_req_i.psel && !apb_req_i.penable;
  assign apb_access = apb_req_i.psel && apb_req_i.penable;
  assign apb_wait = apb_access && !apb_rsp_o.pready;
  assign apb_continues = apb_setup || apb_wait;

  // The request without its phase, which must hold from the setup phase to the end of the access
  always_comb begin
    apb_request = apb_req_i;
    apb_request.psel = 1'b0;
    apb_request.penable = 1'b0;
  end

  // Decode, as each engine sees it
  for (genvar engine = 0; engine < Engines; engine++) begin : g_decode_check
    a_psel_addressed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     g_engine[engine].u_engine.apb_req_i.psel == (apb_req_i.psel &&
                         apb_req_i.paddr[EngineAddrBits+:EngineBits] == EngineBits'(engine)))
    else $error("tme_tile2: engine %0d sees PSEL of another window", engine);

    a_irq_engine :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     g_engine[engine].u_engine.irq_o |-> irq_o)
    else $error("tme_tile2: interrupt of engine %0d does not reach the line", engine);
  end

  a_response_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_access |-> apb_rsp_o == engine_apb_rsp[engine_sel])
  else $error("tme_tile2: the response does not come from the addressed engine");

  // Outer port protocol
  a_penable_needs_psel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("tme_tile2: PENABLE without PSEL");

  a_access_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_continues |=> apb_access)
  else $error("tme_tile2: a transfer ends before PREADY");

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_continues |=> $stable(apb_request))
  else $error("tme_tile2: the request changes during its transfer");

  // Reset
  a_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !apb_rsp_o.pready)
  else $error("tme_tile2: PREADY high in reset");

  a_irq_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !irq_o)
  else $error("tme_tile2: interrupt high in reset");
`endif

endmodule

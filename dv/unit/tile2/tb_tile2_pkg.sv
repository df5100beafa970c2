// Types shared by the tme_tile2 unit testbench and its engine stubs
package tb_tile2_pkg;
  import tme_pkg::*;

  // What the testbench asks of one stub
  typedef struct packed {
    logic        irq;
    logic [7:0]  waits_min;
    logic [7:0]  waits_max;
    logic [6:0]  error_percent;
    axi256_req_t axi;
    rec_req_t    rec;
  } stub_control_t;

  // The last access that a stub completed, as it saw it
  typedef struct packed {
    logic [ApbAddrBits-1:0] paddr;
    logic [2:0]             pprot;
    logic                   pwrite;
    logic [31:0]            pwdata;
    logic [3:0]             pstrb;
    logic                   pslverr;
    logic [7:0]             waits;
  } stub_access_t;

  typedef struct packed {
    logic [31:0]  psel_cycles;
    logic [31:0]  accesses;
    stub_access_t last;
    axi256_rsp_t  axi;
    rec_rsp_t     rec;
  } stub_status_t;

endpackage

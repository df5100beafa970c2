// Engine count and APB request of the two-engine tile block
package tme_tile2_pkg;

  localparam int unsigned Engines = 2;
  localparam int unsigned EngineBits = $clog2(Engines);
  localparam int unsigned BlockAddrBits = tme_pkg::ApbAddrBits + EngineBits;

  // APB4 with one window of the engine's map per engine
  typedef struct packed {
    logic [BlockAddrBits-1:0] paddr;
    logic [2:0]               pprot;
    logic                     psel;
    logic                     penable;
    logic                     pwrite;
    logic [31:0]              pwdata;
    logic [3:0]               pstrb;
  } apb_req_t;

endpackage

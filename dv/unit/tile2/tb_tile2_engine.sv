// Stub of the tile-build engine for the tme_tile2 unit testbench
module tme_top_tile (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  tme_pkg::apb_req_t    apb_req_i,
    output tme_pkg::apb_rsp_t    apb_rsp_o,
    output tme_pkg::axi256_req_t axi_req_o,
    input  tme_pkg::axi256_rsp_t axi_rsp_i,
    output tme_pkg::rec_req_t    rec_req_o,
    input  tme_pkg::rec_rsp_t    rec_rsp_i,
    output logic                 irq_o
);
  import tb_tile2_pkg::*;

  stub_control_t control = '0;
  stub_status_t status;

  logic [31:0] registers[1024];
  logic [7:0] waits_left;
  logic [7:0] waits_given;
  logic error_drawn;
  logic [$bits(tme_pkg::apb_rsp_t)-1:0] noise;
  logic [31:0] psel_cycles = '0;
  logic [31:0] accesses = '0;
  stub_access_t last = '0;

  logic access;
  logic done;
  logic [9:0] word;
  logic [31:0] write_mask;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign done = access && waits_left == 0;
  assign word = apb_req_i.paddr[11:2];
  always_comb
    for (int b = 0; b < 4; b++) write_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};

  // Register file and wait states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < 1024; w++) registers[w] <= '0;
      waits_left <= '0;
      waits_given <= '0;
      error_drawn <= 1'b0;
      noise <= '0;
    end else begin
      noise <= $bits(noise)'({$urandom(), $urandom()});
      if (apb_req_i.psel && !apb_req_i.penable) begin
        waits_left <= 8'($urandom_range(32'(control.waits_max), 32'(control.waits_min)));
        waits_given <= '0;
        error_drawn <= $urandom_range(99, 0) < 32'(control.error_percent);
      end else if (access && waits_left != 0) begin
        waits_left  <= waits_left - 1'b1;
        waits_given <= waits_given + 1'b1;
      end
      if (done && apb_req_i.pwrite && !error_drawn)
        registers[word] <= (registers[word] & ~write_mask) | (apb_req_i.pwdata & write_mask);
    end
  end

  // Outside its access phase the stub drives noise on the whole response, so that a response
  // taken from the wrong engine shows. A read answered with PSLVERR returns zero.
  always_comb begin
    apb_rsp_o = noise;
    if (!rst_ni) begin
      apb_rsp_o = '0;
    end else if (access) begin
      apb_rsp_o.pready = done;
      if (done) begin
        apb_rsp_o.pslverr = error_drawn;
        if (!apb_req_i.pwrite) apb_rsp_o.prdata = error_drawn ? '0 : registers[word];
      end
    end
  end

  // Counters, kept through reset
  always_ff @(posedge clk_i) begin
    if (rst_ni && apb_req_i.psel) psel_cycles <= psel_cycles + 1;
    if (rst_ni && done) begin
      accesses <= accesses + 1;
      last <= '{
          paddr: apb_req_i.paddr,
          pprot: apb_req_i.pprot,
          pwrite: apb_req_i.pwrite,
          pwdata: apb_req_i.pwdata,
          pstrb: apb_req_i.pstrb,
          pslverr: error_drawn,
          waits: waits_given
      };
    end
  end

  assign axi_req_o = control.axi;
  assign rec_req_o = control.rec;
  assign irq_o = rst_ni && control.irq;

  assign status = '{
          psel_cycles: psel_cycles,
          accesses: accesses,
          last: last,
          axi: axi_rsp_i,
          rec: rec_rsp_i
      };

endmodule

// AXI4 code-load port, 64-bit data, INCR bursts.
interface lao_axi_if #(
  parameter int unsigned ADDR_W = 20,
  parameter int unsigned ID_W   = 4
);
  logic [ID_W-1:0]   awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0]        awlen;
  logic [2:0]        awsize;
  logic [1:0]        awburst;
  logic              awvalid;
  logic              awready;
  logic [63:0]       wdata;
  logic [7:0]        wstrb;
  logic              wlast;
  logic              wvalid;
  logic              wready;
  logic [ID_W-1:0]   bid;
  logic [1:0]        bresp;
  logic              bvalid;
  logic              bready;
  logic [ID_W-1:0]   arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0]        arlen;
  logic [2:0]        arsize;
  logic [1:0]        arburst;
  logic              arvalid;
  logic              arready;
  logic [ID_W-1:0]   rid;
  logic [63:0]       rdata;
  logic [1:0]        rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;

  modport slave(input awid, input awaddr, input awlen, input awsize, input awburst, input awvalid,
                output awready, input wdata, input wstrb, input wlast, input wvalid, output wready,
                output bid, output bresp, output bvalid, input bready, input arid, input araddr,
                input arlen, input arsize, input arburst, input arvalid, output arready,
                output rid, output rdata, output rresp, output rlast, output rvalid, input rready);
  modport master(output awid, output awaddr, output awlen, output awsize, output awburst,
                 output awvalid, input awready, output wdata, output wstrb, output wlast,
                 output wvalid, input wready, input bid, input bresp, input bvalid, output bready,
                 output arid, output araddr, output arlen, output arsize, output arburst,
                 output arvalid, input arready, input rid, input rdata, input rresp, input rlast,
                 input rvalid, output rready);
  modport mon(input awid, input awaddr, input awlen, input awsize, input awburst, input awvalid,
              input awready, input wdata, input wstrb, input wlast, input wvalid, input wready,
              input bid, input bresp, input bvalid, input bready, input arid, input araddr,
              input arlen, input arsize, input arburst, input arvalid, input arready,
              input rid, input rdata, input rresp, input rlast, input rvalid, input rready);
endinterface

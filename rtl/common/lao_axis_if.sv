// AXI4-Stream record port, 64-bit data.
interface lao_axis_if;
  logic [63:0] tdata;
  logic        tvalid;
  logic        tready;
  logic        tlast;

  modport master(output tdata, output tvalid, input tready, output tlast);
  modport slave(input tdata, input tvalid, output tready, input tlast);
  modport mon(input tdata, input tvalid, input tready, input tlast);
endinterface

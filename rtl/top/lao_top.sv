// Galileo E5 wideband tracking block with flat ports.
module lao_top
  import lao_pkg::*;
#(
  parameter int unsigned NUM_ENGINES  = 8,
  parameter bit          ACQ_EN       = 1'b1,
  parameter bit          DATA_TAPS_EN = 1'b1,
  parameter bit          VEVL_TAPS_EN = 1'b1
) (
  input  logic        clk,
  input  logic        rst_n,

  // SAMPLES AND TIMING
  input  logic        smp_valid,
  input  logic [7:0]  smp_i,
  input  logic [7:0]  smp_q,
  input  logic        meas_strobe,

  // REGISTERS
  input  logic        s_axil_awvalid,
  output logic        s_axil_awready,
  input  logic [13:0] s_axil_awaddr,
  input  logic        s_axil_wvalid,
  output logic        s_axil_wready,
  input  logic [31:0] s_axil_wdata,
  input  logic [3:0]  s_axil_wstrb,
  output logic        s_axil_bvalid,
  input  logic        s_axil_bready,
  output logic [1:0]  s_axil_bresp,
  input  logic        s_axil_arvalid,
  output logic        s_axil_arready,
  input  logic [13:0] s_axil_araddr,
  output logic        s_axil_rvalid,
  input  logic        s_axil_rready,
  output logic [31:0] s_axil_rdata,
  output logic [1:0]  s_axil_rresp,

  // CODE LOAD
  input  logic [3:0]  s_axi_awid,
  input  logic [19:0] s_axi_awaddr,
  input  logic [7:0]  s_axi_awlen,
  input  logic [2:0]  s_axi_awsize,
  input  logic [1:0]  s_axi_awburst,
  input  logic        s_axi_awvalid,
  output logic        s_axi_awready,
  input  logic [63:0] s_axi_wdata,
  input  logic [7:0]  s_axi_wstrb,
  input  logic        s_axi_wlast,
  input  logic        s_axi_wvalid,
  output logic        s_axi_wready,
  output logic [3:0]  s_axi_bid,
  output logic [1:0]  s_axi_bresp,
  output logic        s_axi_bvalid,
  input  logic        s_axi_bready,
  input  logic [3:0]  s_axi_arid,
  input  logic [19:0] s_axi_araddr,
  input  logic [7:0]  s_axi_arlen,
  input  logic [2:0]  s_axi_arsize,
  input  logic [1:0]  s_axi_arburst,
  input  logic        s_axi_arvalid,
  output logic        s_axi_arready,
  output logic [3:0]  s_axi_rid,
  output logic [63:0] s_axi_rdata,
  output logic [1:0]  s_axi_rresp,
  output logic        s_axi_rlast,
  output logic        s_axi_rvalid,
  input  logic        s_axi_rready,

  // RECORDS
  output logic [63:0] m_axis_tdata,
  output logic        m_axis_tvalid,
  input  logic        m_axis_tready,
  output logic        m_axis_tlast,

  output logic        irq
);

  // UNIT CONNECTIONS
  lao_sample_if                            sample ();
  lao_slot_if #(.NUM_ENGINES(NUM_ENGINES)) slot ();
  lao_rep_if #(.NUM_ENGINES(NUM_ENGINES))  replica ();
  lao_dump_if                              dump ();
  lao_upd_if                               update ();
  lao_report_if                            report ();
  lao_nco_ctl_if                           nco_ctl ();
  lao_code_ctl_if                          code_ctl ();
  lao_acq_code_if                          acq_code ();
  lao_acq_ctl_if                           acq_ctl ();
  lao_intake_csr_if                        intake_csr ();
  lao_loop_cfg_if                          loop_cfg ();
  lao_sec_rd_if                            sec_rd ();
  lao_axil_if #(.ADDR_W(14))               axil ();
  lao_axi_if #(.ADDR_W(20), .ID_W(4))      axi ();
  lao_axis_if                              axis ();

  // FLAT PORTS
  assign axil.awvalid   = s_axil_awvalid;
  assign axil.awaddr    = s_axil_awaddr;
  assign axil.wvalid    = s_axil_wvalid;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign axil.bready    = s_axil_bready;
  assign axil.arvalid   = s_axil_arvalid;
  assign axil.araddr    = s_axil_araddr;
  assign axil.rready    = s_axil_rready;
  assign s_axil_awready = axil.awready;
  assign s_axil_wready  = axil.wready;
  assign s_axil_bvalid  = axil.bvalid;
  assign s_axil_bresp   = axil.bresp;
  assign s_axil_arready = axil.arready;
  assign s_axil_rvalid  = axil.rvalid;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;

  assign axi.awid      = s_axi_awid;
  assign axi.awaddr    = s_axi_awaddr;
  assign axi.awlen     = s_axi_awlen;
  assign axi.awsize    = s_axi_awsize;
  assign axi.awburst   = s_axi_awburst;
  assign axi.awvalid   = s_axi_awvalid;
  assign axi.wdata     = s_axi_wdata;
  assign axi.wstrb     = s_axi_wstrb;
  assign axi.wlast     = s_axi_wlast;
  assign axi.wvalid    = s_axi_wvalid;
  assign axi.bready    = s_axi_bready;
  assign axi.arid      = s_axi_arid;
  assign axi.araddr    = s_axi_araddr;
  assign axi.arlen     = s_axi_arlen;
  assign axi.arsize    = s_axi_arsize;
  assign axi.arburst   = s_axi_arburst;
  assign axi.arvalid   = s_axi_arvalid;
  assign axi.rready    = s_axi_rready;
  assign s_axi_awready = axi.awready;
  assign s_axi_wready  = axi.wready;
  assign s_axi_bid     = axi.bid;
  assign s_axi_bresp   = axi.bresp;
  assign s_axi_bvalid  = axi.bvalid;
  assign s_axi_arready = axi.arready;
  assign s_axi_rid     = axi.rid;
  assign s_axi_rdata   = axi.rdata;
  assign s_axi_rresp   = axi.rresp;
  assign s_axi_rlast   = axi.rlast;
  assign s_axi_rvalid  = axi.rvalid;

  assign m_axis_tdata  = axis.tdata;
  assign m_axis_tvalid = axis.tvalid;
  assign m_axis_tlast  = axis.tlast;
  assign axis.tready   = m_axis_tready;

  // UNITS
  lao_intake u_intake (
    .clk        (clk),
    .rst_n      (rst_n),
    .smp_valid  (smp_valid),
    .smp_i      (smp_i),
    .smp_q      (smp_q),
    .meas_strobe(meas_strobe),
    .smp_out    (sample),
    .csr        (intake_csr)
  );

  lao_nco #(
    .NUM_ENGINES(NUM_ENGINES)
  ) u_nco (
    .clk     (clk),
    .rst_n   (rst_n),
    .smp_in  (sample),
    .slot_out(slot),
    .ctl     (nco_ctl),
    .upd     (update)
  );

  lao_rep #(
    .NUM_ENGINES (NUM_ENGINES),
    .DATA_TAPS_EN(DATA_TAPS_EN),
    .VEVL_TAPS_EN(VEVL_TAPS_EN)
  ) u_rep (
    .clk     (clk),
    .rst_n   (rst_n),
    .slot_in (slot),
    .rep_out (replica),
    .axi     (axi),
    .code_ctl(code_ctl),
    .acq_code(acq_code),
    .sec_rd  (sec_rd)
  );

  lao_corr #(
    .NUM_ENGINES (NUM_ENGINES),
    .DATA_TAPS_EN(DATA_TAPS_EN),
    .VEVL_TAPS_EN(VEVL_TAPS_EN)
  ) u_corr (
    .clk     (clk),
    .rst_n   (rst_n),
    .slot_in (slot),
    .rep_in  (replica),
    .dump_out(dump)
  );

  lao_trk #(
    .NUM_ENGINES (NUM_ENGINES),
    .DATA_TAPS_EN(DATA_TAPS_EN),
    .VEVL_TAPS_EN(VEVL_TAPS_EN)
  ) u_trk (
    .clk     (clk),
    .rst_n   (rst_n),
    .dump_in (dump),
    .upd_out (update),
    .rpt_out (report),
    .loop_cfg(loop_cfg),
    .sec_rd  (sec_rd)
  );

  lao_ctl #(
    .NUM_ENGINES (NUM_ENGINES),
    .ACQ_EN      (ACQ_EN),
    .DATA_TAPS_EN(DATA_TAPS_EN),
    .VEVL_TAPS_EN(VEVL_TAPS_EN)
  ) u_ctl (
    .clk       (clk),
    .rst_n     (rst_n),
    .axil      (axil),
    .axis      (axis),
    .irq       (irq),
    .intake_csr(intake_csr),
    .nco       (nco_ctl),
    .code_ctl  (code_ctl),
    .dump_in   (dump),
    .rpt_in    (report),
    .loop_cfg  (loop_cfg),
    .acq       (acq_ctl)
  );

  // ACQUISITION ENGINE
  if (ACQ_EN) begin : g_acq
    lao_acq #(
      .NUM_ENGINES(NUM_ENGINES)
    ) u_acq (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot_in(slot),
      .ctl    (acq_ctl),
      .code   (acq_code)
    );
  end else begin : g_no_acq
    // The engine's side of its two interfaces is held idle so that control and the code loader
    // see a permanently empty engine.
    assign acq_ctl.req_ready    = 1'b0;
    assign acq_ctl.cancel_ready = 1'b0;
    assign acq_ctl.ack_valid    = 1'b0;
    assign acq_ctl.ack_chan     = '0;
    assign acq_ctl.res_valid    = 1'b0;
    assign acq_ctl.res          = '0;
    assign acq_ctl.busy         = 1'b0;
    assign acq_code.req_valid   = 1'b0;
    assign acq_code.req_chan    = '0;
    assign acq_code.req_code    = '0;
    assign acq_code.req_sec     = 1'b0;
    assign acq_code.req_word    = '0;
  end

endmodule

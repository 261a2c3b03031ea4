`timescale 1ns / 1ps

module tb_ctl_extra;
  import lao_pkg::*;

`ifdef CTL_NO_ACQ
  localparam bit ACQ = 1'b0;
`else
  localparam bit ACQ = 1'b1;
`endif
  localparam int unsigned ENGINES = 8;
  localparam int unsigned NCH = 3 * ENGINES;

  // REGISTER MAP REFERENCE
  localparam int unsigned CH_BASE = 'h1000;
  localparam int unsigned R_CODE_LEN = 'h00, R_SEC_LEN = 'h04, R_SC_RATIO = 'h08, R_SC_LEVEL = 'h0C;
  localparam int unsigned R_SPACING = 'h10, R_INTEG = 'h14, R_LOOP0 = 'h18, R_REC_EN = 'h38;
  localparam int unsigned R_PULL_IN = 'h3C, R_START_LO = 'h40, R_START_HI = 'h44;
  localparam int unsigned R_CARR_FREQ = 'h48, R_CARR_PHASE = 'h4C, R_CODE_CHIP = 'h50;
  localparam int unsigned R_CODE_FRAC = 'h54, R_CODE_RATE = 'h58, R_SEC_PHASE = 'h5C;
  localparam int unsigned R_FLAGS = 'h60, R_SLEW = 'h64, R_ACQ_SEARCH = 'h68, R_ACQ_START = 'h6C;
  localparam int unsigned R_ACQ_BIN = 'h70, R_ACQ_TEST = 'h74, R_CMD = 'h80, R_STATE = 'h90;
  localparam int unsigned R_LAST_STATUS = 'h94, R_CPL_COUNT = 'h98, R_CN0 = 'h9C;

  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_WO,
    ACC_W1P,
    ACC_CLR   // read-only, a write of any value clears it
  } access_e;

  typedef struct {
    int unsigned     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;   // bits that hold a value
    bit              live;   // value moves on its own, reset value checked only
  } reg_t;

  reg_t reg_map[$];

  function automatic void add_reg(int unsigned addr, access_e access, logic [31:0] reset,
                                  logic [31:0] mask, bit live = 1'b0);
    reg_t r;
    r.addr   = addr;
    r.access = access;
    r.reset  = reset;
    r.mask   = mask;
    r.live   = live;
    reg_map.push_back(r);
  endfunction

  function automatic void build_map();
    logic [31:0] build;
    build = {16'h0100, 8'(NCH), 1'b0, 1'b1, 1'b1, ACQ, 4'(ENGINES)};
    add_reg('h000, ACC_RO, 32'h4C41_4F45, '1);
    add_reg('h004, ACC_RO, build, '1);
    add_reg('h008, ACC_W1P, 0, 0);
    add_reg('h010, ACC_RO, 0, '1, 1);
    add_reg('h014, ACC_RO, 0, '1, 1);
    add_reg('h018, ACC_RW, 0, '1);
    add_reg('h01C, ACC_RW, 0, '1);
    add_reg('h020, ACC_W1C, 0, 32'h1FF, 1);
    add_reg('h024, ACC_RW, 0, 32'h1FF);
    add_reg('h028, ACC_W1C, 0, 32'hF, 1);
    for (int n = 0; n < 5; n++) add_reg('h030 + 4 * n, ACC_CLR, 0, '1, 1);
    add_reg('h044, ACC_RO, 0, '1, 1);
    add_reg('h048, ACC_W1C, 0, 32'(NCH'('1)), 1);
    add_reg('h100, ACC_RW, 32'h000C_0300, 32'h001F_070F);
    add_reg('h104, ACC_CLR, 0, '1, 1);
    add_reg('h108, ACC_RO, 0, '1, 1);
    add_reg('h10C, ACC_RO, 0, '1, 1);
    for (int n = 0; n < 8; n++) add_reg('h110 + 4 * n, ACC_RO, 0, '1, 1);
    if (ACQ) begin
      add_reg('h200, ACC_RO, 0, '1, 1);
      add_reg('h204, ACC_RO, 0, '1, 1);
    end
    for (int c = 0; c < NCH; c++) begin
      int unsigned b;
      b = CH_BASE + 'h100 * c;
      add_reg(b + R_CODE_LEN, ACC_RW, 10230, 32'h7FFF);
      add_reg(b + R_SEC_LEN, ACC_RW, 32'h6404_6414, '1);
      add_reg(b + R_SC_RATIO, ACC_RW, 32'h1800, 32'hFFFF);
      add_reg(b + R_SC_LEVEL, ACC_RW, 32'h24, 32'h77);
      add_reg(b + R_SPACING, ACC_RW, 32'h0040_400D, 32'hFF_FFFF);
      add_reg(b + R_INTEG, ACC_RW, 32'h0001_0101, 32'h3_FFFF);
      add_reg(b + R_LOOP0, ACC_RW, (2999 << 16) | 2005, '1);
      add_reg(b + R_LOOP0 + 4, ACC_RW, (8192 << 16) | 8896, '1);
      add_reg(b + R_LOOP0 + 8, ACC_RW, 1298, '1);
      add_reg(b + R_LOOP0 + 12, ACC_RW, (80 << 24) | (5 << 16) | 36003, 32'hFF0F_FFFF);
      add_reg(b + R_LOOP0 + 16, ACC_RW, (2048 << 16) | 440, '1);
      add_reg(b + R_LOOP0 + 20, ACC_RW, (9216 << 16) | 22938, '1);
      add_reg(b + R_LOOP0 + 24, ACC_RW, 0, '1);
      add_reg(b + R_LOOP0 + 28, ACC_RW, 0, '1);
      add_reg(b + R_REC_EN, ACC_RW, 0, 32'hF);
      add_reg(b + R_PULL_IN, ACC_RW, 0, 32'hFFFF);
      add_reg(b + R_START_LO, ACC_RW, 0, '1);
      add_reg(b + R_START_HI, ACC_RW, 0, '1);
      add_reg(b + R_CARR_FREQ, ACC_RW, 0, '1);
      add_reg(b + R_CARR_PHASE, ACC_RW, 0, '1);
      add_reg(b + R_CODE_CHIP, ACC_RW, 0, 32'h3FFF);
      add_reg(b + R_CODE_FRAC, ACC_RW, 0, '1);
      add_reg(b + R_CODE_RATE, ACC_RW, 0, '1);
      add_reg(b + R_SEC_PHASE, ACC_RW, 0, 32'h7F7F_7F7F);
      add_reg(b + R_FLAGS, ACC_RW, 0, '1);
      add_reg(b + R_SLEW, ACC_RW, 0, 32'h03FF_FFFF);
      add_reg(b + R_ACQ_SEARCH, ACC_RW, 0, 32'h377F_3F03);
      add_reg(b + R_ACQ_START, ACC_RW, 0, 32'h3FFF);
      add_reg(b + R_ACQ_BIN, ACC_RW, 0, '1);
      add_reg(b + R_ACQ_TEST, ACC_RW, 0, 32'hFF);
      add_reg(b + R_CMD, ACC_WO, 0, 0);
      add_reg(b + R_STATE, ACC_RO, 0, '1, 1);
      add_reg(b + R_LAST_STATUS, ACC_RO, 0, '1, 1);
      add_reg(b + R_CPL_COUNT, ACC_RO, 0, '1, 1);
      add_reg(b + R_CN0, ACC_RO, 0, '1, 1);
    end
  endfunction

  function automatic bit mapped(int unsigned addr);
    foreach (reg_map[n]) if (reg_map[n].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  `define CHECK(cond, msg) \
    if (!(cond)) begin errors++; $error("%0t %s", $time, msg); end

  lao_axil_if #(.ADDR_W(14)) axil ();
  lao_axis_if axis ();
  lao_intake_csr_if intake_csr ();
  lao_nco_ctl_if nco ();
  lao_code_ctl_if code_ctl ();
  lao_dump_if dump ();
  lao_report_if report ();
  lao_loop_cfg_if loop_cfg ();
  lao_acq_ctl_if acq ();
  logic irq;

  lao_ctl #(
      .NUM_ENGINES (ENGINES),
      .ACQ_EN      (ACQ),
      .DATA_TAPS_EN(1'b1),
      .VEVL_TAPS_EN(1'b1)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .axil      (axil),
      .axis      (axis),
      .irq       (irq),
      .intake_csr(intake_csr),
      .nco       (nco),
      .code_ctl  (code_ctl),
      .dump_in   (dump),
      .rpt_in    (report),
      .loop_cfg  (loop_cfg),
      .acq       (acq)
  );

  // INTAKE STATUS
  initial begin
    intake_csr.overrun       = 1'b0;
    intake_csr.overrun_count = '0;
    intake_csr.hist_bin      = '0;
    intake_csr.hist_seq      = '0;
    intake_csr.hist_done     = 1'b0;
    intake_csr.dc_i          = '0;
    intake_csr.dc_q          = '0;
  end

  // AXI4-LITE MASTER
  initial begin
    axil.awvalid = 0;
    axil.wvalid  = 0;
    axil.bready  = 0;
    axil.arvalid = 0;
    axil.rready  = 0;
    axil.awaddr  = 0;
    axil.araddr  = 0;
    axil.wdata   = 0;
    axil.wstrb   = 0;
  end

  bit fast_bus = 1'b0;

  task automatic gap();
    int n;
    n = fast_bus ? 0 : $urandom_range(0, 3);
    repeat (n) @(posedge clk);
  endtask

  task automatic write_reg(int unsigned addr, logic [31:0] data, output logic [1:0] resp,
                           input logic [3:0] strb = 4'hF);
    gap();
    #1;
    axil.awvalid = 1;
    axil.awaddr  = 14'(addr);
    axil.wvalid  = 1;
    axil.wdata   = data;
    axil.wstrb   = strb;
    do @(posedge clk); while (!(axil.awready && axil.wready));
    #1;
    axil.awvalid = 0;
    axil.wvalid  = 0;
    axil.bready  = fast_bus ? 1'b1 : 1'($urandom_range(0, 1));
    while (1) begin
      @(posedge clk);
      if (axil.bvalid && axil.bready) break;
      #1;
      axil.bready = fast_bus ? 1'b1 : 1'($urandom_range(0, 1));
    end
    resp = axil.bresp;
    #1;
    axil.bready = 0;
  endtask

  task automatic read_reg(int unsigned addr, output logic [31:0] data, output logic [1:0] resp);
    gap();
    #1;
    axil.arvalid = 1;
    axil.araddr  = 14'(addr);
    do @(posedge clk); while (!axil.arready);
    #1;
    axil.arvalid = 0;
    axil.rready  = fast_bus ? 1'b1 : 1'($urandom_range(0, 1));
    while (1) begin
      @(posedge clk);
      if (axil.rvalid && axil.rready) break;
      #1;
      axil.rready = fast_bus ? 1'b1 : 1'($urandom_range(0, 1));
    end
    data = axil.rdata;
    resp = axil.rresp;
    #1;
    axil.rready = 0;
  endtask

  task automatic wr(int unsigned addr, logic [31:0] data);
    logic [1:0] resp;
    write_reg(addr, data, resp);
    `CHECK(resp == 2'b00, $sformatf("write 0x%0h answered %0d", addr, resp))
  endtask

  task automatic rd(int unsigned addr, output logic [31:0] data);
    logic [1:0] resp;
    read_reg(addr, data, resp);
    `CHECK(resp == 2'b00, $sformatf("read 0x%0h answered %0d", addr, resp))
  endtask

  // RECORD STREAM SINK
  logic [63:0] rx_words           [$];
  int          rx_start           [$];
  int          rx_expect_len = 0;
  int          rx_in_record = 0;
  logic [31:0] rx_next_seq = 0;
  bit          hold_stream = 1'b0;

  initial axis.tready = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_in_record = 0;
    end else if (axis.tvalid && axis.tready) begin
      if (rx_in_record == 0) begin
        rx_start.push_back(rx_words.size());
        rx_expect_len = int'(axis.tdata[55:48]);
        `CHECK(axis.tdata[31:0] == rx_next_seq, $sformatf("record sequence %0d, expected %0d",
                                                          axis.tdata[31:0], rx_next_seq))
        rx_next_seq = axis.tdata[31:0] + 1;
      end
      rx_words.push_back(axis.tdata);
      rx_in_record++;
      `CHECK(axis.tlast == (rx_in_record == rx_expect_len),
             $sformatf("tlast %0d on word %0d of %0d", axis.tlast, rx_in_record, rx_expect_len))
      if (axis.tlast) rx_in_record = 0;
    end
    #1;
    axis.tready = hold_stream ? 1'b0 : 1'($urandom_range(0, 3) != 0);
  end

  function automatic int record_count(int rtype, int chan = -1);
    int n = 0;
    foreach (rx_start[k]) begin
      logic [63:0] h = rx_words[rx_start[k]];
      if (h[63:60] == 4'(rtype) && (chan < 0 || h[47:40] == 8'(chan))) n++;
    end
    return n;
  endfunction

  // index of the status record of (chan, tag), -1 when absent, -2 when more than one
  function automatic int find_status(int chan, int tag);
    int found = -1;
    foreach (rx_start[k]) begin
      logic [63:0] h = rx_words[rx_start[k]];
      if (h[63:60] == REC_STATUS && h[47:40] == 8'(chan) &&
          rx_words[rx_start[k]+1][7:0] == 8'(tag)) begin
        if (found != -1) return -2;
        found = rx_start[k];
      end
    end
    return found;
  endfunction

  // BEHAVIOURAL NCO UNIT
  typedef struct {
    bit          armed;
    int unsigned kind;
    int          commit_in;  // cycles to the commit, -1 held
    bit          running;
    logic [7:0]  gen;
    chan_cfg_t   cfg;
  } nco_chan_t;

  nco_chan_t nco_ch[NCH];
  bit hold_commits = 1'b0;
  int nco_rsp_in = -1;
  nco_rsp_t nco_rsp_q;
  nco_req_t nco_last_req[$];
  longint unsigned nco_req_cycle;
  logic [63:0] time_now = 64'h0000_0003_FFFF_FE00;  // carries into the upper word early in the run
  bit fail_next_start = 1'b0;
  bit cancel_commits = 1'b0;  // a cancel of an armed item finds it committed
  bit commit_with_answer = 1'b0;  // ... and the commit notice comes with the answer
  bit commit_at_answer = 1'b0;
  bit commit_sent = 1'b0;

  initial begin
    nco.req_ready    = 0;
    nco.rsp_valid    = 0;
    nco.rsp          = '0;
    nco.commit_valid = 0;
    nco.commit       = '0;
    nco.time_now     = time_now;
    nco.meas_done    = 0;
    nco.meas_time    = '0;
    nco.meas_rd_data = '0;
    nco.running      = '0;
    nco.late_update  = '0;
    foreach (nco_ch[c]) begin
      nco_ch[c].armed     = 0;
      nco_ch[c].running   = 0;
      nco_ch[c].gen       = 0;
      nco_ch[c].commit_in = -1;
    end
  end

  always @(posedge clk) begin
    if (cycle % 3 == 0) time_now = time_now + 1;
    nco.time_now <= time_now;
  end

  task automatic nco_commit(int c, bit failed);
    nco.commit_valid <= 1'b1;
    nco.commit.chan <= CHAN_W'(c);
    nco.commit.failed <= failed;
    nco.commit.time_at <= time_now;
    if (!failed) begin
      nco_ch[c].gen     = nco_ch[c].gen + 1;
      nco_ch[c].running = 1;
    end
    nco.commit.gen <= nco_ch[c].gen;
    nco_ch[c].armed = 0;
  endtask

  always @(posedge clk) begin
    nco.rsp_valid    <= 1'b0;
    nco.commit_valid <= 1'b0;
    commit_sent = 1'b0;
    if (!rst_n) begin
      nco_rsp_in = -1;
      foreach (nco_ch[c]) begin
        nco_ch[c].armed   = 0;
        nco_ch[c].running = 0;
        nco_ch[c].gen     = 0;
      end
    end else begin
      // request taken
      if (nco.req_valid && nco.req_ready) begin
        int c;
        c = int'(nco.req.chan);
        nco_last_req.push_back(nco.req);
        nco_req_cycle = cycle;
        `CHECK(nco_rsp_in < 0, "second NCO request before the answer")
        `CHECK(!code_ctl.code_busy[c], "request while a code burst is in progress")
        nco_rsp_q.chan = CHAN_W'(c);
        nco_rsp_q.result = NRSP_ARMED;
        nco_rsp_q.time_at = '0;
        case (nco.req.kind)
          NREQ_START, NREQ_MODE, NREQ_RETUNE: begin
            nco_ch[c].armed     = 1;
            nco_ch[c].kind      = nco.req.kind;
            nco_ch[c].cfg       = nco.req.cfg;
            nco_ch[c].commit_in = hold_commits ? -1 : $urandom_range(12, 60);
          end
          NREQ_RELEASE: begin
            nco_ch[c].armed   = 0;
            nco_ch[c].running = 0;
            nco_ch[c].gen     = nco_ch[c].gen + 1;
            nco_rsp_q.result  = NRSP_RELEASED;
          end
          NREQ_CANCEL: begin
            nco_rsp_q.result = NRSP_CANCELLED;
            if (nco_ch[c].armed) begin
              if (commit_with_answer) begin
                nco_ch[c].commit_in = -1;
                nco_rsp_q.result    = NRSP_COMMITTED;
                commit_at_answer    = 1'b1;
              end else if (cancel_commits) begin
                nco_ch[c].commit_in = 0;
                nco_rsp_q.result    = NRSP_COMMITTED;
              end else begin
                nco_ch[c].armed = 0;
              end
            end
          end
          default: begin
            errors++;
            $error("unknown NCO request %0d", nco.req.kind);
          end
        endcase
        nco_rsp_in = $urandom_range(0, 6);
      end else if (nco_rsp_in > 0) begin
        nco_rsp_in--;
      end else if (nco_rsp_in == 0) begin
        if (commit_at_answer) begin
          nco_commit(int'(nco_rsp_q.chan), 1'b0);
          commit_at_answer = 1'b0;
          commit_sent = 1'b1;
        end
        nco_rsp_q.gen = nco_ch[nco_rsp_q.chan].gen;
        if (nco_rsp_q.result == NRSP_COMMITTED) nco_rsp_q.time_at = time_now;
        nco.rsp_valid <= 1'b1;
        nco.rsp       <= nco_rsp_q;
        nco_rsp_in = -1;
      end

      // commits, at most one a cycle
      begin
        bit done;
        done = commit_sent;
        foreach (nco_ch[c]) begin
          if (!done && nco_ch[c].armed && nco_ch[c].commit_in == 0) begin
            nco_commit(c, fail_next_start && nco_ch[c].kind == NREQ_START);
            if (fail_next_start && nco_ch[c].kind == NREQ_START) fail_next_start = 0;
            done = 1;
          end else if (nco_ch[c].armed && nco_ch[c].commit_in > 0) begin
            nco_ch[c].commit_in--;
          end
        end
      end
    end
    #1;
    nco.req_ready = 1'($urandom_range(0, 3) != 0);
    foreach (nco_ch[c]) nco.running[c] = nco_ch[c].running;
  end

  // measurement latches
  always @(posedge clk) begin
    nco.meas_rd_data.running     <= nco_ch[nco.meas_rd_chan%NCH].running;
    nco.meas_rd_data.gen         <= nco_ch[nco.meas_rd_chan%NCH].gen;
    nco.meas_rd_data.carr_cycles <= 32'h1000_0000 + nco.meas_rd_chan;
    nco.meas_rd_data.carr_phase  <= 32'h2000_0000 + nco.meas_rd_chan;
    nco.meas_rd_data.carr_freq   <= 32'h3000_0000 + nco.meas_rd_chan;
    nco.meas_rd_data.chip        <= 14'h100 + nco.meas_rd_chan;
    nco.meas_rd_data.frac        <= 32'h5000_0000 + nco.meas_rd_chan;
    nco.meas_rd_data.code_rate   <= 32'h6000_0000 + nco.meas_rd_chan;
    nco.meas_rd_data.epochs      <= 32'h7000_0000 + nco.meas_rd_chan;
    nco.meas_rd_data.sec_idx     <= {7'd4, 7'd3, 7'd2, 7'(nco.meas_rd_chan)};
  end

  // CODE LOADER
  logic [NCH-1:0] busy_request = '0;

  initial code_ctl.code_busy = '0;

  // a burst starts only on an idle channel and holds the channel while it runs
  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      if (busy_request[c] && code_ctl.code_idle[c]) code_ctl.code_busy[c] <= 1'b1;
      if (!busy_request[c]) code_ctl.code_busy[c] <= 1'b0;
    end
  end

  // ACQUISITION ENGINE
  typedef struct {
    bit         live;
    logic [7:0] tag;
    int         res_in;
    int         ack_in;
    bit         cancelled;
  } acq_chan_t;

  acq_chan_t        acq_ch                                                        [NCH];
  int               acq_outcome = 0;  // 0 detected, 1 no detection, 2 range error
  bit               acq_hold = 1'b0;  // hold results back
  acq_req_t         acq_last_req;
  int               acq_requests = 0;
  logic      [63:0] acq_time_at = 64'd5000;

  initial begin
    acq.req_ready    = 0;
    acq.cancel_ready = 0;
    acq.ack_valid    = 0;
    acq.ack_chan     = '0;
    acq.res_valid    = 0;
    acq.res          = '0;
    acq.busy         = 0;
    foreach (acq_ch[c]) begin
      acq_ch[c].live      = 0;
      acq_ch[c].cancelled = 0;
      acq_ch[c].ack_in    = -1;
    end
  end

  always @(posedge clk) begin
    acq.ack_valid <= 1'b0;
    if (!rst_n) begin
      foreach (acq_ch[c]) begin
        acq_ch[c].live   = 0;
        acq_ch[c].ack_in = -1;
      end
      acq.res_valid <= 1'b0;
    end else begin
      if (acq.req_valid && acq.req_ready) begin
        int c;
        c = int'(acq.req.chan);
        `CHECK(!acq_ch[c].live, "second live acquisition request for a channel")
        acq_last_req = acq.req;
        acq_requests++;
        acq_ch[c].live   = 1;
        acq_ch[c].tag    = acq.req.tag;
        acq_ch[c].res_in = $urandom_range(20, 80);
      end
      if (acq.cancel_valid && acq.cancel_ready) begin
        int c;
        c = int'(acq.cancel_chan);
        acq_ch[c].live = 0;
        acq_ch[c].ack_in = $urandom_range(10, 120);
      end
      if (acq.res_valid && acq.res_ready) acq.res_valid <= 1'b0;
      foreach (acq_ch[c]) begin
        if (acq_ch[c].ack_in == 0) begin
          acq.ack_valid <= 1'b1;
          acq.ack_chan  <= CHAN_W'(c);
          acq_ch[c].ack_in = -1;
        end else if (acq_ch[c].ack_in > 0) begin
          acq_ch[c].ack_in--;
        end
      end
      foreach (acq_ch[c]) begin
        if (acq_ch[c].live && !acq_hold) begin
          if (acq_ch[c].res_in > 0) begin
            acq_ch[c].res_in--;
          end else if (!acq.res_valid) begin
            acq.res_valid      <= 1'b1;
            acq.res.chan       <= CHAN_W'(c);
            acq.res.tag        <= acq_ch[c].tag;
            acq.res.range_err  <= acq_outcome == 2;
            acq.res.detected   <= acq_outcome == 0;
            acq.res.code_chip  <= 14'h123;
            acq.res.code_frac  <= 32'hABCD_0000;
            acq.res.carr_freq  <= 32'h0012_3456;
            acq.res.code_rate  <= 32'h0876_5432;
            acq.res.time_at    <= acq_time_at;
            acq.res.peak       <= 16'h4321;
            acq.res.second     <= 16'h0321;
            acq.res.peak_delay <= 10'h155;
            acq.res.peak_bin   <= 6'h2A;
            acq_ch[c].live = 0;
          end
        end
      end
    end
    #1;
    acq.req_ready    = 1'($urandom_range(0, 1));
    acq.cancel_ready = 1'($urandom_range(0, 1));
  end

  // REPORTS AND DUMPS
  initial begin
    report.rpt_valid = 0;
    report.rpt       = '0;
    report.sym_valid = 0;
    report.sym       = '0;
    dump.valid       = 0;
    dump.dump        = '0;
    loop_cfg.rd_chan = '0;
  end

  task automatic send_report(int c, rpt_kind_e kind, logic [31:0] value = 0, int gen = -1);
    @(posedge clk);
    #1;
    report.rpt_valid   = 1;
    report.rpt.chan    = CHAN_W'(c);
    report.rpt.gen     = (gen < 0) ? nco_ch[c].gen : 8'(gen);
    report.rpt.kind    = kind;
    report.rpt.value   = value;
    report.rpt.time_at = 64'h0000_0100_0000_0000 + c;
    @(posedge clk);
    #1;
    report.rpt_valid = 0;
  endtask

  task automatic send_symbol(int c);
    @(posedge clk);
    #1;
    report.sym_valid   = 1;
    report.sym.chan    = CHAN_W'(c);
    report.sym.gen     = nco_ch[c].gen;
    report.sym.code    = 1'b1;
    report.sym.time_at = 64'h0000_0200_0000_0000 + c;
    report.sym.sum_i   = -40'sd5;
    report.sym.sum_q   = 40'sd77;
    @(posedge clk);
    #1;
    report.sym_valid = 0;
  endtask

  dump_t sent_dumps[$];
  int    dump_stall_max = 0;

  task automatic send_dump(int c);
    dump_t d;
    int stall;
    for (int k = 0; k < $bits(dump_t) / 32 + 1; k++) d[k*32+:32] = $urandom;
    d.chan = CHAN_W'(c);
    d.gen  = nco_ch[c].gen;
    @(posedge clk);
    #1;
    dump.valid = 1;
    dump.dump = d;
    stall = 0;
    while (1) begin
      @(posedge clk);
      if (dump.ready) break;
      stall++;
    end
    if (stall > dump_stall_max) dump_stall_max = stall;
    sent_dumps.push_back(d);
    #1;
    dump.valid = 0;
  endtask

  // CHANNEL HELPERS
  int unsigned tag_next[NCH];

  function automatic int unsigned base(int c);
    return CH_BASE + 'h100 * c;
  endfunction

  // staging for a legal start on channel c
  task automatic stage_start(int c);
    wr(base(c) + R_START_LO, 32'(time_now + 64'd4000));
    wr(base(c) + R_START_HI, 32'((time_now + 64'd4000) >> 32));
    wr(base(c) + R_CARR_FREQ, 32'h0100_0000);
    wr(base(c) + R_CODE_CHIP, 32'd17);
    wr(base(c) + R_CODE_RATE, 32'h1555_5555);  // 10.23 Mchip/s at 122.76 Msps
    wr(base(c) + R_FLAGS, 0);
    wr(base(c) + R_SLEW, 0);
    wr(base(c) + R_ACQ_SEARCH, 0);
    wr(base(c) + R_ACQ_START, 0);
  endtask

  task automatic command(int c, int op, output int tag, input logic [31:0] extra = 0);
    tag = tag_next[c];
    tag_next[c] = (tag_next[c] + 1) % 256;
    wr(base(c) + R_CMD, 32'(op) | 32'(tag << 8) | extra);
  endtask

  task automatic command_resp(int c, int op, output int tag, output logic [1:0] resp);
    tag = tag_next[c];
    tag_next[c] = (tag_next[c] + 1) % 256;
    write_reg(base(c) + R_CMD, 32'(op) | 32'(tag << 8), resp);
  endtask

  // wait for the completion of (c, tag) and check it
  task automatic expect_cpl(int c, int tag, int op, cpl_e code, reason_e reason, int limit = 4000);
    bit fields_ok;
    int at;
    int n = 0;
    at = -1;
    while (n < limit) begin
      at = find_status(c, tag);
      if (at != -1) break;
      @(posedge clk);
      n++;
    end
    if (at < 0) begin
      errors++;
      $error("channel %0d tag %0d: %s", c, tag, at == -1 ? "no completion" : "two completions");
      return;
    end
    fields_ok = rx_words[at+1][11:8] == 4'(op) && rx_words[at+1][15:12] == 4'(code) &&
                rx_words[at+1][19:16] == 4'(reason);
    `CHECK(fields_ok,
           $sformatf("channel %0d tag %0d op %0d: completion %0d reason %0d, expected %0d %0d", c,
                     tag, op, rx_words[at+1][15:12], rx_words[at+1][19:16], code, reason))
    `CHECK(rx_words[at][55:48] == 8'd3, "status record length")
  endtask

  task automatic expect_state(int c, chan_state_e state);
    logic [31:0] v;
    rd(base(c) + R_STATE, v);
    `CHECK(v[1:0] == state, $sformatf("channel %0d state %0d, expected %0d", c, v[1:0], state))
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask


  // TIME CAPTURE
  // TIME_LO and TIME_HI read as one 64-bit time taken at the TIME_LO read, also across a carry
  // into the upper word, and TIME_HI holds that capture until the next TIME_LO read.
  task automatic test_time_capture();
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] hi_again;
    logic [63:0] time_before;
    logic [63:0] time_after;
    logic [63:0] captured;
    int reads = 0;

    while (time_now < 64'h0000_0004_0000_0100 || reads < 8) begin
      time_before = time_now;
      rd('h010, lo);
      time_after = time_now;
      rd('h014, hi);
      captured = {hi, lo};
      `CHECK(captured + 64'd2 >= time_before && captured <= time_after, $sformatf(
             "time 0x%0h read between 0x%0h and 0x%0h", captured, time_before, time_after))
      wait_cycles($urandom_range(0, 40));
      rd('h014, hi_again);
      `CHECK(hi_again == hi, $sformatf(
             "TIME_HI moved from 0x%0h to 0x%0h without a TIME_LO read", hi, hi_again))
      reads++;
    end
    `CHECK(hi == 32'h4, $sformatf("TIME_HI 0x%0h after the carry", hi))
  endtask

  // EVENT RECORDS AND THEIR DROP COUNTER
  // Every event is either written into the stream or counted in DROP_EVENT, never both.
  task automatic test_event_drops();
    int c = 5;
    int tag;
    int events_before;
    int events_sent = 0;
    logic [31:0] drops;

    wr('h03C, 0);
    rd('h03C, drops);
    `CHECK(drops == 0, $sformatf("DROP_EVENT %0d after a clear", drops))

    wr(base(c) + R_REC_EN, 32'h8);
    stage_start(c);
    command(c, OP_TRACK_E5A, tag);
    wait_cycles(150);
    events_before = record_count(REC_EVENT, c);
    send_report(c, RPT_LOCK, 32'h5);
    events_sent++;
    expect_cpl(c, tag, OP_TRACK_E5A, CPL_DONE, RSN_NONE);
    expect_state(c, ST_TRACKING);
    for (int k = 0; k < 6; k++) begin
      send_report(c, RPT_SYNC);
      events_sent++;
      wait_cycles($urandom_range(0, 30));
    end
    send_report(c, RPT_LOSS, 32'h3);
    events_sent++;
    wait_cycles(200);
    expect_state(c, ST_PULL_IN);

    rd('h03C, drops);
    `CHECK(record_count(REC_EVENT, c) - events_before + int'(drops) == events_sent,
               $sformatf("%0d event records and %0d drops for %0d events", record_count(
                         REC_EVENT, c) - events_before, drops, events_sent))
  endtask

  // CANCEL MEETS COMMIT
  // The NCO answers a cancel as committed in the cycle of the commit notice. A retune that
  // committed reached its goal and completes as done, a start that committed is superseded.
  task automatic test_cancel_meets_commit();
    int c = 8;
    int tag;
    int release_tag;

    stage_start(c);
    command(c, OP_TRACK_JOINT, tag);
    wait_cycles(120);
    send_report(c, RPT_LOCK);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_DONE, RSN_NONE);

    hold_commits       = 1;
    commit_with_answer = 1;
    command(c, OP_RETUNE, tag);
    wait_cycles(40);
    command(c, OP_RELEASE, release_tag);
    expect_cpl(c, tag, OP_RETUNE, CPL_DONE, RSN_NONE);
    expect_cpl(c, release_tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_state(c, ST_IDLE);

    stage_start(c);
    command(c, OP_TRACK_JOINT, tag);
    wait_cycles(40);
    command(c, OP_RELEASE, release_tag);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_SUPERSEDED, RSN_NONE);
    expect_cpl(c, release_tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_state(c, ST_IDLE);
    hold_commits       = 0;
    commit_with_answer = 0;
  endtask

  // SEQUENCE
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (tag_next[c]) tag_next[c] = 0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1;
    wait_cycles(5);

    $display("time capture");
    test_time_capture();
    $display("event drops");
    test_event_drops();
    $display("cancel meets commit");
    test_cancel_meets_commit();

    wait_cycles(100);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $error("watchdog");
    $finish;
  end

endmodule

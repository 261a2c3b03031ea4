`timescale 1ns / 1ps

module tb;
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
  localparam int RSN_HANDOFF_LATE = 8;
  localparam int unsigned R_CTRL = 'h008, R_ACQ_COUNT = 'h204;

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
      add_reg(b + R_LOOP0 + 4, ACC_RW, (2048 << 16) | 8896, '1);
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
      add_reg(b + R_ACQ_SEARCH, ACC_RW, 0, 32'h3773_3F03);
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
  longint unsigned write_accepted;  // cycle in which the last write was accepted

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
    write_accepted = cycle;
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
  // A record is listed in rx_start only once its last word is in. A search that polls the
  // stream would otherwise read the body of a record whose header alone has arrived.
  logic [63:0] rx_words           [$];
  longint unsigned rx_cycles      [$];  // cycle in which each word was taken
  int          rx_start           [$];
  int          rx_open_start = 0;  // first word of the record being received
  int          rx_expect_len = 0;
  int          rx_in_record = 0;
  logic [31:0] rx_next_seq = 0;
  bit          hold_stream = 1'b0;
  bit          stream_ready = 1'b0;  // hold tready high

  initial axis.tready = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_in_record = 0;
    end else if (axis.tvalid && axis.tready) begin
      if (rx_in_record == 0) begin
        rx_open_start = rx_words.size();
        rx_expect_len = int'(axis.tdata[55:48]);
        `CHECK(axis.tdata[31:0] == rx_next_seq, $sformatf("record sequence %0d, expected %0d",
                                                          axis.tdata[31:0], rx_next_seq))
        rx_next_seq = axis.tdata[31:0] + 1;
      end
      rx_words.push_back(axis.tdata);
      rx_cycles.push_back(cycle);
      rx_in_record++;
      `CHECK(axis.tlast == (rx_in_record == rx_expect_len),
             $sformatf("tlast %0d on word %0d of %0d", axis.tlast, rx_in_record, rx_expect_len))
      if (axis.tlast) begin
        rx_start.push_back(rx_open_start);
        rx_in_record = 0;
      end
    end
    #1;
    axis.tready = hold_stream ? 1'b0 : stream_ready ? 1'b1 : 1'($urandom_range(0, 3) != 0);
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

  // poll for the status record of (c, tag) for up to limit cycles, as find_status answers
  task automatic wait_status(int c, int tag, int limit, output int at);
    at = -1;
    for (int n = 0; n < limit && at == -1; n++) begin
      at = find_status(c, tag);
      if (at == -1) @(posedge clk);
    end
  endtask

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
  logic [63:0] time_now = 64'd1000;
  bit fail_next_start = 1'b0;
  bit cancel_commits = 1'b0;  // a cancel of an armed item finds it committed
  bit commit_with_answer = 1'b0;  // ... and the commit notice comes with the answer
  bit commit_at_answer = 1'b0;
  bit commit_sent = 1'b0;
  bit nco_stall = 1'b0;  // hold req_ready low
  bit nco_ready = 1'b0;  // hold req_ready high
  longint unsigned load_cycle = 0;  // cycle of the load pulse, 0 for none
  longint unsigned load_pulse_at = 0;
  logic [63:0] load_jump;
  bit load_failed[NCH];
  bit load_escaped[NCH];  // a start armed after the load swept its slot
  longint unsigned nco_req_at[NCH];
  longint unsigned nco_start_at[NCH];  // last start request of each channel
  int nco_rsp_wait = -1;  // answer delay after the accepting cycle, -1 random

  initial begin
    nco.req_ready    = 0;
    nco.rsp_valid    = 0;
    nco.rsp          = '0;
    nco.commit_valid = 0;
    nco.commit       = '0;
    nco.time_now     = time_now;
    nco.tload_issued = 0;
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
    if (load_cycle != 0 && cycle + 1 == load_cycle) time_now = time_now + load_jump;
    nco.time_now     <= time_now;
    nco.tload_issued <= load_cycle != 0 && cycle + 1 == load_cycle;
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
      // the loaded sample sweeps slot s in the cycle P + s, ahead of any request of that cycle
      if (nco.tload_issued) load_pulse_at = cycle;
      foreach (nco_ch[c]) begin
        if (load_pulse_at != 0 && cycle == load_pulse_at + c % SLOTS && nco_ch[c].armed &&
            nco_ch[c].kind == NREQ_START) begin
          load_failed[c] = 1;
          nco_ch[c].commit_in = 0;
        end
      end

      // request taken
      if (nco.req_valid && nco.req_ready) begin
        int c;
        c = int'(nco.req.chan);
        nco_last_req.push_back(nco.req);
        nco_req_cycle = cycle;
        nco_req_at[c] = cycle;
        if (nco.req.kind == NREQ_START) nco_start_at[c] = cycle;
        `CHECK(nco_rsp_in < 0, "second NCO request before the answer")
        `CHECK(!code_loading(c), "request while a code burst is in progress")
        nco_rsp_q.chan = CHAN_W'(c);
        nco_rsp_q.result = NRSP_ARMED;
        nco_rsp_q.time_at = '0;
        case (nco.req.kind)
          NREQ_START, NREQ_MODE, NREQ_RETUNE: begin
            nco_ch[c].armed     = 1;
            nco_ch[c].kind      = nco.req.kind;
            nco_ch[c].cfg       = nco.req.cfg;
            nco_ch[c].commit_in = hold_commits ? -1 : $urandom_range(12, 60);
            // A start taken in the cycle that sweeps its slot fails on the next visit.
            if (load_pulse_at != 0 && nco.req.kind == NREQ_START &&
                cycle == load_pulse_at + c % SLOTS) begin
              load_failed[c] = 1;
              nco_ch[c].commit_in = SLOTS;
            end else if (load_pulse_at != 0 && nco.req.kind == NREQ_START &&
                         cycle > load_pulse_at + c % SLOTS) begin
              load_escaped[c] = 1;
            end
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
        nco_rsp_in = (nco_rsp_wait >= 0) ? nco_rsp_wait : $urandom_range(0, 6);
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
            nco_commit(c, (fail_next_start && nco_ch[c].kind == NREQ_START) || load_failed[c]);
            if (load_failed[c]) load_failed[c] = 0;
            else if (fail_next_start && nco_ch[c].kind == NREQ_START) fail_next_start = 0;
            done = 1;
          end else if (nco_ch[c].armed && nco_ch[c].commit_in > 0) begin
            nco_ch[c].commit_in--;
          end
        end
      end
    end
    #1;
    nco.req_ready = nco_stall ? 1'b0 : nco_ready ? 1'b1 : 1'($urandom_range(0, 3) != 0);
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
  logic [NCH-1:0] burst_open = '0;
  logic [NCH-1:0] burst_writing = '0;

  initial code_ctl.code_busy = '0;

  // A requested burst starts only on an idle channel and holds the channel while it runs. A burst
  // of code_burst holds it whatever its answer, like the loader.
  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      if (busy_request[c] && code_ctl.code_idle[c]) code_ctl.code_busy[c] <= 1'b1;
      if (!busy_request[c]) code_ctl.code_busy[c] <= 1'b0;
      if (burst_open[c]) code_ctl.code_busy[c] <= 1'b1;
    end
  end

  function automatic bit code_loading(int c);
    return burst_writing[c] || (busy_request[c] && code_ctl.code_busy[c]);
  endfunction

  typedef struct {
    longint unsigned taken;  // cycle of the address handshake
    longint unsigned ended;  // last cycle of code_busy
    bit              okay;
  } burst_t;

  // A write burst of the given beats with the loader's timing: code_busy from the cycle after the
  // address handshake, the gate checked in that cycle, then one beat a cycle and the response.
  task automatic code_burst(int c, int beats, output burst_t b);
    @(posedge clk);
    #1;
    b.taken = cycle;
    burst_open[c] = 1'b1;
    @(posedge clk);
    @(posedge clk);
    b.okay = code_ctl.code_idle[c];
    #1;
    burst_writing[c] = b.okay;
    repeat (beats + 1) @(posedge clk);
    #1;
    b.ended = cycle;
    burst_open[c] = 1'b0;
    burst_writing[c] = 1'b0;
  endtask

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
  bit               acq_hold_ch       [NCH];  // hold one channel's result back
  acq_req_t         acq_last_req;
  int               acq_requests = 0;
  logic      [63:0] acq_time_at = 64'd5000;
  int               acq_time_mode = 0;  // 0 fixed, 1 now + acq_lead each cycle, 2 when sent
  logic      [63:0] acq_lead = 64'd256;
  bit               acq_stall = 1'b0;  // hold req_ready low
  longint unsigned  acq_req_at        [NCH];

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
      acq_hold_ch[c]      = 0;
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
        `CHECK(!code_loading(c), "acquisition request while a code burst is in progress")
        acq_last_req = acq.req;
        acq_req_at[c] = cycle;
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
        if (acq_ch[c].live && !acq_hold && !acq_hold_ch[c]) begin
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
            acq.res.time_at    <= (acq_time_mode == 2) ? time_now + acq_lead : acq_time_at;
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
    acq.req_ready    = acq_stall ? 1'b0 : 1'($urandom_range(0, 1));
    acq.cancel_ready = 1'($urandom_range(0, 1));
    if (acq_time_mode == 1 && acq.res_valid) acq.res.time_at = nco.time_now + acq_lead;
  end

  // the result as control takes it, with the time it sees then
  int              take_chan = -1;
  logic     [63:0] take_now;
  logic     [63:0] take_time_at;
  longint unsigned take_cycle;

  always @(posedge clk) begin
    if (rst_n && acq.res_valid && acq.res_ready) begin
      take_chan    = int'(acq.res.chan);
      take_cycle   = cycle;
      take_now     = nco.time_now;
      take_time_at = acq.res.time_at;
    end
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

  // wipe and gen of -1 leave the wipe random and take the channel's generation
  task automatic send_dump(int c, int wipe = -1, int gen = -1);
    dump_t d;
    int stall;
    for (int k = 0; k < $bits(dump_t) / 32 + 1; k++) d[k*32+:32] = $urandom;
    d.chan = CHAN_W'(c);
    d.gen  = (gen < 0) ? nco_ch[c].gen : 8'(gen);
    if (wipe >= 0) d.sec_wipe = 1'(wipe);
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
  task automatic expect_cpl(int c, int tag, int op, cpl_e code, int reason, int limit = 4000);
    bit fields_ok;
    int at;
    wait_status(c, tag, limit, at);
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

  // RESET VALUES AND ACCESS TYPES
  task automatic test_registers();
    logic [31:0] v;
    logic [1:0] resp;
    int unsigned unmapped[$];

    foreach (reg_map[n]) begin
      read_reg(reg_map[n].addr, v, resp);
      `CHECK(resp == 2'b00, $sformatf("read 0x%0h answered %0d", reg_map[n].addr, resp))
      if (!reg_map[n].live || reg_map[n].access != ACC_RO) begin
        if (!(reg_map[n].live && reg_map[n].access == ACC_RW)) begin
          `CHECK(v == reg_map[n].reset, $sformatf("reset of 0x%0h is 0x%0h, expected 0x%0h",
                                                  reg_map[n].addr, v, reg_map[n].reset))
        end
      end
    end

    // read-write with byte strobes
    foreach (reg_map[n]) begin
      if (reg_map[n].access == ACC_RW && (reg_map[n].addr < CH_BASE || reg_map[n].addr < base(
              2
          ) || reg_map[n].addr >= base(
              NCH - 1
          ))) begin
        logic [31:0] old;
        logic [31:0] data;
        logic [ 3:0] strb;
        logic [31:0] bytes;
        rd(reg_map[n].addr, old);
        data  = $urandom;
        strb  = 4'($urandom_range(1, 15));
        bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        write_reg(reg_map[n].addr, data, resp, strb);
        `CHECK(resp == 2'b00, "RW write answered an error")
        rd(reg_map[n].addr, v);
        `CHECK(v == ((old & ~(bytes & reg_map[n].mask)) | (data & bytes & reg_map[n].mask)),
               $sformatf("0x%0h read 0x%0h after writing 0x%0h strobes %b over 0x%0h",
                         reg_map[n].addr, v, data, strb, old))
        write_reg(reg_map[n].addr, reg_map[n].reset, resp);
      end
    end

    // read-only and write-only registers
    write_reg('h000, 32'h1234_5678, resp);
    rd('h000, v);
    `CHECK(v == 32'h4C41_4F45, "ID changed by a write")
    write_reg(base(3) + R_CPL_COUNT, 32'h55, resp);
    rd(base(3) + R_CPL_COUNT, v);
    `CHECK(v == 0, "CPL_COUNT changed by a write")
    rd('h008, v);
    `CHECK(v == 0, "CTRL does not read 0")

    // unmapped addresses
    for (int unsigned a = 0; a < 'h100; a += 4) if (!mapped(a)) unmapped.push_back(a);
    for (int unsigned a = 'h100; a < 'h200; a += 4) if (!mapped(a)) unmapped.push_back(a);
    unmapped.push_back('h200);
    unmapped.push_back('h204);
    unmapped.push_back('h208);
    unmapped.push_back('h300);
    unmapped.push_back('h0FFC);
    for (int unsigned a = 0; a < 'h100; a += 4)
      if (!mapped(base(5) + a)) unmapped.push_back(base(5) + a);
    unmapped.push_back(base(NCH));
    unmapped.push_back(base(NCH) + R_STATE);
    unmapped.push_back('h3FFC);
    foreach (unmapped[n]) begin
      if (mapped(unmapped[n])) continue;
      read_reg(unmapped[n], v, resp);
      `CHECK(resp == 2'b10 && v == 0, $sformatf(
             "unmapped read 0x%0h answered %0d data 0x%0h", unmapped[n], resp, v))
      write_reg(unmapped[n], '1, resp);
      `CHECK(resp == 2'b10, $sformatf("unmapped write 0x%0h answered %0d", unmapped[n], resp))
    end
    rd(base(5) + R_CODE_LEN, v);
    `CHECK(v == 10230, "an unmapped write changed a register")
  endtask

  // a read and a write of one register accepted in one cycle
  task automatic test_same_cycle();
    logic [31:0] v;
    logic        aw_done;
    logic        ar_done;
    wr(base(1) + R_CARR_PHASE, 32'h1111_1111);
    @(posedge clk);
    #1;
    axil.awvalid = 1;
    axil.wvalid  = 1;
    axil.awaddr  = 14'(base(1) + R_CARR_PHASE);
    axil.wdata   = 32'h2222_2222;
    axil.wstrb   = 4'hF;
    axil.arvalid = 1;
    axil.araddr  = 14'(base(1) + R_CARR_PHASE);
    @(posedge clk);
    `CHECK(axil.awready && axil.arready, "read and write not accepted together")
    #1;
    axil.awvalid = 0;
    axil.wvalid = 0;
    axil.arvalid = 0;
    axil.bready = 1;
    axil.rready = 1;
    aw_done = 0;
    ar_done = 0;
    while (!(aw_done && ar_done)) begin
      @(posedge clk);
      if (axil.bvalid) aw_done = 1;
      if (axil.rvalid) begin
        ar_done = 1;
        v = axil.rdata;
      end
    end
    #1;
    axil.bready = 0;
    axil.rready = 0;
    `CHECK(v == 32'h1111_1111, $sformatf("same-cycle read returned 0x%0h", v))
    rd(base(1) + R_CARR_PHASE, v);
    `CHECK(v == 32'h2222_2222, "same-cycle write lost")
    wr(base(1) + R_CARR_PHASE, 0);
  endtask

  // INTERRUPTS, TIME AND INTAKE SETTINGS
  task automatic test_irq();
    logic [31:0] v;
    wr('h020, '1);
    wr('h024, 32'h1FF);
    wait_cycles(4);
    `CHECK(!irq, "irq with no status")
    @(posedge clk);
    #1;
    intake_csr.hist_done = 1;
    nco.meas_done        = 1;
    nco.late_update[4]   = 1;
    @(posedge clk);
    #1;
    intake_csr.hist_done = 0;
    nco.meas_done        = 0;
    nco.late_update[4]   = 0;
    wait_cycles(4);
    rd('h020, v);
    `CHECK(v[7] && v[6] && v[4], $sformatf("IRQ_STATUS 0x%0h", v))
    rd('h048, v);
    `CHECK(v == 32'h10, $sformatf("LATE_CHANNELS 0x%0h", v))
    rd('h028, v);
    `CHECK(v[2], "late update sticky")
    rd('h044, v);
    `CHECK(v == 1, "MEAS_COUNT")
    `CHECK(irq, "irq not raised")
    wr('h024, 32'h0);
    wait_cycles(3);
    `CHECK(!irq, "irq with everything disabled")
    wr('h024, 32'h80);
    wait_cycles(3);
    `CHECK(irq, "irq with the histogram bit enabled")
    wr('h020, 32'h80);
    wait_cycles(3);
    `CHECK(!irq, "irq after the bit was cleared")
    rd('h020, v);
    `CHECK(!v[7] && v[6], "W1C cleared the wrong bits")
    wr('h048, 32'h10);
    rd('h048, v);
    `CHECK(v == 0, "LATE_CHANNELS not cleared")
    wr('h020, '1);
    wr('h028, '1);
    wr('h024, 0);

    // overrun count and clear
    @(posedge clk);
    #1;
    intake_csr.overrun_count = 32'd3;
    wait_cycles(3);
    rd('h104, v);
    `CHECK(v == 3, "OVERRUN_COUNT")
    rd('h028, v);
    `CHECK(v[0], "overrun sticky")
    fork
      begin
        @(posedge intake_csr.overrun_clear);
        #1;
        intake_csr.overrun_count = 0;
      end
      wr('h104, 0);
    join
    wr('h028, '1);
    wr('h020, '1);

    // time and time load
    rd('h010, v);
    `CHECK(time_now[31:0] - v < 32'd50, "TIME_LO")
    wr('h018, 32'hDEAD_BEEF);
    wr('h01C, 32'h0000_0012);
    `CHECK(nco.time_load_value == 64'h0000_0012_DEAD_BEEF, "time load value")
    fork
      begin
        @(posedge clk iff (axil.awvalid && axil.awready));
        @(posedge clk);
        `CHECK(intake_csr.time_load && !intake_csr.soft_strobe,
               "time load pulse one cycle after the write")
        @(posedge clk);
        `CHECK(!intake_csr.time_load, "time load pulse longer than a cycle")
      end
      wr('h008, 32'h2);
    join
    fork
      begin
        @(posedge clk iff (axil.awvalid && axil.awready));
        @(posedge clk);
        `CHECK(intake_csr.soft_strobe && !intake_csr.time_load,
               "measurement pulse one cycle after the write")
      end
      wr('h008, 32'h1);
    join
    wr('h100, 32'h0005_0607);
    `CHECK(intake_csr.dc_shift == 7 && intake_csr.rq_shift == 6 && intake_csr.hist_log2 == 5,
           "intake settings")
    wr('h100, 32'h000C_0300);
  endtask

  // COMMANDS IN EVERY STATE
  typedef enum int {
    CLS_LEGAL    = 0,
    CLS_RESERVED = 1,
    CLS_RANGE    = 2
  } class_e;

  // Put channel c into the state, with the command that did it still in flight for ACQUIRING
  // and PULL_IN. Returns the tag of that command, -1 when none.
  task automatic enter_state(int c, chan_state_e state, output int tag);
    int t;
    tag = -1;
    case (state)
      ST_IDLE: ;
      ST_ACQUIRING: begin
        stage_start(c);
        acq_hold = 1;
        command(c, OP_ACQUIRE, t);
        tag = t;
        wait_cycles(40);
      end
      ST_PULL_IN: begin
        stage_start(c);
        command(c, OP_TRACK_JOINT, t);
        tag = t;
        wait_cycles(120);
      end
      ST_TRACKING: begin
        stage_start(c);
        command(c, OP_TRACK_JOINT, t);
        wait_cycles(120);
        send_report(c, RPT_LOCK);
        expect_cpl(c, t, OP_TRACK_JOINT, CPL_DONE, RSN_NONE);
      end
    endcase
    expect_state(c, state);
  endtask

  // stage a command of the class, returns extra CMD bits
  task automatic stage_class(int c, int op, class_e cls, output logic [31:0] extra);
    extra = 0;
    stage_start(c);
    wr(base(c) + R_INTEG, 32'h0001_0101);
    if (cls == CLS_RESERVED) begin
      if ($urandom_range(0, 1)) extra = 32'h10;
      else wr(base(c) + R_FLAGS, 32'h20);
    end else if (cls == CLS_RANGE) begin
      case (op)
        OP_ACQUIRE: wr(base(c) + R_ACQ_SEARCH, 32'h0300_0000);
        OP_RETUNE:  wr(base(c) + R_SLEW, 32'h0100_0001);
        default: begin
          if (op != OP_RELEASE) begin
            if ($urandom_range(0, 1)) wr(base(c) + R_INTEG, 32'h0001_0100);
            else wr(base(c) + R_SPACING, 32'h0040_4007);
          end
        end
      endcase
    end
  endtask

  // expected completion of a new command evaluated in a state (after any in-flight one ended)
  function automatic void expect_outcome(chan_state_e state, int op, class_e cls, output cpl_e code,
                                         output reason_e reason, output chan_state_e next,
                                         output bit in_flight);
    bit running;
    running   = state == ST_PULL_IN || state == ST_TRACKING;
    in_flight = 0;
    reason    = RSN_NONE;
    code      = CPL_DONE;
    next      = running ? state : ST_IDLE;
    if (cls == CLS_RESERVED) begin
      code   = CPL_REJECTED;
      reason = RSN_RESERVED;
    end else if ((op == OP_ACQUIRE && running) || (op == OP_RETUNE && !running)) begin
      code   = CPL_REJECTED;
      reason = RSN_ILLEGAL;
    end else if (op == OP_ACQUIRE && !ACQ) begin
      code   = CPL_REJECTED;
      reason = RSN_NO_ACQ;
    end else if (op == OP_RELEASE) begin
      next = ST_IDLE;
    end else if (cls == CLS_RANGE) begin
      code   = CPL_REJECTED;
      reason = RSN_RANGE;
    end else begin
      in_flight = 1;
      if (op == OP_ACQUIRE) next = ST_ACQUIRING;
      else next = ST_PULL_IN;
    end
  endfunction

  task automatic test_command_matrix();
    int c;
    c = 0;
    for (int s = 0; s < 4; s++) begin
      if (s == ST_ACQUIRING && !ACQ) continue;
      for (int op = 1; op <= 6; op++) begin
        for (int k = 0; k < 3; k++) begin
          int                 old_tag;
          int                 tag;
          logic        [31:0] extra;
          cpl_e               code;
          reason_e            reason;
          chan_state_e        next;
          bit                 in_flight;
          logic        [31:0] v;

          c = (c + 1) % NCH;
          enter_state(c, chan_state_e'(s), old_tag);
          stage_class(c, op, class_e'(k), extra);
          command(c, op, tag, extra);
          if (old_tag >= 0) begin
            expect_cpl(c, old_tag, (s == ST_ACQUIRING) ? OP_ACQUIRE : OP_TRACK_JOINT,
                       CPL_SUPERSEDED, RSN_NONE);
          end
          acq_hold = 0;
          expect_outcome(chan_state_e'(s), op, class_e'(k), code, reason, next, in_flight);
          if (!in_flight) begin
            expect_cpl(c, tag, op, code, reason);
            if (op == OP_RELEASE || code != CPL_DONE) expect_state(c, next);
          end else begin
            if (op == OP_RETUNE) begin
              expect_cpl(c, tag, op, CPL_DONE, RSN_NONE);
            end else if (op == OP_ACQUIRE) begin
              acq_outcome = 1;
              expect_cpl(c, tag, op, CPL_FAILED, RSN_NO_DETECTION);
              acq_outcome = 0;
            end else begin
              wait_cycles(100);
              send_report(c, RPT_LOCK);
              expect_cpl(c, tag, op, CPL_DONE, RSN_NONE);
              expect_state(c, ST_TRACKING);
              rd(base(c) + R_STATE, v);
              `CHECK(v[3:2] == op - OP_TRACK_JOINT, "mode after the track command")
            end
          end

          // back to idle
          wr(base(c) + R_FLAGS, 0);
          command(c, OP_RELEASE, tag);
          expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
          expect_state(c, ST_IDLE);
          wr(base(c) + R_SPACING, 32'h0040_400D);
          wr(base(c) + R_INTEG, 32'h0001_0101);
          wr(base(c) + R_FLAGS, 0);
        end
      end
    end
  endtask

  // RANGE CHECKS OF A START
  typedef struct {
    int unsigned addr;
    logic [31:0] value;
  } write_t;

  task automatic test_start_ranges();
    int c = 7;
    int tag;
    write_t cases[$];

    cases.push_back('{base(c) + R_CODE_LEN, 32'd0});  // L below 1
    cases.push_back('{base(c) + R_SEC_LEN, 32'h6404_6400});  // an LS of 0
    cases.push_back('{base(c) + R_SC_LEVEL, 32'h05});  // level above 4
    cases.push_back('{base(c) + R_SPACING, 32'h0040_4081});  // half spacing above 128
    cases.push_back('{base(c) + R_INTEG, 32'h0001_0001});  // N_EXT of 0
    cases.push_back('{base(c) + R_INTEG, 32'h0001_8101});  // N_EXT above 128
    cases.push_back('{base(c) + R_CODE_CHIP, 32'd10230});  // chip index not below L
    cases.push_back('{base(c) + R_CODE_LEN, 32'd100});  // dump shorter than 4096 samples
    cases.push_back('{base(c) + R_INTEG, 32'h0003_0103});  // DATA_EN with N_INT not a power of two
    foreach (cases[n]) begin
      stage_start(c);
      wr(cases[n].addr, cases[n].value);
      command(c, OP_TRACK_E5A, tag);
      expect_cpl(c, tag, OP_TRACK_E5A, CPL_REJECTED, RSN_RANGE);
      wr(base(c) + R_CODE_LEN, 10230);
      wr(base(c) + R_SEC_LEN, 32'h6404_6414);
      wr(base(c) + R_SC_LEVEL, 32'h24);
      wr(base(c) + R_SPACING, 32'h0040_400D);
      wr(base(c) + R_INTEG, 32'h0001_0101);
    end

    // start sample in the past and beyond the range
    stage_start(c);
    wr(base(c) + R_START_LO, 32'(time_now - 10));
    wr(base(c) + R_START_HI, 32'((time_now - 10) >> 32));
    command(c, OP_TRACK_JOINT, tag);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_REJECTED, RSN_RANGE);
    stage_start(c);
    wr(base(c) + R_START_HI, 32'((time_now + 64'h1_0000_1000) >> 32));
    command(c, OP_TRACK_JOINT, tag);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_REJECTED, RSN_RANGE);

    // a dump too long: L = 16384, N_INT = 255 at a low code rate
    stage_start(c);
    wr(base(c) + R_CODE_LEN, 16384);
    wr(base(c) + R_INTEG, 32'h0001_01FF);
    wr(base(c) + R_CODE_RATE, 32'h0100_0000);
    command(c, OP_TRACK_JOINT, tag);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_REJECTED, RSN_RANGE);
    wr(base(c) + R_CODE_LEN, 10230);
    wr(base(c) + R_INTEG, 32'h0001_0101);

    // an in-range start with a supplied secondary phase
    stage_start(c);
    wr(base(c) + R_FLAGS, 1);
    wr(base(c) + R_SEC_PHASE, 32'h6303_6313);
    command(c, OP_TRACK_E5B, tag);
    wait_cycles(150);
    expect_state(c, ST_PULL_IN);
    send_report(c, RPT_LOCK);
    expect_cpl(c, tag, OP_TRACK_E5B, CPL_DONE, RSN_NONE);
    command(c, OP_RELEASE, tag);
    expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    wr(base(c) + R_FLAGS, 0);
  endtask

  // TRACKING EVENTS
  task automatic test_tracking();
    int c = 11;
    int tag;
    int t2;
    logic [31:0] v;
    int n_event;
    loop_cfg_t lc;

    // commit, lock, loss, sync and C/N0
    wr(base(c) + R_REC_EN, 32'h8);
    wr(base(c) + R_LOOP0 + 8, 32'hCAFE_0002);
    stage_start(c);
    command(c, OP_TRACK_E5A, tag);
    wait_cycles(150);
    n_event = record_count(REC_EVENT, c);
    send_report(c, RPT_LOCK, 0, 77);  // stale generation, ignored
    wait_cycles(20);
    expect_state(c, ST_PULL_IN);
    `CHECK(record_count(REC_EVENT, c) == n_event, "event record for a stale report")
    send_report(c, RPT_LOCK, 32'h5);
    expect_cpl(c, tag, OP_TRACK_E5A, CPL_DONE, RSN_NONE);
    expect_state(c, ST_TRACKING);
    send_report(c, RPT_CN0, 32'h2D80);
    send_report(c, RPT_SYNC);
    send_report(c, RPT_LOSS, 32'h9);
    wait_cycles(60);
    expect_state(c, ST_PULL_IN);
    rd(base(c) + R_CN0, v);
    `CHECK(v == 32'h2D80, "CN0 register")
    rd(base(c) + R_STATE, v);
    `CHECK(!v[16] && !v[17] && v[15:8] == nco_ch[c].gen, $sformatf("STATE 0x%0h", v))
    `CHECK(record_count(REC_EVENT, c) == n_event + 3, "event records for lock, sync and loss")
    foreach (rx_start[k]) begin
      if (rx_words[rx_start[k]][63:60] == REC_EVENT && rx_words[rx_start[k]][47:40] == c &&
          rx_words[rx_start[k]+2][7:0] == EVT_LOSS) begin
        `CHECK(rx_words[rx_start[k]+2][63:32] == 32'h9, "loss event value")
        `CHECK(rx_words[rx_start[k]+1] == 64'h0000_0100_0000_0000 + c, "loss event time")
        `CHECK(rx_words[rx_start[k]][55:48] == 3, "loss event length")
      end
    end

    // committed loop settings
    @(posedge clk);
    #1;
    loop_cfg.rd_chan = CHAN_W'(c);
    @(posedge clk);
    @(posedge clk);
    lc = loop_cfg.rd_data;
    `CHECK(lc.word[2] == 32'hCAFE_0002 && lc.mode == MODE_E5A && lc.n_int == 1,
           "committed loop settings")

    // retune commits on its boundary, then a mode change
    stage_start(c);
    wr(base(c) + R_SLEW, 32'h00FF_FFFF);
    wr(base(c) + R_CODE_RATE, 32'h1555_0000);
    command(c, OP_RETUNE, tag);
    expect_cpl(c, tag, OP_RETUNE, CPL_DONE, RSN_NONE);
    `CHECK(nco_ch[c].cfg.slew == 26'h0FF_FFFF && nco_ch[c].cfg.code_rate == 32'h1555_0000,
           "retune request settings")
    wr(base(c) + R_LOOP0 + 8, 32'hCAFE_0003);
    command(c, OP_TRACK_JOINT, t2);
    wait_cycles(120);
    send_report(c, RPT_LOCK);
    expect_cpl(c, t2, OP_TRACK_JOINT, CPL_DONE, RSN_NONE);
    `CHECK(nco_last_req[$].kind == NREQ_MODE, "mode change request")
    @(posedge clk);
    #1;
    loop_cfg.rd_chan = CHAN_W'(c);
    @(posedge clk);
    @(posedge clk);
    lc = loop_cfg.rd_data;
    `CHECK(lc.word[2] == 32'hCAFE_0003 && lc.mode == MODE_JOINT, "loop settings of the mode change")

    // retune superseded while armed, and one found committed by the cancel
    hold_commits = 1;
    command(c, OP_RETUNE, tag);
    wait_cycles(40);
    command(c, OP_RELEASE, t2);
    expect_cpl(c, tag, OP_RETUNE, CPL_SUPERSEDED, RSN_NONE);
    expect_cpl(c, t2, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_state(c, ST_IDLE);
    hold_commits = 0;

    retune_meets_release(c, 1'b0);

    // pull-in limit
    wr(base(c) + R_PULL_IN, 3);
    stage_start(c);
    command(c, OP_TRACK_JOINT, tag);
    wait_cycles(120);
    repeat (3) send_dump(c);
    wait_cycles(30);
    expect_state(c, ST_PULL_IN);
    send_dump(c);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_FAILED, RSN_LOSS_OF_LOCK);
    expect_state(c, ST_IDLE);
    `CHECK(nco_last_req[$].kind == NREQ_RELEASE, "release after the pull-in limit")
    wr(base(c) + R_PULL_IN, 0);

    // time load drops an armed start
    fail_next_start = 1;
    stage_start(c);
    command(c, OP_TRACK_JOINT, tag);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_FAILED, RSN_TIME_LOAD);
    expect_state(c, ST_IDLE);
    fail_next_start = 0;
    wr(base(c) + R_REC_EN, 0);
  endtask

  // ACQUISITION
  task automatic test_acquisition();
    int c = 13;
    int tag;
    int t2;
    int n_acq;
    int at;
    logic [31:0] v;
    logic [31:0] count_before;

    stage_start(c);
    wr(base(c) + R_ACQ_SEARCH, 32'h2413_2A02);
    wr(base(c) + R_ACQ_START, 32'd300);
    wr(base(c) + R_ACQ_BIN, 32'h0000_4000);
    wr(base(c) + R_ACQ_TEST, 32'h30);
    wr(base(c) + R_FLAGS, 1);
    wr(base(c) + R_SEC_PHASE, 32'h2202_0504);
    if (!ACQ) begin
      command(c, OP_ACQUIRE, tag);
      expect_cpl(c, tag, OP_ACQUIRE, CPL_REJECTED, RSN_NO_ACQ);
      return;
    end

    // detection and handoff, on a sample far enough ahead for every handoff below
    acq_time_at = time_now + 64'd100000;
    rd('h204, count_before);
    n_acq = record_count(REC_ACQ);
    acq_outcome = 0;
    acq_requests = 0;
    command(c, OP_ACQUIRE, tag);
    for (int n = 0; n < 200 && acq_requests == 0; n++) @(posedge clk);
    `CHECK(acq_last_req.chan == c, "acquisition request fields")
    `CHECK(acq_last_req.tag == 8'(tag), "acquisition request fields")
    `CHECK(acq_last_req.blocks_m1 == 2, "acquisition request fields")
    `CHECK(acq_last_req.bins_m1 == 6'h2A, "acquisition request fields")
    `CHECK(acq_last_req.tcoh_m1 == 3, "acquisition request fields")
    `CHECK(acq_last_req.nnc_m1 == 1, "acquisition request fields")
    `CHECK(acq_last_req.stages == 0, "acquisition request fields")
    `CHECK(acq_last_req.sideband == 1, "acquisition request fields")
    `CHECK(acq_last_req.mode == 2, "acquisition request fields")
    `CHECK(acq_last_req.start_chip == 300, "acquisition request fields")
    `CHECK(acq_last_req.bin_step == 32'h4000, "acquisition request fields")
    `CHECK(acq_last_req.ratio == 8'h30, "acquisition request fields")
    `CHECK(acq_last_req.sec_valid, "acquisition request fields")
    `CHECK(acq_last_req.sec_phase == 7'h22, "acquisition request fields")
    `CHECK(acq_last_req.sec_len == 8'd100, "acquisition request fields")
    `CHECK(acq_last_req.code_len == 10230, "acquisition request fields")
    `CHECK(acq_last_req.carr_freq == 32'h0100_0000, "acquisition request fields")
    `CHECK(acq_last_req.code_rate == 32'h1555_5555, "acquisition request fields")
    expect_state(c, ST_ACQUIRING);
    expect_cpl(c, tag, OP_ACQUIRE, CPL_DONE, RSN_NONE);
    `CHECK(nco_ch[c].cfg.start_time == acq_time_at, "handoff start request")
    `CHECK(nco_ch[c].cfg.code_chip == 14'h123, "handoff start request")
    `CHECK(nco_ch[c].cfg.code_frac == 32'hABCD_0000, "handoff start request")
    `CHECK(nco_ch[c].cfg.mode == MODE_E5B, "handoff start request")
    `CHECK(!nco_ch[c].cfg.sec_valid, "handoff start request")
    expect_state(c, ST_PULL_IN);
    `CHECK(record_count(REC_ACQ) == n_acq + 1, "acquisition record")
    at = rx_start[$];
    foreach (rx_start[k]) if (rx_words[rx_start[k]][63:60] == REC_ACQ) at = rx_start[k];
    `CHECK(rx_words[at][55:48] == 6, "acquisition record fields")
    `CHECK(rx_words[at+1] == acq_time_at, "acquisition record fields")
    `CHECK(rx_words[at+2] == {32'hABCD_0000, 32'h123}, "acquisition record fields")
    `CHECK(rx_words[at+3] == {32'h0876_5432, 32'h0012_3456}, "acquisition record fields")
    `CHECK(rx_words[at+4] == {6'h0, 1'b0, 1'b1, 2'h0, 6'h2A, 6'h0, 10'h155, 16'h0321, 16'h4321},
           "acquisition record fields")
    `CHECK(rx_words[at+5] == 64'(tag), "acquisition record fields")
    command(c, OP_RELEASE, tag);
    expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);

    // no detection, range error
    acq_outcome = 1;
    command(c, OP_ACQUIRE, tag);
    expect_cpl(c, tag, OP_ACQUIRE, CPL_FAILED, RSN_NO_DETECTION);
    expect_state(c, ST_IDLE);
    acq_outcome = 2;
    command(c, OP_ACQUIRE, tag);
    expect_cpl(c, tag, OP_ACQUIRE, CPL_REJECTED, RSN_RANGE);
    expect_state(c, ST_IDLE);
    acq_outcome = 0;

    // superseded by a release, with a late result that must not hand off
    acq_hold = 1;
    command(c, OP_ACQUIRE, tag);
    wait_cycles(30);
    command(c, OP_RELEASE, t2);
    expect_cpl(c, tag, OP_ACQUIRE, CPL_SUPERSEDED, RSN_NONE);
    expect_cpl(c, t2, OP_RELEASE, CPL_DONE, RSN_NONE);
    acq_hold = 0;
    wait_cycles(200);
    expect_state(c, ST_IDLE);

    // superseded by a release whose result the engine wrote in the cycle of the release's visit,
    // before the cancel reached it, so the result is taken after the cancel and discarded
    n_acq = record_count(REC_ACQ);
    acq_hold = 1;
    acq_requests = 0;
    command(c, OP_ACQUIRE, tag);
    for (int n = 0; n < 200 && acq_requests == 0; n++) @(posedge clk);
    acq_ch[c].res_in = 0;
    take_chan = -1;
    fork
      command(c, OP_RELEASE, t2);
      begin
        for (int n = 0; n < 200 && dut.u_eval.ev_state != lao_ctl_pkg::EV_END; n++) begin
          @(posedge clk);
          #1;
        end
        acq_hold = 0;
      end
    join
    expect_cpl(c, tag, OP_ACQUIRE, CPL_SUPERSEDED, RSN_NONE);
    expect_cpl(c, t2, OP_RELEASE, CPL_DONE, RSN_NONE);
    `CHECK(take_chan == c, "result of the released search never taken")
    wait_cycles(50);
    `CHECK(record_count(REC_ACQ) == n_acq, "acquisition record of a discarded result")
    expect_state(c, ST_IDLE);

    // handoff armed, then released before the start commits
    hold_commits = 1;
    command(c, OP_ACQUIRE, tag);
    wait_cycles(150);
    expect_state(c, ST_PULL_IN);
    command(c, OP_RELEASE, t2);
    expect_cpl(c, tag, OP_ACQUIRE, CPL_SUPERSEDED, RSN_NONE);
    expect_cpl(c, t2, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_state(c, ST_IDLE);
    hold_commits = 0;
    rd('h204, v);
    `CHECK(v == count_before + 4, $sformatf("ACQ_COUNT %0d from %0d", v, count_before))
    wr(base(c) + R_FLAGS, 0);
  endtask

  // QUEUE FULL AND CODE OWNERSHIP
  task automatic test_queue_full();
    int c = 17;
    int tag[5];
    logic [1:0] resp;
    logic [31:0] v;

    wr('h028, '1);
    wr('h020, '1);
    busy_request[c] = 1'b1;
    wait_cycles(4);
    `CHECK(code_ctl.code_busy[c], "burst did not start on an idle channel")
    for (int n = 0; n < 5; n++) command_resp(c, OP_RELEASE, tag[n], resp);
    `CHECK(resp == 2'b10, "fifth command accepted")
    rd(base(c) + R_STATE, v);
    `CHECK(v[6:4] == 4 && v[18], $sformatf("STATE 0x%0h with a full queue", v))
    rd('h028, v);
    `CHECK(v[1], "queue-full sticky")
    rd('h020, v);
    `CHECK(v[2], "queue-full interrupt status")
    wait_cycles(100);
    `CHECK(find_status(c, tag[0]) == -1, "command evaluated during a code burst")
    busy_request[c] = 1'b0;
    for (int n = 0; n < 4; n++) expect_cpl(c, tag[n], OP_RELEASE, CPL_DONE, RSN_NONE);
    `CHECK(find_status(c, tag[4]) == -1, "refused command completed")
    wr(base(c) + R_STATE, 32'h4_0000);
    rd(base(c) + R_STATE, v);
    `CHECK(!v[18], "queue-full sticky not cleared")
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v >= 4, "CPL_COUNT")
    rd(base(c) + R_LAST_STATUS, v);
    `CHECK(v == {12'h0, 4'(RSN_NONE), 4'(CPL_DONE), 4'(OP_RELEASE), 8'(tag[3])},
           $sformatf("LAST_STATUS 0x%0h", v))

    // a queued command takes the code memory away from the loader
    // The write response is taken at once, because a late one can come after the lone release has
    // already completed and opened the gate again.
    fast_bus = 1;
    command(c, OP_RELEASE, tag[0]);
    fast_bus = 0;
    @(posedge clk);
    `CHECK(!code_ctl.code_idle[c], "code_idle high with a command queued")
    expect_cpl(c, tag[0], OP_RELEASE, CPL_DONE, RSN_NONE);
    wait_cycles(5);
    `CHECK(code_ctl.code_idle[c], "code_idle low on an idle channel with an empty queue")
  endtask

  // EVALUATION BOUND
  task automatic test_bound();
    int c = 19;
    int tag;
    longint unsigned t0;
    int at;
    wait_cycles(200);
    fast_bus = 1;
    command(c, 0, tag);  // reserved opcode
    t0 = cycle;
    while (find_status(c, tag) == -1 && cycle - t0 < 1000) @(posedge clk);
    `CHECK(cycle - t0 <= EVAL_BOUND, $sformatf("rejection took %0d cycles", cycle - t0))
    fast_bus = 0;
    expect_cpl(c, tag, 0, CPL_REJECTED, RSN_RESERVED);
  endtask

  // EVALUATION BOUND UNDER LOAD
  // A start is evaluated when its NCO start request is presented, a reserved opcode when the header
  // of its status record is taken on the stream. The specification gives no latency from an
  // accepted CMD write to the queue head, so a command may reach its head anywhere from the cycle
  // its write is accepted to the cycle of its write response. Its time is counted from the
  // response, and its N is the number of channels waiting at the head cycle in that span that
  // allows the most.
  localparam int unsigned TURN_FIRST = 17, TURN_NEXT = 14;

  // register writes as taken and answered, in order
  bit              log_writes = 1'b0;
  longint unsigned aw_taken[$];
  longint unsigned w_taken[$];
  longint unsigned b_taken[$];
  logic [1:0]      b_resp[$];

  always @(posedge clk) begin
    if (rst_n && log_writes) begin
      if (axil.awvalid && axil.awready) aw_taken.push_back(cycle);
      if (axil.wvalid && axil.wready) w_taken.push_back(cycle);
      if (axil.bvalid && axil.bready) begin
        b_taken.push_back(cycle);
        b_resp.push_back(axil.bresp);
      end
    end
  end

  // cycles in which a condition of the bound did not hold
  typedef struct {
    longint unsigned at;
    int              chan;  // -1 for every channel
    string           why;
  } breach_t;

  breach_t breaches[$];

  always @(posedge clk) begin
    if (rst_n && log_writes) begin
      if (axis.tvalid && !axis.tready) breaches.push_back('{cycle, -1, "stream held"});
      if (acq.res_valid) breaches.push_back('{cycle, -1, "acquisition result"});
      if (dump.valid) breaches.push_back('{cycle, -1, "dump, so a pull-in failure"});
      for (int c = 0; c < NCH; c++) begin
        if (code_ctl.code_busy[c]) breaches.push_back('{cycle, c, "code burst"});
      end
    end
  end

  typedef struct {
    int              chan;
    int              op;
    int              tag;
    int              gap;     // idle cycles before the write
    bit              serial;  // gap counted from the end of the commands before it
    longint unsigned taken;   // cycle in which the write was accepted
    longint unsigned head;    // cycle of its write response
    longint unsigned ended;   // start request, or header of the status record
  } timed_t;

  typedef struct {
    string  name;
    int     counted;
    int     skipped;
    int     alone;    // counted with N = 1
    int     passed;   // passed by a command that reached its head later
    int     most;     // largest N
    int     margin;   // worst margin in cycles, and its command
    int     chan;
    int     op;
    int     n;
    longint took;
    longint bound;
  } bound_case_t;

  function automatic bit is_start(int op);
    return op inside {OP_TRACK_JOINT, OP_TRACK_E5A, OP_TRACK_E5B};
  endfunction

  function automatic void bound_case_init(output bound_case_t bc, input string name);
    bc.name    = name;
    bc.counted = 0;
    bc.skipped = 0;
    bc.alone   = 0;
    bc.passed  = 0;
    bc.most    = 0;
    bc.margin  = 1 << 30;
    bc.chan    = -1;
    bc.op      = 0;
    bc.n       = 0;
    bc.took    = 0;
    bc.bound   = 0;
  endfunction

  // a write whose response the write log takes, so that the next one can follow at once
  task automatic post_write(int unsigned addr, logic [31:0] data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    #1;
    axil.awvalid = 1;
    axil.awaddr  = 14'(addr);
    axil.wvalid  = 1;
    axil.wdata   = data;
    axil.wstrb   = 4'hF;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axil.awvalid && axil.awready) aw_done = 1'b1;
      if (axil.wvalid && axil.wready) w_done = 1'b1;
      #1;
      axil.awvalid = !aw_done;
      axil.wvalid  = !w_done;
    end
  endtask

  function automatic bit timed_done(timed_t t);
    if (is_start(t.op)) return nco_start_at[t.chan] != 0;
    return find_status(t.chan, t.tag) >= 0;
  endfunction

  // Check command j of the round against the bound. The channels waiting at head cycle h are those
  // whose command may have reached its head by h and was not yet evaluated. Channels whose commands
  // reached their heads after h and were evaluated before j count as well, because they waited
  // while j did.
  task automatic bound_check(ref timed_t cmds[$], input int j, ref bound_case_t bc);
    longint limit = -1;
    longint took;
    int n = 0;
    int passed = 0;
    string why = "";

    foreach (breaches[b]) begin
      if (breaches[b].at >= cmds[j].taken && breaches[b].at <= cmds[j].ended &&
          (breaches[b].chan < 0 || breaches[b].chan == cmds[j].chan))
        why = breaches[b].why;
    end
    if (why != "") begin
      bc.skipped++;
      $display("%s: channel %0d tag %0d not counted, %s while it waited", bc.name, cmds[j].chan,
               cmds[j].tag, why);
      return;
    end

    for (longint unsigned h = cmds[j].taken; h <= cmds[j].head; h++) begin
      int waiting = 1;
      int later = 0;
      int ahead = 0;
      longint allowed;
      foreach (cmds[k]) begin
        if (k == j || cmds[k].ended == 0) continue;
        if (cmds[k].taken <= h && cmds[k].ended > h) waiting++;
        else if (cmds[k].taken > h && cmds[k].ended < cmds[j].ended) later++;
      end
      // a status record also waits for the stream words ahead of it
      if (!is_start(cmds[j].op)) begin
        foreach (rx_cycles[w]) if (rx_cycles[w] >= h && rx_cycles[w] < cmds[j].ended) ahead++;
      end
      allowed = longint'(h) + TURN_FIRST + TURN_NEXT * (waiting + later - 1) + ahead;
      if (allowed > limit) begin
        limit  = allowed;
        n      = waiting + later;
        passed = later;
      end
    end

    took = longint'(cmds[j].ended) - longint'(cmds[j].head);
    bc.counted++;
    if (n == 1) bc.alone++;
    if (passed > 0) bc.passed++;
    if (n > bc.most) bc.most = n;
    `CHECK(longint'(cmds[j].ended) <= limit, $sformatf(
           "%s: channel %0d op %0d, N %0d (%0d reached their heads later), %0d cycles from its write response, bound %0d",
           bc.name, cmds[j].chan, cmds[j].op, n, passed, took, limit - longint'(cmds[j].head)))
    if (limit - longint'(cmds[j].ended) < bc.margin) begin
      bc.margin = int'(limit - longint'(cmds[j].ended));
      bc.chan   = cmds[j].chan;
      bc.op     = cmds[j].op;
      bc.n      = n;
      bc.took   = took;
      bc.bound  = limit - longint'(cmds[j].head);
    end
  endtask

  // One command per channel, each written after its gap, then every channel back to IDLE. Each
  // start goes to an IDLE channel with nothing queued or in flight, so no command needs a second
  // turn.
  task automatic bound_round(ref timed_t cmds[$], ref bound_case_t bc);
    logic [31:0] v;
    int release_tag[$];
    longint unsigned last_ended = 0;
    int last = 0;

    // staging, every channel of the round idle
    fast_bus = 1;
    foreach (cmds[j]) begin
      stage_start(cmds[j].chan);
      rd(base(cmds[j].chan) + R_STATE, v);
      `CHECK(v[1:0] == ST_IDLE && v[7:4] == 0, $sformatf(
             "channel %0d not idle before the round, STATE 0x%0h", cmds[j].chan, v))
      nco_start_at[cmds[j].chan] = 0;
    end
    fast_bus = 0;

    // commands
    aw_taken.delete();
    w_taken.delete();
    b_taken.delete();
    b_resp.delete();
    breaches.delete();
    @(posedge clk);
    #1;
    axil.bready = 1;
    log_writes  = 1;
    foreach (cmds[j]) begin
      cmds[j].tag = tag_next[cmds[j].chan];
      tag_next[cmds[j].chan] = (tag_next[cmds[j].chan] + 1) % 256;
      if (cmds[j].serial) begin
        for (int k = 0; k < j; k++) begin
          for (int n = 0; n < 2000 && !timed_done(cmds[k]); n++) @(posedge clk);
        end
      end
      wait_cycles(cmds[j].gap);
      post_write(base(cmds[j].chan) + R_CMD, 32'(cmds[j].op) | 32'(cmds[j].tag << 8));
    end

    // outcomes
    for (int n = 0; n < 1000; n++) begin
      bit all_in;
      all_in = b_taken.size() == cmds.size();
      foreach (cmds[j]) all_in = all_in && timed_done(cmds[j]);
      if (all_in) break;
      wait_cycles(4);
    end
    log_writes  = 0;
    axil.bready = 0;
    `CHECK(aw_taken.size() == cmds.size() && w_taken.size() == cmds.size() &&
           b_taken.size() == cmds.size(), $sformatf(
           "%s: %0d commands, %0d addresses, %0d data and %0d responses taken", bc.name,
           cmds.size(), aw_taken.size(), w_taken.size(), b_taken.size()))

    foreach (cmds[j]) begin
      int at;
      cmds[j].ended = 0;
      if (j >= b_taken.size() || j >= aw_taken.size() || j >= w_taken.size()) continue;
      cmds[j].taken = (aw_taken[j] > w_taken[j]) ? aw_taken[j] : w_taken[j];
      cmds[j].head  = b_taken[j];
      `CHECK(b_resp[j] == 2'b00, $sformatf("channel %0d: CMD write answered %0d", cmds[j].chan,
                                           b_resp[j]))
      if (is_start(cmds[j].op)) begin
        cmds[j].ended = nco_start_at[cmds[j].chan];
        `CHECK(cmds[j].ended != 0, $sformatf("%s: channel %0d tag %0d: no start request", bc.name,
                                             cmds[j].chan, cmds[j].tag))
      end else begin
        at = find_status(cmds[j].chan, cmds[j].tag);
        `CHECK(at >= 0, $sformatf("%s: channel %0d tag %0d: no status record", bc.name,
                                  cmds[j].chan, cmds[j].tag))
        if (at >= 0) cmds[j].ended = rx_cycles[at];
      end
    end

    foreach (cmds[j]) begin
      if (cmds[j].ended == 0) continue;
      bound_check(cmds, j, bc);
      if (cmds[j].ended > last_ended) begin
        last_ended = cmds[j].ended;
        last = j;
      end
    end
    if (cmds.size() == NCH && last_ended != 0) begin
      `CHECK(longint'(last_ended) - longint'(cmds[last].head) <= TURN_FIRST + TURN_NEXT * (NCH - 1),
             $sformatf("%s: the last command took %0d cycles from its write response", bc.name,
                       longint'(last_ended) - longint'(cmds[last].head)))
    end

    // back to IDLE
    fast_bus = 1;
    foreach (cmds[j]) begin
      int t = -1;
      if (is_start(cmds[j].op)) command(cmds[j].chan, OP_RELEASE, t);
      release_tag.push_back(t);
    end
    fast_bus = 0;
    foreach (cmds[j]) begin
      if (is_start(cmds[j].op)) begin
        expect_cpl(cmds[j].chan, cmds[j].tag, cmds[j].op, CPL_SUPERSEDED, RSN_NONE);
        expect_cpl(cmds[j].chan, release_tag[j], OP_RELEASE, CPL_DONE, RSN_NONE);
      end else begin
        expect_cpl(cmds[j].chan, cmds[j].tag, cmds[j].op, CPL_REJECTED, RSN_RESERVED);
      end
    end
  endtask

  function automatic void bound_summary(bound_case_t bc, int least, int least_alone = 0);
    `CHECK(bc.counted >= least && bc.alone >= least_alone, $sformatf(
           "%s: %0d commands counted, %0d of them alone, %0d and %0d wanted", bc.name, bc.counted,
           bc.alone, least, least_alone))
    $display("%s: %0d counted (%0d with N = 1, N up to %0d), %0d not counted, %0d passed by a later command",
             bc.name, bc.counted, bc.alone, bc.most, bc.skipped, bc.passed);
    $display("%s: worst margin %0d cycles (channel %0d, opcode %0d, N %0d, %0d cycles against %0d)",
             bc.name, bc.margin, bc.chan, bc.op, bc.n, bc.took, bc.bound);
  endfunction

  function automatic int track_op();
    return OP_TRACK_JOINT + $urandom_range(0, 2);
  endfunction

  function automatic int reserved_op();
    int op;
    op = $urandom_range(6, 15);
    return (op == 6) ? 0 : op;
  endfunction

  task automatic test_eval_bound();
    bound_case_t bc;
    int order[$];
    int total;

    // The NCO answers NCO_RSP_BOUND cycles after it takes a request, the longest it may take.
    stream_ready = 1;
    nco_ready    = 1;
    nco_rsp_wait = NCO_RSP_BOUND - 2;
    wait_cycles(50);
    for (int c = 0; c < NCH; c++) order.push_back(c);

    // Pairs on a quiet block, the second command written at a swept delay from the first so that
    // it reaches its head just before or after the first one's start request, mostly while the
    // evaluator still waits for the NCO answer. Then lone commands after a pause or at swept delays
    // from the end of the one before.
    bound_case_init(bc, "single");
    for (int r = 0; r < 6; r++) begin
      timed_t cmds[$];
      order.shuffle();
      hold_commits = r % 2;
      foreach (order[i]) begin
        timed_t t;
        t.chan = order[i];
        t.op   = track_op();
        if (r == 2 && i % 2 == 1) t.op = reserved_op();
        if (r == 3 && i % 2 == 0) t.op = reserved_op();
        if (r < 4) begin
          t.serial = i % 2 == 0;
          t.gap    = (i % 2 == 0) ? 40 : 3 + i / 2 + ((r == 1) ? 12 : (r == 3) ? 5 : 0);
        end else begin
          t.serial = 1;
          t.gap    = (r == 4) ? i : $urandom_range(40, 100);
        end
        cmds.push_back(t);
      end
      bound_round(cmds, bc);
    end
    hold_commits = 0;
    bound_summary(bc, 6 * NCH, 2 * NCH);

    // every channel at once, in rising, falling and shuffled order
    bound_case_init(bc, "all channels");
    for (int r = 0; r < 3; r++) begin
      timed_t cmds[$];
      if (r == 0) order.sort();
      else if (r == 1) order.rsort();
      else order.shuffle();
      foreach (order[i]) begin
        timed_t t;
        t.chan   = order[i];
        t.op     = track_op();
        t.serial = 0;
        t.gap    = 0;
        cmds.push_back(t);
      end
      bound_round(cmds, bc);
    end
    bound_summary(bc, 3 * NCH);

    // starts and reserved opcodes mixed, back to back and with short gaps
    bound_case_init(bc, "mixed");
    for (int r = 0; r < 4; r++) begin
      timed_t cmds[$];
      order.shuffle();
      foreach (order[i]) begin
        timed_t t;
        t.chan   = order[i];
        t.op     = (i % 3 == 1 || $urandom_range(0, 3) == 0) ? reserved_op() : track_op();
        t.serial = 0;
        t.gap    = (r < 2) ? 0 : $urandom_range(0, 20);
        cmds.push_back(t);
      end
      bound_round(cmds, bc);
    end
    bound_summary(bc, 4 * NCH);

    // random channels, order and gaps, with the NCO answer at its bound or random in alternate rounds
    bound_case_init(bc, "random");
    total = 0;
    for (int r = 0; total < 200; r++) begin
      timed_t cmds[$];
      int size;
      order.shuffle();
      size = $urandom_range(12, NCH);
      nco_rsp_wait = (r % 2 == 0) ? NCO_RSP_BOUND - 2 : -1;
      for (int i = 0; i < size; i++) begin
        timed_t t;
        t.chan   = order[i];
        t.op     = track_op();
        t.serial = 0;
        t.gap    = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 45);
        cmds.push_back(t);
      end
      bound_round(cmds, bc);
      total += size;
    end
    bound_summary(bc, 200);

    stream_ready = 0;
    nco_ready    = 0;
    nco_rsp_wait = -1;
  endtask

  // RECORDS WITH THE STREAM HELD OFF
  task automatic test_records();
    int tags[$];
    int chans[$];
    int tag;
    int dumps_before;
    int dump_records_before;
    logic [31:0] v;
    logic [31:0] drops;
    int n_meas;

    wr('h030, 0);
    wr('h038, 0);
    wr('h03C, 0);

    // a dump record checked field by field
    wr(base(2) + R_REC_EN, 32'hF);
    send_dump(2);
    wait_cycles(60);
    begin
      int at;
      dump_t d;
      at = rx_start[$];
      d  = sent_dumps[$];
      `CHECK(
          rx_words[at][63:60] == REC_DUMP && rx_words[at][55:48] == 17 &&
             rx_words[at][47:40] == 2 && rx_words[at][39:32] == d.gen,
          "dump header")
      `CHECK(rx_words[at+1] == d.time_at, "dump time")
      `CHECK(
          rx_words[at+2] == {4'h0, d.sec_idx[3], d.sec_idx[2], d.sec_idx[1], d.sec_idx[0],
                                9'h0, d.sec_wipe, d.sat, d.first, d.count},
          "dump word 2")
      `CHECK(rx_words[at+3] == {d.code_rate, d.carr_freq}, "dump word 3")
      for (int t = 0; t < 13; t++) begin
        `CHECK(rx_words[at+4+t] == {32'(signed'(d.taps[t].q)), 32'(signed'(d.taps[t].i))},
               $sformatf("dump tap %0d", t))
      end
    end

    // symbol record
    send_symbol(2);
    wait_cycles(40);
    begin
      int at;
      at = rx_start[$];
      `CHECK(
          rx_words[at][63:60] == REC_SYMBOL && rx_words[at][55:48] == 5 &&
             rx_words[at+1] == 64'h0000_0200_0000_0002 && rx_words[at+2] == 1 &&
             rx_words[at+3] == -64'sd5 && rx_words[at+4] == 64'd77,
          "symbol record")
    end

    // measurement records for running channels with them enabled
    begin
      int c = 2;
      stage_start(c);
      command(c, OP_TRACK_JOINT, tag);
      wait_cycles(150);
      n_meas = record_count(REC_MEAS);
      @(posedge clk);
      #1;
      nco.meas_done = 1;
      nco.meas_time = 64'h0000_0300_0000_0001;
      @(posedge clk);
      #1;
      nco.meas_done = 0;
      wait_cycles(400);
      `CHECK(record_count(REC_MEAS) == n_meas + 1, "one measurement record")
      foreach (rx_start[k]) begin
        int at;
        at = rx_start[k];
        if (rx_words[at][63:60] == REC_MEAS) begin
          `CHECK(rx_words[at][55:48] == 7, "measurement record")
          `CHECK(rx_words[at][47:40] == c, "measurement record")
          `CHECK(rx_words[at+1] == 64'h0000_0300_0000_0001, "measurement record")
          `CHECK(rx_words[at+2] == {32'h1000_0002, 32'h2000_0002}, "measurement record")
          `CHECK(rx_words[at+3] == {18'h0, 14'h102, 32'h5000_0002}, "measurement record")
          `CHECK(rx_words[at+4] == {32'h6000_0002, 32'h3000_0002}, "measurement record")
          `CHECK(rx_words[at+5] == {4'h0, 7'd4, 7'd3, 7'd2, 7'd2, 32'h7000_0002},
                 "measurement record")
          `CHECK(rx_words[at+6][17:16] == ST_PULL_IN, "measurement record")
        end
      end
      command(c, OP_RELEASE, tag);
      expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    end

    // status records are kept with the stream held off while dumps are dropped
    hold_stream = 1;
    wait_cycles(10);
    dumps_before        = sent_dumps.size();
    dump_records_before = record_count(REC_DUMP);
    // dumps fill the FIFO first, so every status record below has to wait for space
    repeat (40) send_dump(2);
    for (int c = 0; c < NCH; c++) begin
      for (int n = 0; n < 4; n++) begin
        command(c, 9, tag);  // reserved opcode, rejected
        tags.push_back(tag);
        chans.push_back(c);
      end
    end
    wait_cycles(300);
    hold_stream = 0;
    wait_cycles(3000);
    foreach (tags[n]) expect_cpl(chans[n], tags[n], 9, CPL_REJECTED, RSN_RESERVED);
    rd('h030, drops);
    `CHECK(drops > 0, "no dump dropped with the stream held off")
    `CHECK(record_count(REC_DUMP
               ) - dump_records_before + int'(drops) == sent_dumps.size() - dumps_before,
               $sformatf("dump records %0d and drops %0d against %0d dumps", record_count(REC_DUMP
                         ) - dump_records_before, drops, sent_dumps.size() - dumps_before))
    `CHECK(dump_stall_max <= 24, $sformatf("dump port stalled %0d cycles", dump_stall_max))
    rd('h028, v);
    `CHECK(v[3], "record-dropped sticky")
    wr('h030, 0);
    rd('h030, v);
    `CHECK(v == 0, "DROP_DUMP not cleared")
    wr(base(2) + R_REC_EN, 0);
  endtask

  // every command completes once: no (channel, tag) pair has two status records
  task automatic check_unique();
    int seen[int];
    foreach (rx_start[k]) begin
      logic [63:0] h;
      h = rx_words[rx_start[k]];
      if (h[63:60] == REC_STATUS) begin
        int key;
        key = int'(h[47:40]) * 256 + int'(rx_words[rx_start[k]+1][7:0]);
        `CHECK(!seen.exists(key), $sformatf("two completions for channel %0d tag %0d", h[47:40],
                                            rx_words[rx_start[k]+1][7:0]))
        seen[key] = 1;
      end
    end
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    logic [31:0] v;
    logic [1:0] resp;
    int tag;
    wr(base(4) + R_REC_EN, 32'h1);
    wr('h024, 32'h1FF);
    stage_start(4);
    command(4, OP_TRACK_JOINT, tag);
    hold_stream = 1;
    fork
      repeat (6) send_dump(4);
    join_none
    wait_cycles(70);
    fork
      begin
        logic [1:0] r;
        write_reg(base(4) + R_CODE_RATE, 32'h1234, r);
      end
    join_none
    wait_cycles(2);
    @(posedge clk);
    #1;
    rst_n = 0;
    disable fork;
    dump.valid   = 0;
    // The handshake outputs fall in the cycle after E0, the edge that first samples rst_n low, and
    // irq in the cycle after E2. Requests presented from E0 on are taken at E3, the third edge after
    // the one that first samples rst_n high.
    @(posedge clk);
    #1;
    axil.awvalid = 1;
    axil.wvalid  = 1;
    axil.awaddr  = 14'(base(6) + R_CARR_PHASE);
    axil.wdata   = 32'h7777_7777;
    axil.wstrb   = 4'hF;
    axil.arvalid = 1;
    axil.araddr  = 14'h000;
    axil.bready  = 1;
    axil.rready  = 1;
    for (int edge_index = 1; edge_index < 4; edge_index++) begin
      @(posedge clk);
      `CHECK(!axil.awready && !axil.wready && !axil.arready && !dump.ready,
             "ready high during reset")
      `CHECK(!axis.tvalid, "tvalid high during reset")
      if (edge_index == 3) `CHECK(!irq, "irq high after E2 of the reset entry")
    end
    #1;
    rst_n = 1;
    hold_stream = 0;
    rx_words.delete();
    rx_cycles.delete();
    rx_start.delete();
    rx_next_seq = 0;
    repeat (3) begin
      @(posedge clk);
      `CHECK(!axil.awready && !axil.wready && !axil.arready, "ready high before E3 of the exit")
    end
    @(posedge clk);
    `CHECK(axil.awready && axil.wready && axil.arready, "transfer not accepted at E3 of the exit")
    #1;
    axil.awvalid = 0;
    axil.wvalid  = 0;
    axil.arvalid = 0;
    fork
      begin
        @(posedge clk iff axil.rvalid);
        `CHECK(axil.rdata == 32'h4C41_4F45 && axil.rresp == 0, "first read after reset")
      end
      begin
        @(posedge clk iff axil.bvalid);
        `CHECK(axil.bresp == 0, "first write after reset")
      end
    join
    #1;
    axil.bready = 0;
    axil.rready = 0;
    rd(base(6) + R_CARR_PHASE, v);
    `CHECK(v == 32'h7777_7777, "first write after reset lost")
    wr(base(6) + R_CARR_PHASE, 0);
    rd(base(4) + R_STATE, v);
    `CHECK(v == 0, "channel state after reset")
    rd(base(4) + R_REC_EN, v);
    `CHECK(v == 0, "REC_EN after reset")
    rd('h024, v);
    `CHECK(v == 0, "IRQ_ENABLE after reset")
    rd(base(4) + R_CODE_RATE, v);
    `CHECK(v == 0, "write abandoned by reset took effect")
    foreach (tag_next[c]) tag_next[c] = 0;
    foreach (nco_ch[c]) nco_ch[c].gen = 0;
    wait_cycles(10);
    // the unit works after reset
    stage_start(4);
    command(4, OP_TRACK_JOINT, tag);
    wait_cycles(150);
    send_report(4, RPT_LOCK);
    expect_cpl(4, tag, OP_TRACK_JOINT, CPL_DONE, RSN_NONE);
    command(4, OP_RELEASE, tag);
    expect_cpl(4, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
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

  // SECONDARY WIPE
  // STATE [16] and the measurement record's w6 [20] read 1 from the first dump of the run with its
  // wipe set, or from the commit of a start with the phase supplied. A sync report alone sets
  // nothing, because a retune committed on the sync boundary drops the update.
  task automatic wait_commit(int c, logic [7:0] gen);
    int n = 0;
    while (nco_ch[c].gen == gen && n < 4000) begin
      @(posedge clk);
      n++;
    end
    `CHECK(nco_ch[c].gen != gen, $sformatf("channel %0d: no commit", c))
    wait_cycles(10);
  endtask

  task automatic read_loop(int c, output loop_cfg_t lc);
    @(posedge clk);
    #1;
    loop_cfg.rd_chan = CHAN_W'(c);
    @(posedge clk);
    @(posedge clk);
    lc = loop_cfg.rd_data;
  endtask

  task automatic expect_wipe(int c, bit wipe, string when);
    logic [31:0] v;
    rd(base(c) + R_STATE, v);
    `CHECK(v[16] == wipe, $sformatf("channel %0d %s: STATE 0x%0h", c, when, v))
  endtask

  // measurement on every channel, checks w6 [20] of channel c
  task automatic expect_meas_wipe(int c, bit wipe, string when);
    int n;
    int at;
    n = record_count(REC_MEAS, c);
    @(posedge clk);
    #1;
    nco.meas_done = 1;
    nco.meas_time = time_now;
    @(posedge clk);
    #1;
    nco.meas_done = 0;
    wait_cycles(300);
    `CHECK(record_count(REC_MEAS, c) == n + 1, $sformatf("channel %0d %s: measurement record", c,
                                                           when))
    at = -1;
    foreach (rx_start[k]) begin
      if (rx_words[rx_start[k]][63:60] == REC_MEAS && rx_words[rx_start[k]][47:40] == 8'(c)) begin
        at = rx_start[k];
      end
    end
    if (at >= 0) begin
      `CHECK(rx_words[at+6][20] == wipe, $sformatf("channel %0d %s: measurement w6 0x%0h", c, when,
                                                    rx_words[at+6]))
    end
  endtask

  task automatic start_e5a(int c, bit phase, output int tag);
    logic [7:0] gen;
    stage_start(c);
    wr(base(c) + R_INTEG, 32'h0001_0101);  // N_INT 1, SYNC_EN
    wr(base(c) + R_SEC_PHASE, 32'h0001_0000);
    wr(base(c) + R_FLAGS, 32'(phase));
    gen = nco_ch[c].gen;
    command(c, OP_TRACK_E5A, tag);
    wait_commit(c, gen);
  endtask

  task automatic test_sec_wipe();
    int c = 7;
    int tag;
    int t2;
    logic [7:0] gen;
    loop_cfg_t lc;

    wr(base(c) + R_REC_EN, 32'h2);

    // sync report, then the dump that begins on the boundary of the sync update
    start_e5a(c, 1'b0, tag);
    read_loop(c, lc);
    `CHECK(lc.sync_en && !lc.sec_valid, "loop settings of the start without a phase")
    expect_wipe(c, 1'b0, "after the start");
    send_dump(c, 0);
    send_report(c, RPT_LOCK);
    expect_cpl(c, tag, OP_TRACK_E5A, CPL_DONE, RSN_NONE);
    send_report(c, RPT_SYNC, 32'd1);
    wait_cycles(20);
    expect_wipe(c, 1'b0, "after the sync report");
    expect_meas_wipe(c, 1'b0, "after the sync report");
    send_dump(c, 0);
    send_dump(c, 1, int'(nco_ch[c].gen) - 1);
    wait_cycles(5);
    expect_wipe(c, 1'b0, "after dumps without the wipe or of another generation");
    send_dump(c, 1);
    expect_wipe(c, 1'b1, "after the first wiped dump");
    expect_meas_wipe(c, 1'b1, "after the first wiped dump");

    // a mode change keeps the wipe and stages the phase as supplied
    gen = nco_ch[c].gen;
    command(c, OP_TRACK_JOINT, t2);
    wait_commit(c, gen);
    read_loop(c, lc);
    `CHECK(lc.sec_valid && lc.mode == MODE_JOINT, "loop settings of a mode change after sync")
    expect_wipe(c, 1'b1, "after the mode change");
    send_report(c, RPT_LOCK);
    expect_cpl(c, t2, OP_TRACK_JOINT, CPL_DONE, RSN_NONE);
    command(c, OP_RELEASE, tag);
    expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_wipe(c, 1'b0, "after the release");

    // a retune committed on the sync boundary drops the update and the channel searches again
    start_e5a(c, 1'b0, tag);
    expect_wipe(c, 1'b0, "after the restart");
    send_dump(c, 0);
    send_report(c, RPT_LOCK);
    expect_cpl(c, tag, OP_TRACK_E5A, CPL_DONE, RSN_NONE);
    send_report(c, RPT_SYNC, 32'd1);
    wr(base(c) + R_CARR_FREQ, 32'h0100_0000);
    wr(base(c) + R_CODE_RATE, 32'h1555_5555);
    wr(base(c) + R_SLEW, 0);
    command(c, OP_RETUNE, t2);
    expect_cpl(c, t2, OP_RETUNE, CPL_DONE, RSN_NONE);
    wait_cycles(10);
    read_loop(c, lc);
    `CHECK(lc.sync_en && !lc.sec_valid, "loop settings of a retune that dropped the sync update")
    expect_wipe(c, 1'b0, "after the retune");
    expect_meas_wipe(c, 1'b0, "after the retune");
    repeat (3) send_dump(c, 0);
    expect_wipe(c, 1'b0, "on the dumps of the retune");
    send_report(c, RPT_SYNC, 32'd1);
    send_dump(c, 0);
    expect_wipe(c, 1'b0, "after the second sync report");
    send_dump(c, 1);
    expect_wipe(c, 1'b1, "after the second sync");
    expect_meas_wipe(c, 1'b1, "after the second sync");

    // a retune after sync stages the phase as supplied
    command(c, OP_RETUNE, t2);
    expect_cpl(c, t2, OP_RETUNE, CPL_DONE, RSN_NONE);
    wait_cycles(10);
    read_loop(c, lc);
    `CHECK(lc.sec_valid, "loop settings of a retune after sync")
    expect_wipe(c, 1'b1, "after a retune in sync");
    command(c, OP_RELEASE, tag);
    expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_wipe(c, 1'b0, "after the second release");

    // a start with the phase supplied wipes from its commit
    hold_commits = 1;
    stage_start(c);
    wr(base(c) + R_SEC_PHASE, 32'h0001_0000);
    wr(base(c) + R_FLAGS, 32'h1);
    gen = nco_ch[c].gen;
    command(c, OP_TRACK_E5A, tag);
    wait_cycles(150);
    `CHECK(nco_ch[c].armed, "start with a phase not armed")
    expect_wipe(c, 1'b0, "with the start armed");
    hold_commits = 0;
    nco_ch[c].commit_in = 5;
    wait_commit(c, gen);
    expect_wipe(c, 1'b1, "after the start with a phase");
    read_loop(c, lc);
    `CHECK(lc.sec_valid, "loop settings of the start with a phase")
    send_report(c, RPT_LOCK);
    expect_cpl(c, tag, OP_TRACK_E5A, CPL_DONE, RSN_NONE);
    command(c, OP_RELEASE, tag);
    expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_wipe(c, 1'b0, "after the last release");
    wr(base(c) + R_FLAGS, 0);
    wr(base(c) + R_REC_EN, 0);
  endtask

  // CANCEL MEETS COMMIT
  // The NCO answers a cancel as committed in the cycle of the commit notice. A retune that
  // committed reached its goal and completes as done, a start that committed is superseded.
  // A locked channel takes a retune with commits held, then a release. The cancel finds the retune
  // committed, alone or, with notice set, together with its commit notice. Either way it is done.
  task automatic retune_meets_release(int c, bit notice);
    int tag;
    int release_tag;

    stage_start(c);
    command(c, OP_TRACK_JOINT, tag);
    wait_cycles(120);
    send_report(c, RPT_LOCK);
    expect_cpl(c, tag, OP_TRACK_JOINT, CPL_DONE, RSN_NONE);

    hold_commits       = 1;
    cancel_commits     = !notice;
    commit_with_answer = notice;
    command(c, OP_RETUNE, tag);
    wait_cycles(40);
    command(c, OP_RELEASE, release_tag);
    expect_cpl(c, tag, OP_RETUNE, CPL_DONE, RSN_NONE);
    expect_cpl(c, release_tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    expect_state(c, ST_IDLE);
    hold_commits       = 0;
    cancel_commits     = 0;
    commit_with_answer = 0;
  endtask

  task automatic test_cancel_meets_commit();
    int c = 8;
    int tag;
    int release_tag;

    retune_meets_release(c, 1'b1);

    hold_commits       = 1;
    commit_with_answer = 1;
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

  // LATE HANDOFF
  // A detection hands off only when its sample lies 64 to 2^32 samples ahead of the time control
  // sees when it takes the result, counted modulo 2^64. Otherwise the acquire fails as late, the
  // channel stays IDLE and nothing is armed, while the acquisition record is still sent.
  function automatic bit handoff_due(logic [63:0] time_at, logic [63:0] now);
    logic [63:0] lead;
    lead = time_at - now;
    return lead >= 64'd64 && lead <= 64'h1_0000_0000;
  endfunction

  function automatic int start_requests(int c);
    int n = 0;
    foreach (nco_last_req[k]) begin
      if (nco_last_req[k].chan == CHAN_W'(c) && nco_last_req[k].kind == NREQ_START) n++;
    end
    return n;
  endfunction

  // Acquire with a detection on channel c and check the outcome against the rule. The result is
  // presented as acq_time_mode sets, and want_handoff names the side of the rule the case is for.
  task automatic acquire_and_check(int c, bit want_handoff);
    int tag;
    int release_tag;
    int starts;
    int acq_records;
    int at;
    bit handoff;
    logic [31:0] count;
    logic [31:0] v;

    acq_outcome = 0;
    acq_records = record_count(REC_ACQ, c);
    starts      = start_requests(c);
    rd(base(c) + R_CPL_COUNT, count);
    take_chan = -1;
    command(c, OP_ACQUIRE, tag);
    for (int n = 0; n < 20000 && take_chan != c; n++) @(posedge clk);
    `CHECK(take_chan == c, $sformatf("channel %0d: result never taken", c))
    if (acq_time_mode == 1) begin
      `CHECK(take_time_at - take_now == acq_lead, $sformatf(
             "result taken with lead 0x%0h, meant 0x%0h", take_time_at - take_now, acq_lead))
    end
    handoff = handoff_due(take_time_at, take_now);
    `CHECK(handoff == want_handoff, $sformatf("handoff sample 0x%0h at 0x%0h is on the wrong side",
                                              take_time_at, take_now))
    if (handoff) begin
      expect_cpl(c, tag, OP_ACQUIRE, CPL_DONE, RSN_NONE);
      `CHECK(start_requests(c) == starts + 1, "no start for a handoff in time")
      `CHECK(nco_ch[c].cfg.start_time == take_time_at, "handoff start sample")
      expect_state(c, ST_PULL_IN);
      command(c, OP_RELEASE, release_tag);
      expect_cpl(c, release_tag, OP_RELEASE, CPL_DONE, RSN_NONE);
      count = count + 2;
    end else begin
      expect_cpl(c, tag, OP_ACQUIRE, CPL_FAILED, RSN_HANDOFF_LATE);
      expect_state(c, ST_IDLE);
      `CHECK(start_requests(c) == starts, "start requested for a late handoff")
      `CHECK(!nco_ch[c].armed, "NCO armed by a late handoff")
      rd(base(c) + R_LAST_STATUS, v);
      `CHECK(v == {12'h0, 4'(RSN_HANDOFF_LATE), 4'(CPL_FAILED), 4'(OP_ACQUIRE), 8'(tag)},
             $sformatf("LAST_STATUS 0x%0h after a late handoff", v))
      count = count + 1;
    end
    for (int n = 0; n < 2000 && record_count(REC_ACQ, c) == acq_records; n++) @(posedge clk);
    `CHECK(record_count(REC_ACQ, c) == acq_records + 1, "acquisition record missing")
    at = -1;
    foreach (rx_start[k]) begin
      if (rx_words[rx_start[k]][63:60] == REC_ACQ && rx_words[rx_start[k]][47:40] == c) begin
        at = rx_start[k];
      end
    end
    if (at >= 0) begin
      `CHECK(rx_words[at+1] == take_time_at && rx_words[at+4][56] && rx_words[at+5] == 64'(tag),
             "acquisition record of the handoff")
    end
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v == count, $sformatf("CPL_COUNT %0d, expected %0d", v, count))
  endtask

  task automatic test_handoff_leads();
    int c = 14;
    int other = 15;
    int tag;
    int other_tag;
    logic [63:0] leads[$];
    bit due[$];

    stage_start(c);

    // the lead at the take, on both sides of each limit
    leads = '{64'd64, 64'd63, 64'd65, 64'd0, '1, 64'd300, 64'h1_0000_0000, 64'h1_0000_0001,
              64'h8000_0000_0000_0000, 64'hFFFF_FF00_0000_0000};
    due   = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
    acq_time_mode = 1;
    foreach (leads[n]) begin
      acq_lead = leads[n];
      acquire_and_check(c, due[n]);
    end


    // The result carries a lead of 256 samples when sent and waits for the evaluator, which is
    // held by an NCO request of another channel that is not taken.
    acq_time_mode = 2;
    acq_lead      = 64'd256;
    stage_start(other);
    for (int n = 0; n < 3; n++) begin
      int stall;
      stall = (n == 0) ? 100 : (n == 1) ? 250 : 2000;
      acq_hold = 1;
      acq_req_at[c] = 0;
      fork
        acquire_and_check(c, n == 0);
        begin
          while (acq_req_at[c] == 0) @(posedge clk);
          nco_stall = 1;
          command(other, OP_TRACK_JOINT, other_tag);
          wait_cycles(60);
          acq_hold = 0;
          while (!acq.res_valid) @(posedge clk);
          wait_cycles(3 * stall);
          nco_stall = 0;
        end
      join
      command(other, OP_RELEASE, tag);
      expect_cpl(other, other_tag, OP_TRACK_JOINT, CPL_SUPERSEDED, RSN_NONE);
      expect_cpl(other, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    end
    acq_time_mode = 0;
  endtask

  // the receiver time wraps during this one, so its scenario starts near the wrap
  task automatic test_handoff_late();
    int c = 14;

    test_handoff_leads();

    // across the wrap: ahead, then passed
    stage_start(c);
    acq_time_mode = 1;
    while (time_now < 64'hFFFF_FFFF_FFFF_FF00) @(posedge clk);
    acq_lead = 64'd1000;
    acquire_and_check(c, 1'b1);
    while (time_now >= 64'h8000_0000_0000_0000) @(posedge clk);
    acq_lead = -64'sd4000;
    acquire_and_check(c, 1'b0);
    `CHECK(take_time_at > take_now, "the passed sample did not lie across the wrap")
    acq_time_mode = 0;
  endtask

  // TIME LOAD DURING AN ACQUISITION
  // A CTRL write with TIME_LOAD accepted in cycle W fails an acquire with reason 7 when the
  // request was handed to the engine in a cycle A <= W and control takes the result in a cycle
  // T > W. The channel returns to IDLE, no start is requested and the acquisition record is sent.
  task automatic time_load();
    wr(R_CTRL, 32'h2);
  endtask

  // index of the acquisition record of (chan, tag), -1 when absent
  function automatic int find_acq_record(int chan, int tag);
    int found = -1;
    foreach (rx_start[k]) begin
      logic [63:0] h = rx_words[rx_start[k]];
      if (h[63:60] == REC_ACQ && h[47:40] == 8'(chan) && rx_words[rx_start[k]+5][7:0] == 8'(tag))
        found = rx_start[k];
    end
    return found;
  endfunction

  // poll for the acquisition record of (c, tag) for up to limit cycles
  task automatic wait_acq_record(int c, int tag, int limit, output int at);
    at = -1;
    for (int n = 0; n < limit && at < 0; n++) begin
      at = find_acq_record(c, tag);
      if (at < 0) @(posedge clk);
    end
  endtask

  // the outcome of an acquire whose result was taken: failed by the time load, or handed off
  task automatic check_tload_outcome(int c, int tag, bit loaded, int starts, bit detected,
                                     logic [31:0] count);
    logic [31:0] v;
    int at;
    if (loaded) begin
      expect_cpl(c, tag, OP_ACQUIRE, CPL_FAILED, RSN_TIME_LOAD);
      expect_state(c, ST_IDLE);
      `CHECK(start_requests(c) == starts, $sformatf("channel %0d: start requested after a load", c))
      `CHECK(!nco_ch[c].armed, $sformatf("channel %0d: NCO armed after a load", c))
      rd(base(c) + R_LAST_STATUS, v);
      `CHECK(v == {12'h0, 4'(RSN_TIME_LOAD), 4'(CPL_FAILED), 4'(OP_ACQUIRE), 8'(tag)},
             $sformatf("channel %0d: LAST_STATUS 0x%0h after a load", c, v))
    end else begin
      expect_cpl(c, tag, OP_ACQUIRE, CPL_DONE, RSN_NONE);
      `CHECK(start_requests(c) == starts + 1, $sformatf("channel %0d: no handoff start", c))
      expect_state(c, ST_PULL_IN);
      command(c, OP_RELEASE, at);
      expect_cpl(c, at, OP_RELEASE, CPL_DONE, RSN_NONE);
      count = count + 1;
    end
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v == count + 1, $sformatf("channel %0d: CPL_COUNT %0d, expected %0d", c, v, count + 1))
    wait_acq_record(c, tag, 2000, at);
    `CHECK(at >= 0, $sformatf("channel %0d tag %0d: acquisition record missing", c, tag))
    if (at >= 0) begin
      `CHECK(rx_words[at+4][56] == detected && rx_words[at+4][57] == 1'b0,
             $sformatf("channel %0d: acquisition record flags", c))
    end
  endtask

  // A search that a load meets in its middle, with a detection and without, once with the
  // handoff sample also passed.
  task automatic tload_mid_search(int c, int outcome, bit late);
    int tag;
    int starts;
    logic [31:0] count;
    logic [31:0] searches;
    logic [31:0] v;

    acq_outcome = outcome;
    if (late) begin
      acq_time_mode = 1;
      acq_lead      = 64'd10;
    end else begin
      acq_time_at = time_now + 64'd100000;
    end
    starts = start_requests(c);
    rd(base(c) + R_CPL_COUNT, count);
    rd(R_ACQ_COUNT, searches);
    acq_hold_ch[c] = 1;
    acq_req_at[c]  = 0;
    command(c, OP_ACQUIRE, tag);
    while (acq_req_at[c] == 0) @(posedge clk);
    wait_cycles($urandom_range(1, 40));
    expect_state(c, ST_ACQUIRING);
    time_load();
    wait_cycles($urandom_range(1, 40));
    take_chan = -1;
    acq_hold_ch[c] = 0;
    for (int n = 0; n < 4000 && take_chan != c; n++) @(posedge clk);
    `CHECK(take_chan == c, $sformatf("channel %0d: result never taken", c))
    if (late) begin
      `CHECK(!handoff_due(take_time_at, take_now), "the handoff sample of the late case is ahead")
    end
    check_tload_outcome(c, tag, 1'b1, starts, outcome == 0, count);
    rd(R_ACQ_COUNT, v);
    `CHECK(v == searches + 1, $sformatf("ACQ_COUNT %0d, expected %0d", v, searches + 1))
    acq_time_mode = 0;
    acq_outcome   = 0;
  endtask

  // The request is handed to the engine d cycles after the cycle in which the load is accepted.
  // The request waits with the engine's ready held low, and ready is raised for one cycle after
  // the ready model has driven it.
  task automatic tload_at_request(int c, int d);
    int tag;
    int starts;
    logic [31:0] count;
    longint unsigned accepted;

    acq_outcome = 0;
    acq_time_at = time_now + 64'd100000;
    starts = start_requests(c);
    rd(base(c) + R_CPL_COUNT, count);
    acq_stall = 1;
    acq_req_at[c] = 0;
    command(c, OP_ACQUIRE, tag);
    while (!acq.req_valid) @(posedge clk);
    fast_bus = 1;
    @(posedge clk);
    fork
      begin
        wait_cycles(2);
        time_load();
        accepted = write_accepted;
      end
      begin
        wait_cycles(2 + d);
        #2;
        acq.req_ready = 1'b1;
        @(posedge clk);
      end
    join
    fast_bus  = 0;
    acq_stall = 0;
    while (acq_req_at[c] == 0) @(posedge clk);
    `CHECK(acq_req_at[c] - accepted == longint'(d),
           $sformatf("request taken %0d cycles after the load, meant %0d",
                     acq_req_at[c] - accepted, d))
    check_tload_outcome(c, tag, d <= 0, starts, 1'b1, count);
  endtask

  // Control takes the result d cycles after the cycle in which the load is accepted. A load that
  // does not count reaches the armed handoff start, which the NCO model then fails as the NCO unit
  // does on a time load.
  task automatic tload_at_take(int c, int d);
    int tag;
    int starts;
    logic [31:0] count;
    longint unsigned accepted;

    acq_outcome = 0;
    acq_time_at = time_now + 64'd100000;
    starts = start_requests(c);
    rd(base(c) + R_CPL_COUNT, count);
    acq_hold_ch[c] = 1;
    acq_req_at[c]  = 0;
    command(c, OP_ACQUIRE, tag);
    while (acq_req_at[c] == 0) @(posedge clk);
    @(posedge clk);
    acq_ch[c].res_in = 0;
    fast_bus = 1;
    take_chan = -1;
    @(posedge clk);
    fork
      begin
        wait_cycles(2);
        time_load();
        accepted = write_accepted;
      end
      begin
        wait_cycles(1 + d);
        #2;
        acq_hold_ch[c] = 0;
      end
    join
    fast_bus = 0;
    for (int n = 0; n < 200 && take_chan != c; n++) @(posedge clk);
    `CHECK(take_chan == c, $sformatf("channel %0d: result never taken", c))
    `CHECK(take_cycle - accepted == longint'(d), $sformatf(
           "result taken %0d cycles after the load, meant %0d", take_cycle - accepted, d))
    if (d <= 0) begin
      // the load reaches the armed start
      fail_next_start = 1;
      expect_cpl(c, tag, OP_ACQUIRE, CPL_FAILED, RSN_TIME_LOAD);
      expect_state(c, ST_IDLE);
      `CHECK(start_requests(c) == starts + 1,
             $sformatf("channel %0d: no handoff start for a load after the take", c))
      `CHECK(!fail_next_start, "the armed start was not failed")
      fail_next_start = 0;
    end else begin
      check_tload_outcome(c, tag, 1'b1, starts, 1'b1, count);
    end
  endtask

  // LOADED SAMPLE AROUND A HANDOFF
  // The NCO model issues the loaded sample in cycle P = T + d, T being the cycle in which control
  // takes a detection whose handoff sample lies 100,000 samples ahead. The jump of 2^40 puts that
  // sample far behind the loaded time, so a lead measured against it is late. No TIME_LOAD write is
  // made, so the acquire's own time-load rule never applies.
  //
  //   d        outcome                              rule
  //   -3..-1   failed, reason 8, no start request   the lead is taken against the time of cycle T,
  //                                                 which is already the loaded time (Commands,
  //                                                 handoff rule, and Where requests meet, a start
  //                                                 checked after the loaded sample is issued)
  //   0        failed, reason 8, no start request   in cycle P the counter already holds the loaded
  //                                                 time plus one (Datapath arithmetic, Slot
  //                                                 sequencer and receiver time), so as above
  //   1..6     failed, reason 7                     the lead was checked under the old time. A
  //                                                 start not armed when the sample passes the
  //                                                 channel's slot fails with nothing requested
  //                                                 (Where requests meet, a start being decided),
  //                                                 and one armed by then is dropped by the NCO
  //                                                 unit (an armed start)
  //   every d  exactly one completion, the acquisition record with the result's time, the channel
  //            IDLE, nothing armed or running after the load, CPL_COUNT and ACQ_COUNT up by one
  //
  // The specification gives no cycle count from the take to the start request, so for d of 1 to 6
  // both sides are accepted: no request, or one request taken no later than cycle P + slot. A
  // request taken after that cycle was armed under the old time after the sweep and fails the case.
  task automatic tload_at_handoff(int c, int d);
    int tag;
    int requested;
    int at;
    int starts;
    int code;
    int reason;
    int expect_reason;
    bit late;
    logic [31:0] count;
    logic [31:0] searches;
    logic [31:0] v;
    longint unsigned release_at;

    late = d <= 0;
    expect_reason = late ? RSN_HANDOFF_LATE : RSN_TIME_LOAD;
    acq_outcome = 0;
    acq_time_mode = 0;
    acq_time_at = time_now + 64'd100000;
    starts = start_requests(c);
    rd(base(c) + R_CPL_COUNT, count);
    rd(R_ACQ_COUNT, searches);
    load_escaped[c] = 0;
    load_pulse_at = 0;
    load_jump = 64'h0000_0100_0000_0000;
    nco_ready = 1;
    acq_hold_ch[c] = 1;
    acq_req_at[c] = 0;
    command(c, OP_ACQUIRE, tag);
    while (acq_req_at[c] == 0) @(posedge clk);
    @(posedge clk);
    acq_ch[c].res_in = 0;
    take_chan = -1;

    // result offered in release_at + 1, taken there, loaded sample in release_at + 1 + d
    #1;
    release_at = cycle + 6;
    load_cycle = release_at + 1 + longint'(d);
    while (cycle < release_at) begin
      @(posedge clk);
      #1;
    end
    #1;
    acq_hold_ch[c] = 0;
    while (cycle <= load_cycle + 4 || cycle <= release_at + 8) @(posedge clk);
    load_cycle = 0;

    `CHECK(take_chan == c, $sformatf("channel %0d: result never taken", c))
    `CHECK(load_pulse_at != 0, $sformatf("channel %0d d %0d: no loaded sample", c, d))
    `CHECK(longint'(load_pulse_at) - longint'(take_cycle) == longint'(d), $sformatf(
           "channel %0d: loaded sample %0d cycles after the take, meant %0d", c,
           longint'(load_pulse_at) - longint'(take_cycle), d))
    `CHECK(handoff_due(take_time_at, take_now) == !late, $sformatf(
           "channel %0d d %0d: lead 0x%0h at the take", c, d, take_time_at - take_now))

    // completion
    wait_status(c, tag, 4000, at);
    code   = -1;
    reason = -1;
    `CHECK(at >= 0, $sformatf("channel %0d d %0d: %s", c, d,
                              at == -1 ? "no completion" : "two completions"))
    if (at >= 0) begin
      code   = int'(rx_words[at+1][15:12]);
      reason = int'(rx_words[at+1][19:16]);
      `CHECK(code == CPL_FAILED && reason == expect_reason && rx_words[at+1][11:8] == OP_ACQUIRE,
             $sformatf("channel %0d d %0d: completion %0d reason %0d, expected %0d %0d", c, d,
                       code, reason, CPL_FAILED, expect_reason))
    end
    wait_cycles(100);
    `CHECK(find_status(c, tag) == at, $sformatf("channel %0d d %0d: second completion", c, d))

    // start request and NCO model
    requested = start_requests(c) - starts;
    if (late) begin
      `CHECK(requested == 0, $sformatf("channel %0d d %0d: start requested for a late handoff", c,
                                       d))
    end else begin
      `CHECK(requested <= 1, $sformatf("channel %0d d %0d: %0d start requests", c, d, requested))
      `CHECK(!load_escaped[c], $sformatf(
             "channel %0d d %0d: start taken %0d cycles after the loaded sample, slot %0d", c, d,
             longint'(nco_req_at[c]) - longint'(load_pulse_at), c % SLOTS))
    end
    `CHECK(!nco_ch[c].armed && !nco_ch[c].running,
           $sformatf("channel %0d d %0d: NCO armed %0d running %0d after the load", c, d,
                     nco_ch[c].armed, nco_ch[c].running))

    // registers
    rd(base(c) + R_STATE, v);
    `CHECK(v[1:0] == ST_IDLE, $sformatf("channel %0d d %0d: state %0d", c, d, v[1:0]))
    rd(base(c) + R_LAST_STATUS, v);
    `CHECK(v == {12'h0, 4'(expect_reason), 4'(CPL_FAILED), 4'(OP_ACQUIRE), 8'(tag)},
           $sformatf("channel %0d d %0d: LAST_STATUS 0x%0h", c, d, v))
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v == count + 1, $sformatf("channel %0d d %0d: CPL_COUNT %0d, expected %0d", c, d, v,
                                     count + 1))
    rd(R_ACQ_COUNT, v);
    `CHECK(v == searches + 1, $sformatf("ACQ_COUNT %0d, expected %0d", v, searches + 1))

    // acquisition record
    wait_acq_record(c, tag, 2000, at);
    `CHECK(at >= 0, $sformatf("channel %0d d %0d: acquisition record missing", c, d))
    if (at >= 0) begin
      `CHECK(rx_words[at+1] == take_time_at && rx_words[at+4][56] && !rx_words[at+4][57],
             $sformatf("channel %0d d %0d: acquisition record", c, d))
    end

    $display("handoff load on channel %0d, d %0d: completion %0d reason %0d, start request %s", c,
             d, code, reason, requested == 0 ? "none" : $sformatf(
             "taken %0d cycles from the loaded sample", longint'(nco_req_at[c]) -
             longint'(load_pulse_at)));

    // a start that escaped the load is running, and the next case needs the channel IDLE
    rd(base(c) + R_STATE, v);
    if (v[1:0] != ST_IDLE) begin
      nco_ready = 0;
      command(c, OP_RELEASE, at);
      expect_cpl(c, at, OP_RELEASE, CPL_DONE, RSN_NONE);
    end
    nco_ready = 0;
    load_pulse_at = 0;
  endtask

  task automatic test_tload_handoff();
    for (int c = 21; c < 21 + SLOTS; c++) begin
      stage_start(c);
      for (int d = -3; d <= 6; d++) tload_at_handoff(c, d);
    end
  endtask

  // Two searches in flight, the second held as if it waited for the engine, and a third acquire
  // handed over after the load.
  task automatic tload_two_searches();
    int first = 16;
    int second = 17;
    int third = 18;
    int tag[3];
    int starts[3];
    logic [31:0] count[3];
    int chans[3];

    chans = '{first, second, third};
    acq_outcome = 0;
    acq_time_at = time_now + 64'd100000;
    foreach (chans[k]) begin
      stage_start(chans[k]);
      starts[k] = start_requests(chans[k]);
      rd(base(chans[k]) + R_CPL_COUNT, count[k]);
      acq_hold_ch[chans[k]] = 1;
      acq_req_at[chans[k]] = 0;
    end
    command(first, OP_ACQUIRE, tag[0]);
    command(second, OP_ACQUIRE, tag[1]);
    while (acq_req_at[first] == 0 || acq_req_at[second] == 0) @(posedge clk);
    acq_stall = 1;
    command(third, OP_ACQUIRE, tag[2]);
    while (!acq.req_valid) @(posedge clk);
    time_load();
    wait_cycles(5);
    acq_stall = 0;
    while (acq_req_at[third] == 0) @(posedge clk);
    acq_hold_ch[first] = 0;
    wait_cycles(300);
    acq_hold_ch[third] = 0;
    wait_cycles(300);
    acq_hold_ch[second] = 0;
    check_tload_outcome(first, tag[0], 1'b1, starts[0], 1'b1, count[0]);
    check_tload_outcome(second, tag[1], 1'b1, starts[1], 1'b1, count[1]);
    check_tload_outcome(third, tag[2], 1'b0, starts[2], 1'b1, count[2]);
  endtask

  task automatic test_tload_acq();
    int c = 19;

    stage_start(c);
    tload_mid_search(c, 0, 1'b0);
    tload_mid_search(c, 1, 1'b0);
    tload_mid_search(c, 0, 1'b1);
    for (int d = -2; d <= 2; d++) tload_at_request(c, d);
    for (int d = -1; d <= 2; d++) tload_at_take(c, d);
    test_tload_handoff();
    tload_two_searches();
  endtask

  // TIME LOAD AGAINST A START
  // The loaded sample is issued about d cycles after the CMD write of a start, and moves the time so
  // far ahead that the start is out of range under the new time. A start checked after the load
  // is rejected for range, any other fails with reason 7, and none is armed after the load has
  // swept its slot. The rejections must all come before the failures in d.
  task automatic tload_start(int c, int d, output int reason);
    int tag;
    int at;
    int starts;
    logic [31:0] count;
    logic [31:0] v;

    stage_start(c);
    rd(base(c) + R_CPL_COUNT, count);
    starts = start_requests(c);
    load_escaped[c] = 0;
    load_pulse_at = 0;
    load_jump = 64'h0000_0100_0000_0000;
    fast_bus = 1;
    nco_ready = 1;
    @(posedge clk);
    load_cycle = cycle + 2 + longint'(d + 2);
    wait_cycles(3);
    command(c, OP_TRACK_E5A, tag);
    d = int'(longint'(load_cycle) - longint'(write_accepted));
    while (cycle <= load_cycle + 4) @(posedge clk);
    load_cycle = 0;
    fast_bus = 0;

    reason = -1;
    if (load_escaped[c]) begin
      errors++;
      $error("channel %0d load at %0d: start armed %0d cycles after the load pulse", c, d,
             nco_req_at[c] - load_pulse_at);
      nco_ready = 0;
      command(c, OP_RELEASE, at);
      expect_cpl(c, at, OP_RELEASE, CPL_DONE, RSN_NONE);
      return;
    end

    wait_status(c, tag, 4000, at);
    nco_ready = 0;
    `CHECK(at >= 0, $sformatf("channel %0d tag %0d: %s", c, tag,
                              at == -1 ? "no completion" : "two completions"))
    if (at >= 0) begin
      reason = int'(rx_words[at+1][19:16]);
      `CHECK((rx_words[at+1][15:12] == 4'(CPL_REJECTED) && reason == RSN_RANGE) ||
             (rx_words[at+1][15:12] == 4'(CPL_FAILED) && reason == RSN_TIME_LOAD),
             $sformatf("channel %0d load at %0d: completion %0d reason %0d", c, d,
                       rx_words[at+1][15:12], reason))
    end
    wait_cycles(80);
    `CHECK(find_status(c, tag) == at, $sformatf("channel %0d load at %0d: second completion", c, d))
    expect_state(c, ST_IDLE);
    `CHECK(!nco_ch[c].armed, $sformatf("channel %0d load at %0d: NCO left armed", c, d))
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v == count + 1, $sformatf("channel %0d: CPL_COUNT %0d, expected %0d", c, v, count + 1))
    if (reason == RSN_RANGE) begin
      `CHECK(start_requests(c) == starts, $sformatf("channel %0d: start requested", c))
    end
  endtask

  task automatic test_tload_start();
    int reason;
    bit failed_seen;
    int first_fail[SLOTS];

    for (int c = 3; c < 3 + SLOTS; c++) begin
      failed_seen = 0;
      first_fail[c%SLOTS] = -1;
      for (int d = -2; d <= 14; d++) begin
        tload_start(c, d, reason);
        if (reason == RSN_TIME_LOAD && !failed_seen) first_fail[c%SLOTS] = d;
        `CHECK(!(failed_seen && reason == RSN_RANGE),
               $sformatf("channel %0d: range rejection after a failure, load at %0d", c, d))
        failed_seen = failed_seen || reason == RSN_TIME_LOAD;
      end
      `CHECK(first_fail[c%SLOTS] > -2, $sformatf("channel %0d: no rejection in the sweep", c))
      `CHECK(failed_seen, $sformatf("channel %0d: no failure in the sweep", c))
    end
    `CHECK(first_fail[0] == first_fail[1] && first_fail[1] == first_fail[2],
           "the check cycle depends on the slot")
  endtask

  // CODE WRITE AGAINST EVALUATION
  // A burst either writes the whole code before the command takes effect, which waits for it, or is
  // refused. One accepted up to two cycles after the CMD write is written, a later one is refused.
  task automatic test_code_gate(int rounds = 48);
    int c = 9;
    int okay = 0;
    int refused = 0;
    int waited = 0;

    acq_outcome = 1;
    for (int k = 0; k < rounds; k++) begin
      int op;
      int tag;
      int release_tag;
      int burst_delay;
      int cmd_delay;
      int beats;
      int offset;
      longint unsigned cmd_at;
      longint unsigned taken_at;
      burst_t b;

      op = (k % 2 == 0) ? OP_ACQUIRE : OP_TRACK_JOINT;
      if (!ACQ) op = OP_TRACK_JOINT;
      stage_start(c);
      for (int n = 0; n < 1000 && !code_ctl.code_idle[c]; n++) @(posedge clk);
      `CHECK(code_ctl.code_idle[c], "gate closed on an idle channel")
      offset      = $urandom_range(0, 50) - 12;
      cmd_delay   = (offset < 0) ? -offset : 0;
      burst_delay = (offset < 0) ? 0 : offset;
      beats       = $urandom_range(1, 24);
      nco_req_at[c] = 0;
      acq_req_at[c] = 0;
      fork
        begin
          wait_cycles(cmd_delay);
          command(c, op, tag);
          cmd_at = write_accepted;
        end
        begin
          wait_cycles(burst_delay);
          code_burst(c, beats, b);
        end
        if (op == OP_ACQUIRE) begin
          acq_stall = 1;
          wait_cycles($urandom_range(10, 60));
          acq_stall = 0;
        end
      join
      taken_at = b.taken;

      if (op == OP_ACQUIRE) begin
        expect_cpl(c, tag, op, CPL_FAILED, RSN_NO_DETECTION);
        `CHECK(acq_req_at[c] != 0, "no acquisition request")
        if (b.okay) begin
          `CHECK(acq_req_at[c] > b.ended, $sformatf(
                 "search requested in cycle %0d, burst ended in cycle %0d", acq_req_at[c], b.ended))
        end
      end else begin
        for (int n = 0; n < 4000 && nco_req_at[c] == 0; n++) @(posedge clk);
        `CHECK(nco_req_at[c] != 0, "no start request")
        if (b.okay) begin
          `CHECK(nco_req_at[c] > b.ended, $sformatf(
                 "start requested in cycle %0d, burst ended in cycle %0d", nco_req_at[c], b.ended))
        end
        command(c, OP_RELEASE, release_tag);
        expect_cpl(c, tag, op, CPL_SUPERSEDED, RSN_NONE);
        expect_cpl(c, release_tag, OP_RELEASE, CPL_DONE, RSN_NONE);
      end
      expect_state(c, ST_IDLE);

      `CHECK(b.okay == (taken_at <= cmd_at + 2), $sformatf(
             "burst taken %0d cycles after the CMD write answered %s", longint'(taken_at - cmd_at),
             b.okay ? "OKAY" : "SLVERR"))
      if (b.okay) okay++;
      else refused++;
      if (b.okay && b.ended >= cmd_at) waited++;
    end
    acq_outcome = 0;
    $display("%0d bursts written, %0d refused, %0d waited for", okay, refused, waited);
    `CHECK(okay > 0 && refused > 0 && waited > 0, "a side of the rule was never reached")
  endtask

  // CMD WITH PARTIAL STROBES
  // Such a write answers SLVERR and queues nothing, even to a full queue.
  task automatic test_cmd_strobes();
    int c = 12;
    int tag;
    int tags[4];
    int statuses;
    logic [1:0] resp;
    logic [31:0] count;
    logic [31:0] v;

    wr('h020, '1);
    wr('h028, '1);
    rd(base(c) + R_CPL_COUNT, count);
    statuses = record_count(REC_STATUS, c);
    for (int strb = 0; strb < 15; strb++) begin
      tag = tag_next[c];
      tag_next[c] = (tag_next[c] + 1) % 256;
      write_reg(base(c) + R_CMD, 32'(OP_RELEASE) | 32'(tag << 8), resp, 4'(strb));
      `CHECK(resp == 2'b10, $sformatf("CMD with strobes %b answered %0d", 4'(strb), resp))
      rd(base(c) + R_STATE, v);
      `CHECK(v[7:4] == 0, $sformatf("STATE 0x%0h after a CMD with strobes %b", v, 4'(strb)))
    end
    wait_cycles(200);
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v == count, "completion of a CMD with partial strobes")
    `CHECK(record_count(REC_STATUS, c) == statuses, "status record of a CMD with partial strobes")
    rd('h020, v);
    `CHECK(v[0] == 0 && v[2] == 0, $sformatf("IRQ_STATUS 0x%0h", v))

    // all four strobes make a command
    command(c, OP_RELEASE, tag);
    expect_cpl(c, tag, OP_RELEASE, CPL_DONE, RSN_NONE);
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v == count + 1, "CPL_COUNT after a whole CMD write")

    // a full queue is not reported for a partial write
    busy_request[c] = 1'b1;
    wait_cycles(4);
    foreach (tags[n]) command(c, OP_RELEASE, tags[n]);
    tag = tag_next[c];
    tag_next[c] = (tag_next[c] + 1) % 256;
    write_reg(base(c) + R_CMD, 32'(OP_RELEASE) | 32'(tag << 8), resp, 4'b0111);
    `CHECK(resp == 2'b10, "partial CMD to a full queue accepted")
    rd(base(c) + R_STATE, v);
    `CHECK(v[6:4] == 4 && !v[18], $sformatf("STATE 0x%0h after a partial CMD to a full queue", v))
    rd('h028, v);
    `CHECK(!v[1], "queue-full sticky set by a partial CMD")
    busy_request[c] = 1'b0;
    foreach (tags[n]) expect_cpl(c, tags[n], OP_RELEASE, CPL_DONE, RSN_NONE);
    wait_cycles(100);
    `CHECK(find_status(c, tag) == -1, "partial CMD completed")
    rd(base(c) + R_CPL_COUNT, v);
    `CHECK(v == count + 5, "CPL_COUNT after the full queue")
  endtask

  // SEQUENCE
  // Every test is called in a fork of its own. Verilator then builds each test as a function of its
  // own, where it would inline them all into the one function of this initial block, whose 12 MB
  // file took over 40 minutes to compile for coverage.
  int unsigned seed;

  string scenario;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    void'($urandom(seed));
    build_map();
    foreach (tag_next[c]) tag_next[c] = 0;

    // the time carries into the upper word early in this run
    if (scenario == "time_capture") time_now = 64'h0000_0003_FFFF_FE00;
    // and wraps in this one
    if (scenario == "handoff_late") time_now = 64'hFFFF_FFFF_FFFF_E000;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1;
    wait_cycles(5);

    case (scenario)
      "all":                 fork run_all(); join
      "time_capture":        fork test_time_capture(); join
      "event_drops":         fork test_event_drops(); join
      "cancel_meets_commit": fork test_cancel_meets_commit(); join
      "handoff_late":        fork test_handoff_late(); join
      "tload_acq":           fork test_tload_acq(); join
      "tload_start":         fork test_tload_start(); join
      "code_gate":           fork test_code_gate(); join
      "cmd_strobes":         fork test_cmd_strobes(); join
      "sec_wipe":            fork test_sec_wipe(); join
      "eval_bound":          fork test_eval_bound(); join
      default: begin
        errors++;
        $error("unknown scenario %s", scenario);
      end
    endcase

    wait_cycles(100);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  task automatic run_all();
    $display("registers");
    fork test_registers(); join
    fork test_same_cycle(); join
    $display("interrupts and time");
    fork test_irq(); join
    $display("bound");
    fork test_bound(); join
    $display("command matrix");
    fork test_command_matrix(); join
    $display("start ranges");
    fork test_start_ranges(); join
    $display("tracking");
    fork test_tracking(); join
    $display("acquisition");
    fork test_acquisition(); join
    $display("queue full");
    fork test_queue_full(); join
    $display("late handoff, code gate and CMD strobes");
    fork if (ACQ) test_handoff_leads(); join
    fork if (ACQ) test_tload_acq(); join
    fork test_code_gate(24); join
    fork test_cmd_strobes(); join
    $display("records");
    fork test_records(); join
    fork check_unique(); join
    $display("reset");
    fork test_reset(); join
    $display("secondary wipe");
    fork test_sec_wipe(); join
    fork check_unique(); join
  endtask

  initial begin
    #20ms;
    $error("watchdog");
    $finish;
  end

endmodule

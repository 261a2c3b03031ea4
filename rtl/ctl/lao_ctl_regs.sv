// AXI4-Lite register file of the control unit.
module lao_ctl_regs
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter  int unsigned NUM_ENGINES  = 8,
    parameter  bit          ACQ_EN       = 1'b1,
    parameter  bit          DATA_TAPS_EN = 1'b1,
    parameter  bit          VEVL_TAPS_EN = 1'b1,
    localparam int unsigned NUM_CH       = 3 * NUM_ENGINES
) (
    input logic clk,
    input logic rst_n,
    input logic port_open,  // gates the handshake outputs only

    lao_axil_if.slave axil,

    // CHANNEL PAGES
    output logic       [NUM_CH-1:0][RW_WORDS-1:0][31:0] page,
    output logic                                        push_valid,
    output logic       [CHAN_W-1:0]                     push_chan,
    output cmd_t                                        push_entry,
    input  logic       [NUM_CH-1:0][  QCNT_W-1:0]       queue_count,
    input  chan_view_t [NUM_CH-1:0]                     view,

    // EVENTS
    input  logic             cpl_event,
    input  logic             lock_event,
    input  logic             acq_event,
    input  logic             drop_event,
    input  logic [4:0][31:0] drop_count,  // dump, meas, symbol, event, acq
    output logic [4:0]       drop_clear,

    // ACQUISITION STATUS
    input logic        acq_busy,
    input logic [ 4:0] acq_queued,
    input logic [31:0] acq_count,

    // RECEIVER TIME AND INTAKE
    input  logic                 [      TIME_W-1:0] time_now,
    output logic                 [      TIME_W-1:0] time_load_value,
    input  logic                                    meas_done,
    // Channels beyond the build never pulse.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [MAX_CHANNELS-1:0] late_update,
    /* verilator lint_on UNUSEDSIGNAL */
           lao_intake_csr_if.ctl                    intake_csr,

    output logic irq
);

  localparam int unsigned IRQ_BITS = 9;
  localparam int unsigned ADDR_W = 14;
  localparam logic [1:0] RESP_OK = 2'b00;
  localparam logic [1:0] RESP_SLV = 2'b10;

  typedef enum logic [1:0] {
    PAGE_NONE   = 2'd0,
    PAGE_GLOBAL = 2'd1,
    PAGE_CHAN   = 2'd2
  } page_e;

  typedef struct packed {
    page_e             kind;
    logic [CHAN_W-1:0] chan;
    logic [7:0]        offset;  // byte offset in the 256-byte page, word aligned
    logic [WORD_W-1:0] word;
  } decode_t;

  // ADDRESS DECODE
  function automatic decode_t decode(input logic [ADDR_W-1:2] addr);
    decode_t d;
    logic [5:0] page_index;
    d.kind     = PAGE_NONE;
    d.chan     = '0;
    d.offset   = {addr[7:2], 2'b00};
    d.word     = addr[7:2];
    page_index = addr[13:8];
    if (page_index == 6'd0) begin
      d.kind = PAGE_GLOBAL;
      case (d.offset)
        8'h00, 8'h04, 8'h08, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h20, 8'h24, 8'h28,
        8'h30, 8'h34, 8'h38, 8'h3C, 8'h40, 8'h44, 8'h48:
        ;
        default: d.kind = PAGE_NONE;
      endcase
    end else if (page_index == 6'd1) begin
      d.kind = (d.offset <= 8'h2C) ? PAGE_GLOBAL : PAGE_NONE;
    end else if (page_index == 6'd2) begin
      d.kind = (ACQ_EN && d.offset <= 8'h04) ? PAGE_GLOBAL : PAGE_NONE;
    end else if (page_index >= 6'h10 && page_index < 6'h10 + 6'(NUM_CH)) begin
      d.chan = CHAN_W'(page_index - 6'h10);
      if (d.word < WORD_W'(RW_WORDS) || d.word == W_CMD ||
          (d.word >= W_STATE && d.word <= W_CN0)) begin
        d.kind = PAGE_CHAN;
      end
    end
    return d;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // WRITE CHANNEL
  // Address and data are taken independently, so the readies are flops. The write starts in the
  // cycle in which the later of the two is taken.
  logic                 aw_open;
  logic                 w_open;
  logic                 aw_held;
  logic                 w_held;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic                 bvalid_q;
  logic    [ADDR_W-1:2] aw_addr_q;
  logic    [      31:0] w_data_q;
  logic    [       3:0] w_strb_q;
  logic    [ADDR_W-1:2] accept_addr;
  logic    [      31:0] accept_data;
  logic    [       3:0] accept_strb;
  logic                 write_busy;
  logic                 write_busy_next;
  logic                 aw_held_next;
  logic                 w_held_next;
  logic                 write_accept;
  logic                 write_s1;
  logic    [ADDR_W-1:2] write_addr;
  logic    [      31:0] write_data;
  logic    [       3:0] write_strb;
  logic                 write_s2;
  decode_t              write_dec;
  logic    [       1:0] write_page;  // 0 global, 1 intake, 2 acquisition
  logic    [      31:0] write_bits;  // data masked by strobes
  logic    [      31:0] write_bytes;
  logic                 write_whole;  // all four byte strobes set
  logic                 write_err;

  assign axil.awready = port_open && aw_open;
  assign axil.wready  = port_open && w_open;
  assign axil.bvalid  = port_open && bvalid_q;

  assign aw_fire      = axil.awvalid && axil.awready;
  assign w_fire       = axil.wvalid && axil.wready;
  assign b_fire       = axil.bvalid && axil.bready;
  assign write_accept = (aw_held || aw_fire) && (w_held || w_fire);
  assign accept_addr  = aw_held ? aw_addr_q : axil.awaddr[ADDR_W-1:2];
  assign accept_data  = w_held ? w_data_q : axil.wdata;
  assign accept_strb  = w_held ? w_strb_q : axil.wstrb;

  assign write_busy_next = write_accept || (write_busy && !b_fire);
  assign aw_held_next    = !write_accept && (aw_held || aw_fire);
  assign w_held_next     = !write_accept && (w_held || w_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open    <= 1'b0;
      w_open     <= 1'b0;
      aw_held    <= 1'b0;
      w_held     <= 1'b0;
      write_busy <= 1'b0;
      write_s1   <= 1'b0;
      write_s2   <= 1'b0;
      bvalid_q   <= 1'b0;
    end else begin
      aw_held    <= aw_held_next;
      w_held     <= w_held_next;
      write_busy <= write_busy_next;
      aw_open    <= !write_busy_next && !aw_held_next;
      w_open     <= !write_busy_next && !w_held_next;
      write_s1   <= write_accept;
      write_s2   <= write_s1;
      if (write_s2) bvalid_q <= 1'b1;
      else if (b_fire) bvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) aw_addr_q <= axil.awaddr[ADDR_W-1:2];
    if (w_fire) begin
      w_data_q <= axil.wdata;
      w_strb_q <= axil.wstrb;
    end
    if (write_accept) begin
      write_addr <= accept_addr;
      write_data <= accept_data;
      write_strb <= accept_strb;
    end
    if (write_s1) begin
      write_dec   <= decode(write_addr);
      write_page  <= write_addr[9:8];
      write_bytes <= byte_mask(write_strb);
      write_bits  <= write_data & byte_mask(write_strb);
    end
    if (write_s2) axil.bresp <= write_err ? RESP_SLV : RESP_OK;
  end

  // Write effects land at the end of the second cycle after acceptance, in the same edge in which
  // the read pipeline samples the registers, so a read accepted together with a write sees the old
  // value.
  logic wr_global;
  logic wr_chan;
  logic cmd_write;
  logic cmd_partial;
  logic queue_full;

  assign wr_global   = write_s2 && write_dec.kind == PAGE_GLOBAL;
  assign wr_chan     = write_s2 && write_dec.kind == PAGE_CHAN;
  assign cmd_write   = wr_chan && write_dec.word == W_CMD && write_whole;
  assign cmd_partial = wr_chan && write_dec.word == W_CMD && !write_whole;
  assign queue_full  = queue_count[write_dec.chan] >= QCNT_W'(QUEUE_DEPTH);
  assign write_err   = (write_dec.kind == PAGE_NONE) || (cmd_write && queue_full) || cmd_partial;
  assign write_whole = &write_bytes;

  function automatic logic wr_at(input logic [1:0] page_sel, input logic [7:0] offset);
    return wr_global && write_page == page_sel && write_dec.offset == offset;
  endfunction

  // CHANNEL PAGE STORAGE
  logic [NUM_CH-1:0] queue_full_sticky;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_page
    for (genvar w = 0; w < RW_WORDS; w++) begin : g_word
      localparam logic [31:0] MASK = chan_mask(WORD_W'(w));
      localparam logic [31:0] RESET = chan_reset(WORD_W'(w));
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          page[c][w] <= RESET;
        end else if (wr_chan && write_dec.chan == CHAN_W'(c) && write_dec.word == WORD_W'(w)) begin
          page[c][w] <= (page[c][w] & ~(write_bytes & MASK)) | (write_bits & MASK);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_full_sticky[c] <= 1'b0;
      end else if (cmd_write && queue_full && write_dec.chan == CHAN_W'(c)) begin
        queue_full_sticky[c] <= 1'b1;
      end else if (wr_chan && write_dec.chan == CHAN_W'(c) && write_dec.word == W_STATE &&
                   write_bits[18]) begin
        queue_full_sticky[c] <= 1'b0;
      end
    end
  end

  // COMMAND PUSH
  assign push_valid = cmd_write && !queue_full;
  assign push_chan  = write_dec.chan;
  assign push_entry = cmd_of(page[write_dec.chan], write_bits);

  // SOFTWARE PULSES
  // CTRL is decoded at acceptance so that the pulse reaches the intake one cycle after the write.
  logic ctrl_write;

  assign ctrl_write = write_accept && accept_addr == 12'h002 && accept_strb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_csr.soft_strobe <= 1'b0;
      intake_csr.time_load   <= 1'b0;
    end else begin
      intake_csr.soft_strobe <= ctrl_write && accept_data[0];
      intake_csr.time_load   <= ctrl_write && accept_data[1];
    end
  end

  // GLOBAL REGISTERS
  logic [        31:0] time_hi;
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [         3:0] sticky;
  logic [        31:0] meas_count;
  logic [  NUM_CH-1:0] late_channels;
  logic [        31:0] intake_ctrl;
  logic [        31:0] overrun_count_q;
  logic                overrun_event;
  logic                queue_full_event;
  logic                late_event;
  logic [IRQ_BITS-1:0] irq_set;
  logic                time_lo_read;

  assign overrun_event    = intake_csr.overrun_count != overrun_count_q &&
                            intake_csr.overrun_count != '0;
  assign queue_full_event = cmd_write && queue_full;
  assign late_event = |late_update[NUM_CH-1:0];
  assign irq_set = {
    acq_event,
    intake_csr.hist_done,
    meas_done,
    lock_event,
    late_event,
    drop_event,
    queue_full_event,
    overrun_event,
    cpl_event
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_hi         <= '0;
      time_load_value <= '0;
      irq_status      <= '0;
      irq_enable      <= '0;
      sticky          <= '0;
      meas_count      <= '0;
      late_channels   <= '0;
      intake_ctrl     <= 32'h000C_0300;
      overrun_count_q <= '0;
      irq             <= 1'b0;
    end else begin
      overrun_count_q <= intake_csr.overrun_count;

      if (time_lo_read) time_hi <= time_now[63:32];

      if (wr_at(2'd0, 8'h18)) begin
        time_load_value[31:0] <= (time_load_value[31:0] & ~write_bytes) | write_bits;
      end
      if (wr_at(2'd0, 8'h1C)) begin
        time_load_value[63:32] <= (time_load_value[63:32] & ~write_bytes) | write_bits;
      end
      if (wr_at(2'd0, 8'h24)) begin
        irq_enable <= (irq_enable & ~write_bytes[IRQ_BITS-1:0]) | write_bits[IRQ_BITS-1:0];
      end
      if (wr_at(2'd1, 8'h00)) begin
        intake_ctrl <= (intake_ctrl & ~(write_bytes & 32'h001F_070F)) |
                       (write_bits & 32'h001F_070F);
      end

      // status bits, set wins over clear
      irq_status <= (irq_status & ~(wr_at(2'd0, 8'h20) ? write_bits[IRQ_BITS-1:0] : '0)) | irq_set;
      sticky <= (sticky & ~((wr_at(2'd0, 8'h28) ? write_bits[3:0] : 4'h0) |
                            {3'b000, wr_at(2'd1, 8'h04)})) |
                {drop_event, late_event, queue_full_event, overrun_event};
      late_channels <= (late_channels & ~(wr_at(
          2'd0, 8'h48
      ) ? write_bits[NUM_CH-1:0] : '0)) | late_update[NUM_CH-1:0];

      if (meas_done) meas_count <= meas_count + 1'b1;

      irq <= |(irq_status & irq_enable);
    end
  end

  always_comb begin
    for (int n = 0; n < 5; n++) begin
      drop_clear[n] = wr_at(2'd0, 8'h30 + 8'(4 * n));
    end
  end

  assign intake_csr.dc_shift  = intake_ctrl[3:0];
  assign intake_csr.rq_shift  = intake_ctrl[10:8];
  assign intake_csr.hist_log2 = intake_ctrl[20:16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_csr.overrun_clear <= 1'b0;
    end else begin
      intake_csr.overrun_clear <= wr_at(2'd1, 8'h04);
    end
  end

  // READ CHANNEL
  logic                       ar_open;
  logic                       ar_fire;
  logic                       r_fire;
  logic                       rvalid_q;
  logic                       read_busy;
  logic                       read_busy_next;
  logic                       read_s1;
  logic    [ADDR_W-1:2]       read_addr;
  logic                       read_s2;
  decode_t                    read_dec;
  logic    [       1:0]       read_page;
  logic                       read_s3;
  logic    [      31:0]       read_global;
  logic                       read_err;
  logic    [CHAN_W-1:0]       read_chan;
  logic                       read_is_chan;
  logic    [NUM_CH-1:0][31:0] read_word;

  assign axil.arready = port_open && ar_open;
  assign axil.rvalid  = port_open && rvalid_q;

  assign ar_fire        = axil.arvalid && axil.arready;
  assign r_fire         = axil.rvalid && axil.rready;
  assign read_busy_next = ar_fire || (read_busy && !r_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_open   <= 1'b0;
      read_busy <= 1'b0;
      read_s1   <= 1'b0;
      read_s2   <= 1'b0;
      read_s3   <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      read_busy <= read_busy_next;
      ar_open   <= !read_busy_next;
      read_s1   <= ar_fire;
      read_s2   <= read_s1;
      read_s3   <= read_s2;
      if (read_s3) rvalid_q <= 1'b1;
      else if (r_fire) rvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      read_addr <= axil.araddr[ADDR_W-1:2];
    end
    if (read_s1) begin
      read_dec  <= decode(read_addr);
      read_page <= read_addr[9:8];
    end
    if (read_s3) begin
      axil.rresp <= read_err ? RESP_SLV : RESP_OK;
      axil.rdata <= read_err ? 32'h0 : (read_is_chan ? read_word[read_chan] : read_global);
    end
  end

  assign time_lo_read = read_s2 && read_dec.kind == PAGE_GLOBAL && read_page == 2'd0 &&
                        read_dec.offset == 8'h10;

  // first read level: one word per channel page and the global word
  function automatic logic [31:0] chan_word(input int unsigned c, input logic [WORD_W-1:0] word);
    case (word)
      W_STATE: begin
        return {
          13'h0,
          queue_full_sticky[c],
          view[c].locked,
          view[c].sec_wipe,
          view[c].gen,
          view[c].in_flight,
          queue_count[c],
          view[c].mode,
          view[c].state
        };
      end
      W_LAST_STATUS: return {12'h0, view[c].last_status};
      W_CPL_COUNT:   return view[c].cpl_count;
      W_CN0:         return {16'h0, view[c].cn0};
      default:       return (word < WORD_W'(RW_WORDS)) ? page[c][word] : 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] global_word(input logic [1:0] page_sel, input logic [7:0] offset);
    logic [31:0] build;
    build = {VERSION, 8'(NUM_CH), 1'b0, VEVL_TAPS_EN, DATA_TAPS_EN, ACQ_EN, 4'(NUM_ENGINES)};
    if (page_sel == 2'd0) begin
      case (offset)
        8'h00:   return ID_VALUE;
        8'h04:   return build;
        8'h10:   return time_now[31:0];
        8'h14:   return time_hi;
        8'h18:   return time_load_value[31:0];
        8'h1C:   return time_load_value[63:32];
        8'h20:   return 32'(irq_status);
        8'h24:   return 32'(irq_enable);
        8'h28:   return 32'(sticky);
        8'h30:   return drop_count[0];
        8'h34:   return drop_count[1];
        8'h38:   return drop_count[2];
        8'h3C:   return drop_count[3];
        8'h40:   return drop_count[4];
        8'h44:   return meas_count;
        8'h48:   return 32'(late_channels);
        default: return 32'h0;
      endcase
    end else if (page_sel == 2'd1) begin
      case (offset)
        8'h00:   return intake_ctrl;
        8'h04:   return intake_csr.overrun_count;
        8'h08:   return intake_csr.hist_seq;
        8'h0C:   return {intake_csr.dc_q, intake_csr.dc_i};
        8'h10:   return intake_csr.hist_bin[0];
        8'h14:   return intake_csr.hist_bin[1];
        8'h18:   return intake_csr.hist_bin[2];
        8'h1C:   return intake_csr.hist_bin[3];
        8'h20:   return intake_csr.hist_bin[4];
        8'h24:   return intake_csr.hist_bin[5];
        8'h28:   return intake_csr.hist_bin[6];
        8'h2C:   return intake_csr.hist_bin[7];
        default: return 32'h0;
      endcase
    end else begin
      case (offset)
        8'h00:   return {11'h0, acq_queued, 15'h0, acq_busy};
        8'h04:   return acq_count;
        default: return 32'h0;
      endcase
    end
  endfunction

  always_ff @(posedge clk) begin
    if (read_s2) begin
      read_err     <= read_dec.kind == PAGE_NONE;
      read_is_chan <= read_dec.kind == PAGE_CHAN;
      read_chan    <= read_dec.chan;
      read_global  <= global_word(read_page, read_dec.offset);
      for (int c = 0; c < NUM_CH; c++) begin
        read_word[c] <= chan_word(c, read_dec.word);
      end
    end
  end

endmodule

// Record assembly into the output FIFO.
module lao_ctl_rec
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 24,
    parameter  bit          DATA_TAPS_EN = 1'b1,
    parameter  bit          VEVL_TAPS_EN = 1'b1,
    parameter  int unsigned FIFO_DEPTH   = 512,
    localparam int unsigned COUNT_W      = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic port_open, // gates the dump ready only

    input logic       [NUM_CH-1:0][3:0] rec_en,
    input chan_view_t [NUM_CH-1:0]      view,

    // SOURCES
           lao_dump_if.rec              dump_in,
    output logic                        dump_fire,
    input  logic                        sym_valid,
    input  symbol_t                     sym,
    input  logic                        evt_valid,
    input  event_rec_t                  evt,
    input  logic           [NUM_CH-1:0] cpl_valid,
    input  cpl_t           [NUM_CH-1:0] cpl,
    output logic           [NUM_CH-1:0] cpl_take,
    input  logic                        acq_valid,
    input  acq_res_t                    acq,
    input  logic           [ GEN_W-1:0] acq_gen,
    output logic                        acq_take,
    input  logic                        meas_done,
    input  logic           [TIME_W-1:0] meas_time,
    output logic           [CHAN_W-1:0] meas_rd_chan,
    input  meas_t                       meas_rd_data,

    // OUTPUT FIFO
    output logic               write_valid,
    output logic [       63:0] write_data,
    output logic               write_last,
    input  logic [COUNT_W-1:0] free,

    // DROP COUNTERS
    output logic [4:0][31:0] drop_count,  // dump, meas, symbol, event, acq
    input  logic [4:0]       drop_clear,
    output logic             drop_event
);

  localparam int unsigned NUM_TAPS = num_taps(VEVL_TAPS_EN, DATA_TAPS_EN);
  localparam int unsigned MAX_WORDS = 4 + NUM_TAPS_MAX;
  localparam int unsigned IDX_W = $clog2(MAX_WORDS);
  localparam logic [NUM_TAPS_MAX-1:0] TAP_MASK = tap_mask(VEVL_TAPS_EN, DATA_TAPS_EN);

  localparam int unsigned DROP_DUMP = 0;
  localparam int unsigned DROP_MEAS = 1;
  localparam int unsigned DROP_SYMBOL = 2;
  localparam int unsigned DROP_EVENT = 3;
  localparam int unsigned DROP_ACQ = 4;

  typedef logic [MAX_WORDS-1:0][63:0] words_t;

  // index of the n-th tap present in the build
  function automatic int unsigned tap_at(input int unsigned n);
    int unsigned seen;
    seen = 0;
    for (int unsigned t = 0; t < NUM_TAPS_MAX; t++) begin
      if (TAP_MASK[t]) begin
        if (seen == n) return t;
        seen++;
      end
    end
    return 0;
  endfunction

  function automatic logic [27:0] sec_field(input logic [NUM_CODES-1:0][SEC_W-1:0] sec);
    return {sec[3], sec[2], sec[1], sec[0]};
  endfunction

  function automatic logic [63:0] header(input rec_type_e rtype, input logic [REC_LEN_W-1:0] len,
                                         input logic [CHAN_W-1:0] chan, input logic [GEN_W-1:0] gen,
                                         input logic [31:0] seq);
    rec_hdr_t h;
    h.rtype = rtype;
    h.rsvd  = '0;
    h.len   = len;
    h.chan  = 8'(chan);
    h.gen   = gen;
    h.seq   = seq;
    return h;
  endfunction

  // SOURCE BUFFERS
  logic  dump_held;
  logic  dump_open;
  logic  dump_keep;
  logic  dump_taken;
  dump_t dump_q;

  assign dump_in.ready = port_open && dump_open;
  assign dump_fire = dump_in.valid && dump_in.ready;
  assign dump_keep     = dump_fire && dump_in.dump.chan < CHAN_W'(NUM_CH) &&
                         rec_en[dump_in.dump.chan][0];

  logic             event_out_valid;
  logic             event_out_ready;
  event_rec_t       event_out;
  logic             event_in_ready;
  logic             symbol_out_valid;
  logic             symbol_out_ready;
  symbol_t          symbol_out;
  logic             symbol_in_valid;
  logic             symbol_in_ready;

  // The queues' fullness is seen through in_ready, so their counts are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [2:0] event_count;
  logic       [2:0] symbol_count;
  /* verilator lint_on UNUSEDSIGNAL */

  lao_fifo #(
      .DEPTH(4),
      .WIDTH($bits(event_rec_t))
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evt_valid),
      .in_ready (event_in_ready),
      .in_data  (evt),
      .out_valid(event_out_valid),
      .out_ready(event_out_ready),
      .out_data (event_out),
      .count    (event_count)
  );

  assign symbol_in_valid = DATA_TAPS_EN && sym_valid && sym.chan < CHAN_W'(NUM_CH) &&
                           rec_en[sym.chan][2];

  lao_fifo #(
      .DEPTH(4),
      .WIDTH($bits(symbol_t))
  ) u_symbols (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (symbol_in_valid),
      .in_ready (symbol_in_ready),
      .in_data  (sym),
      .out_valid(symbol_out_valid),
      .out_ready(symbol_out_ready),
      .out_data (symbol_out),
      .count    (symbol_count)
  );

  // RECORD SELECTION
  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_DUMP,
    SRC_STATUS,
    SRC_EVENT,
    SRC_SYMBOL,
    SRC_ACQ,
    SRC_MEAS
  } source_e;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_WORDS,
    WR_MEAS_READ,
    WR_MEAS_CHECK
  } writer_e;

  writer_e                    writer;
  words_t                     words;
  logic    [       IDX_W-1:0] word_index;
  logic    [       IDX_W-1:0] word_last;
  logic    [            31:0] seq;
  logic                       seq_step;  // a record started in the last cycle
  logic                       meas_pending;
  logic    [      CHAN_W-1:0] meas_chan;
  logic    [      TIME_W-1:0] meas_time_q;

  logic                       status_pick;
  logic    [      CHAN_W-1:0] status_chan;
  logic    [      CHAN_W-1:0] status_ptr;

  // widened so that a channel number indexes it in every build
  logic    [MAX_CHANNELS-1:0] cpl_waiting;

  assign cpl_waiting = MAX_CHANNELS'(cpl_valid);

  always_comb begin
    status_pick = 1'b0;
    status_chan = '0;
    for (int n = NUM_CH - 1; n >= 0; n--) begin
      logic [CHAN_W:0] c;
      c = {1'b0, status_ptr} + (CHAN_W + 1)'(n);
      if (c >= (CHAN_W + 1)'(NUM_CH)) c = c - (CHAN_W + 1)'(NUM_CH);
      if (cpl_waiting[c[CHAN_W-1:0]]) begin
        status_pick = 1'b1;
        status_chan = c[CHAN_W-1:0];
      end
    end
  end

  source_e     source;
  int unsigned source_len;

  always_comb begin
    source     = SRC_NONE;
    source_len = 0;
    if (writer == WR_IDLE) begin
      if (dump_held) begin
        source     = SRC_DUMP;
        source_len = 4 + NUM_TAPS;
      end else if (status_pick && free >= COUNT_W'(3)) begin
        source     = SRC_STATUS;
        source_len = 3;
      end else if (event_out_valid) begin
        source     = SRC_EVENT;
        source_len = 3;
      end else if (symbol_out_valid) begin
        source     = SRC_SYMBOL;
        source_len = 5;
      end else if (acq_valid) begin
        source     = SRC_ACQ;
        source_len = 6;
      end
    end
  end

  logic fits;

  assign fits             = free >= COUNT_W'(source_len);
  assign dump_taken       = source == SRC_DUMP;
  assign cpl_take         = (source == SRC_STATUS) ? (NUM_CH'(1) << status_chan) : '0;
  assign event_out_ready  = source == SRC_EVENT;
  assign symbol_out_ready = source == SRC_SYMBOL;
  assign acq_take         = source == SRC_ACQ;

  // RECORD BODIES
  // Each body takes whole structs and reads only some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic words_t dump_words(input dump_t d, input logic [31:0] s);
    words_t w;
    w    = '0;
    w[0] = header(REC_DUMP, REC_LEN_W'(4 + NUM_TAPS), d.chan, d.gen, s);
    w[1] = d.time_at;
    w[2] = {4'h0, sec_field(d.sec_idx), 9'h0, d.sec_wipe, d.sat, d.first, d.count};
    w[3] = {d.code_rate, d.carr_freq};
    for (int unsigned n = 0; n < NUM_TAPS; n++) begin
      w[4+n] = {32'(signed'(d.taps[tap_at(n)].q)), 32'(signed'(d.taps[tap_at(n)].i))};
    end
    return w;
  endfunction

  function automatic words_t status_words(input logic [CHAN_W-1:0] chan, input cpl_t x,
                                          input chan_view_t v, input logic [31:0] s);
    words_t w;
    w    = '0;
    w[0] = header(REC_STATUS, 3, chan, v.gen, s);
    w[1] = {v.cpl_count, 12'h0, x.reason, x.code, x.op, x.tag};
    w[2] = x.time_at;
    return w;
  endfunction

  function automatic words_t event_words(input event_rec_t e, input logic [31:0] s);
    words_t w;
    w    = '0;
    w[0] = header(REC_EVENT, 3, e.chan, e.gen, s);
    w[1] = e.time_at;
    w[2] = {e.value, 24'h0, e.event_code};
    return w;
  endfunction

  function automatic words_t symbol_words(input symbol_t y, input logic [31:0] s);
    words_t w;
    w    = '0;
    w[0] = header(REC_SYMBOL, 5, y.chan, y.gen, s);
    w[1] = y.time_at;
    w[2] = {63'h0, y.code};
    w[3] = 64'(signed'(y.sum_i));
    w[4] = 64'(signed'(y.sum_q));
    return w;
  endfunction

  function automatic words_t acq_words(input acq_res_t a, input logic [GEN_W-1:0] gen,
                                       input logic [31:0] s);
    words_t w;
    w    = '0;
    w[0] = header(REC_ACQ, 6, a.chan, gen, s);
    w[1] = a.time_at;
    w[2] = {a.code_frac, 18'h0, a.code_chip};
    w[3] = {a.code_rate, a.carr_freq};
    w[4] = {6'h0, a.range_err, a.detected, 2'h0, a.peak_bin, 6'h0, a.peak_delay, a.second,
            a.peak};
    w[5] = {56'h0, a.tag};
    return w;
  endfunction

  function automatic words_t meas_words(input logic [CHAN_W-1:0] chan, input meas_t m,
                                        input logic [TIME_W-1:0] t, input chan_view_t v,
                                        input logic [31:0] s);
    words_t w;
    w    = '0;
    w[0] = header(REC_MEAS, 7, chan, m.gen, s);
    w[1] = t;
    w[2] = {m.carr_cycles, m.carr_phase};
    w[3] = {18'h0, m.chip, m.frac};
    w[4] = {m.code_rate, m.carr_freq};
    w[5] = {4'h0, sec_field(m.sec_idx), m.epochs};
    w[6] = {43'h0, v.sec_wipe, v.mode, v.state, v.cn0};
    return w;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // WRITER
  logic [4:0] drop_hit;
  logic       meas_keep;

  assign meas_keep = meas_rd_data.running && rec_en[meas_chan][1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer       <= WR_IDLE;
      word_index   <= '0;
      word_last    <= '0;
      seq          <= '0;
      seq_step     <= 1'b0;
      meas_pending <= 1'b0;
      meas_chan    <= '0;
      meas_rd_chan <= '0;
      status_ptr   <= '0;
      dump_held    <= 1'b0;
      dump_open    <= 1'b0;
      drop_hit     <= '0;
    end else begin
      drop_hit  <= '0;
      seq_step  <= 1'b0;
      dump_open <= !dump_keep && (!dump_held || dump_taken);

      // A record takes at least three cycles, so the count steps before the next one starts.
      if (seq_step) seq <= seq + 1'b1;

      if (dump_keep) dump_held <= 1'b1;

      if (meas_done) begin
        meas_pending <= 1'b1;
        meas_chan    <= '0;
      end

      case (writer)
        WR_IDLE: begin
          word_index <= '0;
          if (source != SRC_NONE) begin
            if (fits) begin
              writer    <= WR_WORDS;
              word_last <= IDX_W'(source_len - 1);
              seq_step  <= 1'b1;
            end else begin
              case (source)
                SRC_DUMP:   drop_hit[DROP_DUMP] <= 1'b1;
                SRC_EVENT:  drop_hit[DROP_EVENT] <= 1'b1;
                SRC_SYMBOL: drop_hit[DROP_SYMBOL] <= 1'b1;
                SRC_ACQ:    drop_hit[DROP_ACQ] <= 1'b1;
                default: ;
              endcase
            end
            if (source == SRC_DUMP) dump_held <= 1'b0;
            if (source == SRC_STATUS) begin
              status_ptr <= (status_chan == CHAN_W'(NUM_CH - 1)) ? '0 : status_chan + 1'b1;
            end
          end else if (meas_pending && !meas_done) begin
            meas_rd_chan <= meas_chan;
            writer       <= WR_MEAS_READ;
          end
        end

        WR_MEAS_READ: begin
          writer <= WR_MEAS_CHECK;
        end

        WR_MEAS_CHECK: begin
          writer <= WR_IDLE;
          if (meas_keep) begin
            if (free >= COUNT_W'(7)) begin
              writer    <= WR_WORDS;
              word_last <= IDX_W'(6);
              seq_step  <= 1'b1;
            end else begin
              drop_hit[DROP_MEAS] <= 1'b1;
            end
          end
          if (meas_chan == CHAN_W'(NUM_CH - 1)) begin
            meas_pending <= meas_done;
          end else begin
            meas_chan <= meas_chan + 1'b1;
          end
        end

        WR_WORDS: begin
          word_index <= word_index + 1'b1;
          if (word_index == word_last) writer <= WR_IDLE;
        end

        default: writer <= WR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (dump_fire) dump_q <= dump_in.dump;

    if (writer == WR_IDLE && source != SRC_NONE && fits) begin
      case (source)
        SRC_DUMP:   words <= dump_words(dump_q, seq);
        SRC_STATUS: words <= status_words(status_chan, cpl[status_chan], view[status_chan], seq);
        SRC_EVENT:  words <= event_words(event_out, seq);
        SRC_SYMBOL: words <= symbol_words(symbol_out, seq);
        default:    words <= acq_words(acq, acq_gen, seq);
      endcase
    end else if (writer == WR_MEAS_CHECK) begin
      words <= meas_words(meas_chan, meas_rd_data, meas_time_q, view[meas_chan], seq);
    end

    if (meas_done) meas_time_q <= meas_time;
  end

  assign write_valid = writer == WR_WORDS;
  assign write_data  = words[word_index];
  assign write_last  = word_index == word_last;

  // DROP COUNTERS
  logic [4:0] overflow;

  // events and symbols refused by their small queues count as dropped too
  assign overflow = {
    1'b0, evt_valid && !event_in_ready, symbol_in_valid && !symbol_in_ready, 2'b00
  };

  for (genvar n = 0; n < 5; n++) begin : g_drop
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_count[n] <= '0;
      end else if (drop_clear[n]) begin
        drop_count[n] <= '0;
      end else if ((drop_hit[n] || overflow[n]) && drop_count[n] != '1) begin
        drop_count[n] <= drop_count[n] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) drop_event <= 1'b0;
    else drop_event <= |(drop_hit | overflow);
  end

endmodule

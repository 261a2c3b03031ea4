// Formal harness of the dump arbiter with a reference round robin and per-buffer sequence tags.
module lao_corr_arb_fv
  import lao_pkg::*;
#(
    parameter int unsigned NUM_BUFFERS = 3
) (
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic                    reset_pick,
    input logic  [NUM_BUFFERS-1:0] fill,
    input dump_t [NUM_BUFFERS-1:0] fill_dump,
    input logic                    out_ready
);

  localparam int unsigned INDEX_W = $clog2(NUM_BUFFERS);

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // DUMP BUFFERS
  // A buffer is written when it is empty or taken in the same cycle, as in the correlator. The
  // channel field names the buffer and the count field carries the buffer's fill number.
  logic  [NUM_BUFFERS-1:0]            full;
  dump_t [NUM_BUFFERS-1:0]            contents;
  logic  [NUM_BUFFERS-1:0][CNT_W-1:0] fill_seq;
  logic  [NUM_BUFFERS-1:0]            take;
  logic  [NUM_BUFFERS-1:0]            write;

  assign write = fill & (~full | take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full     <= '0;
      fill_seq <= '0;
    end else begin
      full <= (full & ~take) | write;
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        if (write[b]) begin
          contents[b]       <= fill_dump[b];
          contents[b].chan  <= CHAN_W'(b);
          contents[b].count <= fill_seq[b];
          fill_seq[b]       <= fill_seq[b] + 1'b1;
        end
      end
    end
  end

  // DUT
  logic  out_valid;
  dump_t out_dump;

  lao_corr_arb #(
      .NUM_BUFFERS(NUM_BUFFERS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .buf_full (full),
      .buf_dump (contents),
      .buf_take (take),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_dump (out_dump)
  );

  logic advance;
  logic fire;

  assign advance = !out_valid || out_ready;
  assign fire    = out_valid && out_ready;

  // REFERENCE ROUND ROBIN
  // The next grant is the first full buffer after the last one granted. Reset leaves the last
  // grant on the top buffer, so that buffer 0 comes first.
  logic [INDEX_W-1:0] last;
  logic [INDEX_W-1:0] next;
  logic               any_full;

  always_comb begin
    next     = '0;
    any_full = 1'b0;
    for (int step = NUM_BUFFERS; step >= 1; step--) begin
      automatic int unsigned b = (int'(last) + step) % NUM_BUFFERS;
      if (full[b]) begin
        next     = INDEX_W'(b);
        any_full = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last <= INDEX_W'(NUM_BUFFERS - 1);
    else if (advance && any_full) last <= next;
  end

  // REFERENCE OUTPUT REGISTER
  logic  model_valid;
  dump_t model_dump;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= 1'b0;
    end else if (advance) begin
      model_valid <= any_full;
      if (any_full) model_dump <= contents[next];
    end
  end

  // HANDSHAKE HISTORY
  logic  stalled;
  dump_t stalled_dump;

  always_ff @(posedge clk) begin
    stalled      <= rst_n && out_valid && !out_ready;
    stalled_dump <= out_dump;
  end

  // GRANTS
  a_take_full :
  assert property (@(posedge clk) !rst_n || (take & ~full) == '0);

  a_take_onehot :
  assert property (@(posedge clk) !rst_n || (take & (take - 1'b1)) == '0);

  a_round_robin :
  assert property (@(posedge clk)
      !rst_n || take == ((advance && any_full) ? NUM_BUFFERS'(1) << next : '0));

  // OUTPUT
  a_valid :
  assert property (@(posedge clk) !rst_n || out_valid == model_valid);

  a_data :
  assert property (@(posedge clk) !rst_n || !out_valid || out_dump == model_dump);

  a_hold :
  assert property (@(posedge clk) !rst_n || !stalled || (out_valid && out_dump == stalled_dump));

  // EXACTLY ONCE AND STARVATION BOUND PER BUFFER
  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buffer
    logic [CNT_W-1:0] sent_seq;
    logic [INDEX_W:0] waits;  // grants to other buffers while this one is full
    logic             held_out;
    logic [INDEX_W:0] gap;  // buffers between the last grant and this one

    assign held_out = out_valid && out_dump.chan == CHAN_W'(b);
    assign gap = (INDEX_W + 1)'((b + NUM_BUFFERS - int'(last) - 1) % NUM_BUFFERS);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_seq <= '0;
        waits    <= '0;
      end else begin
        if (fire && out_dump.chan == CHAN_W'(b)) sent_seq <= sent_seq + 1'b1;
        if (!full[b] || take[b]) waits <= '0;
        else if (take != '0) waits <= waits + 1'b1;
      end
    end

    // Every dump leaves in fill order, and every fill is either still in its buffer, in the
    // output register or sent.
    a_sequence :
    assert property (@(posedge clk)
        !rst_n || !fire || out_dump.chan != CHAN_W'(b) || out_dump.count == sent_seq);

    a_accounted :
    assert property (@(posedge clk)
        !rst_n || fill_seq[b] - sent_seq == CNT_W'(full[b]) + CNT_W'(held_out));

    a_no_starvation :
    assert property (@(posedge clk) !rst_n || 32'(waits) < NUM_BUFFERS);

    c_longest_wait :
    cover property (@(posedge clk) rst_n && take[b] && 32'(waits) == NUM_BUFFERS - 1);

    // induction helpers
    a_contents_tag :
    assert property (@(posedge clk)
        !rst_n || !full[b] ||
        (contents[b].chan == CHAN_W'(b) && contents[b].count == fill_seq[b] - 1'b1));

    a_output_tag :
    assert property (@(posedge clk) !rst_n || !held_out || out_dump.count == sent_seq);

    a_waits_gap :
    assert property (@(posedge clk) !rst_n || !full[b] || 32'(waits) + 32'(gap) < NUM_BUFFERS);
  end

  // REACHABILITY
  c_all_full_stalled :
  cover property (@(posedge clk) rst_n && stalled && full == '1);

  // INDUCTION HELPERS
  a_last_range :
  assert property (@(posedge clk) !rst_n || 32'(last) < NUM_BUFFERS);

  logic [NUM_BUFFERS-1:0] last_onehot;

  assign last_onehot = NUM_BUFFERS'(1) << last;

  a_pointer :
  assert property (@(posedge clk)
      !rst_n || u_arb.above_last == ~(last_onehot | (last_onehot - 1'b1)));

  a_out_chan :
  assert property (@(posedge clk) !rst_n || !model_valid || 32'(model_dump.chan) < NUM_BUFFERS);

endmodule

// Formal harness of lao_fifo with one tracked word.
module lao_fifo_fv #(
    parameter int unsigned DEPTH = 3,
    parameter int unsigned WIDTH = 4
) (
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic             reset_pick,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track_pick
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = (DEPTH * WIDTH) > 4096;
  localparam int unsigned MAX_WAIT = USE_RAM ? 2 : 0;  // cycles a held word may wait for out_valid

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // DUT
  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  lao_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // TRACKED WORD
  logic [COUNT_W-1:0] ref_count;
  logic               tracking;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;

  lao_fv_tracker #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_tracker (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_chan   (1'b0),
      .push_data   (in_data),
      .pop         (pop),
      .pop_chan    (1'b0),
      .read        (pop),
      .read_chan   (1'b0),
      .read_data   (out_data),
      .track_pick  (track_pick),
      .ref_count   (ref_count),
      .tracking    (tracking),
      .tracked_chan(),
      .tracked_data(tracked_data),
      .ahead       (ahead)
  );

  // HANDSHAKE HISTORY
  logic             stalled;
  logic [WIDTH-1:0] stalled_data;
  logic             after_reset;
  logic [      1:0] wait_cycles;

  always_ff @(posedge clk) begin
    stalled      <= rst_n && out_valid && !out_ready;
    stalled_data <= out_data;
    after_reset  <= !rst_n;
    if (!rst_n || out_valid || ref_count == '0) wait_cycles <= '0;
    else wait_cycles <= wait_cycles + 1'b1;
  end

  // OCCUPANCY
  a_count :
  assert property (@(posedge clk) !rst_n || count == ref_count);

  a_count_range :
  assert property (@(posedge clk) !rst_n || count <= COUNT_W'(DEPTH));

  a_ready :
  assert property (@(posedge clk) !rst_n || in_ready == (ref_count != COUNT_W'(DEPTH)));

  a_no_pop_when_empty :
  assert property (@(posedge clk) !rst_n || !out_valid || ref_count != '0);

  a_empty_after_reset :
  assert property (@(posedge clk) !rst_n || !after_reset || (count == '0 && !out_valid));

  // HANDSHAKE
  a_hold :
  assert property (@(posedge clk) !rst_n || !stalled || (out_valid && out_data == stalled_data));

  a_progress :
  assert property (@(posedge clk) !rst_n || wait_cycles <= 2'(MAX_WAIT));

  // REACHABILITY
  c_stall_when_full :
  cover property (@(posedge clk) rst_n && stalled && count == COUNT_W'(DEPTH));

  // INDUCTION HELPERS
  // Internal relations that hold in every reachable state, so that k-induction closes.
  logic [PTR_W-1:0] tracked_addr;

  function automatic logic [PTR_W-1:0] wrap_add(input logic [PTR_W-1:0] ptr,
                                                input logic [COUNT_W-1:0] offset);
    logic [PTR_W+COUNT_W:0] sum;
    sum = (PTR_W + COUNT_W + 1)'(ptr) + (PTR_W + COUNT_W + 1)'(offset);
    return (sum >= (PTR_W + COUNT_W + 1)'(DEPTH)) ? PTR_W'(sum - (PTR_W + COUNT_W + 1)'(DEPTH))
                                                  : PTR_W'(sum);
  endfunction

  if (!USE_RAM) begin : g_flops_helpers

    assign tracked_addr = wrap_add(u_fifo.g_flops.rd_ptr, ahead);

    a_rd_ptr_range :
    assert property (@(posedge clk) !rst_n || 32'(u_fifo.g_flops.rd_ptr) < DEPTH);

    a_pointers :
    assert property (@(posedge clk) !rst_n || u_fifo.g_flops.wr_ptr == wrap_add(
        u_fifo.g_flops.rd_ptr, ref_count
    ));

    a_tracked_stored :
    assert property (@(posedge clk) !rst_n || !tracking || u_fifo.u_peek.word == tracked_data);

  end else begin : g_ram_helpers

    // The tracked word is either still in the RAM, in flight from the RAM read, or buffered.
    logic [COUNT_W-1:0] ram_ahead;
    logic [COUNT_W-1:0] buffered;
    logic               buffer_index;

    assign buffer_index = u_fifo.g_ram.buffer_head ^ ahead[0];

    assign buffered     = COUNT_W'(u_fifo.g_ram.buffer_count) + COUNT_W'(u_fifo.g_ram.read_q);
    assign ram_ahead    = ahead - buffered;
    assign tracked_addr = wrap_add(u_fifo.g_ram.rd_ptr, ram_ahead);

    a_rd_ptr_range :
    assert property (@(posedge clk) !rst_n || 32'(u_fifo.g_ram.rd_ptr) < DEPTH);

    a_ram_count :
    assert property (@(posedge clk)
        !rst_n || 32'(ref_count) == 32'(u_fifo.g_ram.ram_count) + 32'(buffered));

    a_buffer_range :
    assert property (@(posedge clk) !rst_n || buffered <= COUNT_W'(2));

    a_pointers :
    assert property (@(posedge clk) !rst_n || u_fifo.g_ram.wr_ptr == wrap_add(
        u_fifo.g_ram.rd_ptr, u_fifo.g_ram.ram_count
    ));

    a_tracked_in_ram :
    assert property (@(posedge clk)
        !rst_n || !tracking || ahead < buffered || u_fifo.g_ram.u_ram.u_peek.word == tracked_data);

    a_tracked_read :
    assert property (@(posedge clk)
        !rst_n || !tracking || !u_fifo.g_ram.read_q ||
        ahead != COUNT_W'(u_fifo.g_ram.buffer_count) || u_fifo.g_ram.ram_rdata == tracked_data);

    a_tracked_buffered :
    assert property (@(posedge clk)
        !rst_n || !tracking || ahead >= COUNT_W'(u_fifo.g_ram.buffer_count) ||
        u_fifo.u_peek.word == tracked_data);

  end

endmodule

`ifdef FIFO_RAM
bind lao_ram_1r1w lao_fv_peek #(
    .WIDTH(WIDTH)
) u_peek (.word(g_array.mem[lao_fifo_fv.tracked_addr]));

bind lao_fifo lao_fv_peek #(
    .WIDTH(WIDTH)
) u_peek (.word(g_ram.buffer[lao_fifo_fv.g_ram_helpers.buffer_index]));
`else
bind lao_fifo lao_fv_peek #(.WIDTH(WIDTH)) u_peek (.word(g_flops.mem[lao_fifo_fv.tracked_addr]));
`endif

// Aided acquisition engine: request queue, cancels and results around the search.
module lao_acq
  import lao_pkg::*;
  import lao_acq_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic               clk,
    input logic               rst_n,
          lao_slot_if.dst     slot_in,
          lao_acq_ctl_if.acq  ctl,
          lao_acq_code_if.acq code
);

  localparam int unsigned TABLE_SIZE = 1 << CHAN_W;
  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned ENTRY_W = SEQ_W + CHAN_W;
  localparam int unsigned REQ_W = $bits(acq_req_t);

  // RESET
  // The port drives only the wrapper, whose port-open output gates the two ready outputs.
  logic rst_n_q;
  logic port_open;

  lao_reset #(
      .STAGES(2)
  ) u_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n    (rst_n_q),
      .port_open(port_open)
  );

  // REQUEST TABLE
  // Requests are kept per channel, and a FIFO of channel numbers keeps their arrival order. A
  // sequence number in each FIFO entry tells a cancelled entry from a later request of the
  // same channel.
  logic [           TABLE_SIZE-1:0] live;
  logic [                TAG_W-1:0] tags                                          [TABLE_SIZE];
  logic [                SEQ_W-1:0] seqs                                          [TABLE_SIZE];
  logic                             accept;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             order_ready;  // equal to order_room
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             order_valid;
  logic                             order_pop;
  logic [              ENTRY_W-1:0] order_head;
  logic [               CHAN_W-1:0] head_chan;
  logic [                SEQ_W-1:0] head_seq;
  logic                             head_live;
  logic [                REQ_W-1:0] table_rdata;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] order_count;
  logic                             order_room;  // registered copy of order_ready

  assign accept        = ctl.req_valid && ctl.req_ready;
  assign ctl.req_ready = port_open && order_room;
  assign head_chan     = order_head[CHAN_W-1:0];
  assign head_seq      = order_head[ENTRY_W-1:CHAN_W];
  assign head_live     = live[head_chan] && (seqs[head_chan] == head_seq);

  // The room flag follows the FIFO count one cycle ahead, so it equals order_ready without a
  // path from the FIFO to the port.
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      order_room <= 1'b1;
    end else begin
      order_room <= (order_count + accept - order_pop) != ($bits(order_count))'(QUEUE_DEPTH);
    end
  end

  lao_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n_q),
      .in_valid (accept),
      .in_ready (order_ready),
      .in_data  ({seqs[ctl.req.chan] + 1'b1, ctl.req.chan}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // A cancelled entry stays in the FIFO until it reaches the head, and by then a new request for its
  // channel can be written in the cycle it is popped, so the table is read only for a live head.
  lao_ram_1r1w #(
      .DEPTH(TABLE_SIZE),
      .WIDTH(REQ_W)
  ) u_table (
      .clk  (clk),
      .re   (order_pop && head_live),
      .raddr(head_chan),
      .rdata(table_rdata),
      .we   (accept),
      .waddr(ctl.req.chan),
      .wdata(ctl.req)
  );

  // LAUNCH
  // The head is taken only while no cancel is pending or offered, so a cancel never races a
  // launch.
  logic                  search_active;
  logic                  launching;
  logic                  search_start;
  logic     [CHAN_W-1:0] run_chan;
  logic     [ TAG_W-1:0] run_tag;
  logic                  cancel_busy;
  logic                  cancel_free;  // registered copy of !cancel_busy && !launching
  logic                  cancel_check;
  logic     [CHAN_W-1:0] cancel_chan;
  logic     [ TAG_W-1:0] cancel_tag;
  logic                  abort_wait;
  logic                  search_abort;
  logic                  search_aborted;
  logic                  result_valid;
  acq_res_t              result;
  logic                  result_drop;
  logic                  queued_match;
  logic                  running_match;

  assign order_pop = order_valid && !search_active && !launching && !ctl.res_valid && !cancel_busy &&
                     !ctl.cancel_valid;
  assign search_start = launching;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      launching <= 1'b0;
      live      <= '0;
      for (int c = 0; c < TABLE_SIZE; c++) seqs[c] <= '0;
    end else begin
      launching <= order_pop && head_live;
      if (accept) begin
        live[ctl.req.chan] <= 1'b1;
        seqs[ctl.req.chan] <= seqs[ctl.req.chan] + 1'b1;
      end
      if (order_pop && head_live) live[head_chan] <= 1'b0;
      if (cancel_check && queued_match) live[cancel_chan] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) tags[ctl.req.chan] <= ctl.req.tag;
    if (order_pop) begin
      run_chan <= head_chan;
      run_tag  <= tags[head_chan];
    end
  end

  // CANCEL
  assign ctl.cancel_ready = port_open && cancel_free;
  assign queued_match     = live[cancel_chan] && (tags[cancel_chan] == cancel_tag);
  assign running_match    = search_active && (run_chan == cancel_chan) && (run_tag == cancel_tag);

  // The ready flag is registered from the next states of cancel_busy and launching.
  logic cancel_busy_next;

  always_comb begin
    cancel_busy_next = cancel_busy;
    if (ctl.cancel_valid && ctl.cancel_ready) cancel_busy_next = 1'b1;
    if (cancel_check && !running_match) cancel_busy_next = 1'b0;
    if (abort_wait && !search_abort && (search_aborted || !search_active)) cancel_busy_next = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      cancel_free <= 1'b1;
    end else begin
      cancel_free <= !cancel_busy_next && !(order_pop && head_live);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      cancel_busy <= 1'b0;
      cancel_check <= 1'b0;
      abort_wait <= 1'b0;
      search_abort <= 1'b0;
      ctl.ack_valid <= 1'b0;
    end else begin
      cancel_check  <= 1'b0;
      search_abort  <= 1'b0;
      ctl.ack_valid <= 1'b0;
      if (ctl.cancel_valid && ctl.cancel_ready) begin
        cancel_busy  <= 1'b1;
        cancel_check <= 1'b1;
      end
      if (cancel_check) begin
        if (running_match) begin
          abort_wait   <= 1'b1;
          search_abort <= 1'b1;
        end else begin
          cancel_busy   <= 1'b0;
          ctl.ack_valid <= 1'b1;
        end
      end
      if (abort_wait && !search_abort && (search_aborted || !search_active)) begin
        abort_wait    <= 1'b0;
        cancel_busy   <= 1'b0;
        ctl.ack_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.cancel_valid && ctl.cancel_ready) begin
      cancel_chan <= ctl.cancel_chan;
      cancel_tag  <= ctl.cancel_tag;
    end
  end

  assign ctl.ack_chan = cancel_chan;

  // SEARCH
  /* verilator lint_off UNUSEDSIGNAL */
  logic               capture_start;  // bound checker only
  logic [ TIME_W-1:0] capture_time;
  logic [MAX_READS:0] reads_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  lao_acq_search #(
      .NUM_CHANNELS(SLOTS * NUM_ENGINES)
  ) u_search (
      .clk              (clk),
      .rst_n            (rst_n_q),
      .start            (search_start),
      .req              (acq_req_t'(table_rdata)),
      .abort            (search_abort),
      .slot             (slot_in.slot),
      .code_req_valid   (code.req_valid),
      .code_req_ready   (code.req_ready),
      .code_req_chan    (code.req_chan),
      .code_req_code    (code.req_code),
      .code_req_sec     (code.req_sec),
      .code_req_word    (code.req_word),
      .code_rsp_valid   (code.rsp_valid),
      .code_rsp_data    (code.rsp_data),
      .active           (search_active),
      .result_valid     (result_valid),
      .result           (result),
      .aborted          (search_aborted),
      .capture_start    (capture_start),
      .capture_time     (capture_time),
      .reads_outstanding(reads_outstanding)
  );

  assign ctl.busy = search_active;

  // RESULT
  // A result that finishes while its own cancel is being handled is dropped.
  assign result_drop = cancel_busy && (cancel_chan == result.chan) && (cancel_tag == result.tag);

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      ctl.res_valid <= 1'b0;
    end else if (result_valid && !result_drop) begin
      ctl.res_valid <= 1'b1;
    end else if (ctl.res_ready) begin
      ctl.res_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid && !result_drop) ctl.res <= result;
  end

endmodule

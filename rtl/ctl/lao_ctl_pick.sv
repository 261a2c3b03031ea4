// Choice of the next channel for the command evaluator.
module lao_ctl_pick
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter int unsigned NUM_CH = 24
) (
    input logic clk,
    input logic rst_n,

    input logic   [NUM_CH-1:0][QCNT_W-1:0] queue_count,
    input logic   [NUM_CH-1:0]             cpl_valid,
    input logic   [NUM_CH-1:0]             fl_valid,
    input phase_e [NUM_CH-1:0]             fl_phase,
    input logic   [NUM_CH-1:0]             idle_low_seen,
    input logic   [NUM_CH-1:0]             code_busy,
    input logic                            advance,        // the picked command channel is visited

    output logic              pick_cmd,
    output logic [CHAN_W-1:0] pick_cmd_chan,
    output logic              pick_fail,
    output logic [CHAN_W-1:0] pick_fail_chan
);

  // READY CHANNELS
  // The choice sees the code bursts of the previous cycle, which keeps the burst inputs off the
  // path to the queue RAM. The evaluator checks the chosen channel against the current burst.
  logic [NUM_CH-1:0] cmd_ready;
  logic [NUM_CH-1:0] fail_ready;
  logic [NUM_CH-1:0] code_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) code_busy_q <= '0;
    else code_busy_q <= code_busy;
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ready
    assign cmd_ready[c] = queue_count[c] != '0 && !cpl_valid[c] && idle_low_seen[c] &&
                          !code_busy_q[c] &&
                          !(fl_valid[c] && (fl_phase[c] == PH_ACQ_CANCEL ||
                                            fl_phase[c] == PH_FAILING));
    assign fail_ready[c] = fl_valid[c] && fl_phase[c] == PH_FAILING;
  end

  // ROUND ROBIN
  // The channels from the pointer upwards are searched first and the rest after them, each for its
  // lowest ready number. Two flat searches replace a rotation, which needed an adder per channel.
  logic [CHAN_W-1:0] rr_ptr;
  logic [NUM_CH-1:0] from_ptr;
  logic [NUM_CH-1:0] ready_from_ptr;
  logic [NUM_CH-1:0] first_from_ptr;
  logic [NUM_CH-1:0] first_any;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_from_ptr
    assign from_ptr[c] = CHAN_W'(c) >= rr_ptr;
  end

  assign ready_from_ptr = cmd_ready & from_ptr;
  assign first_from_ptr = ready_from_ptr & (~ready_from_ptr + 1'b1);
  assign first_any      = cmd_ready & (~cmd_ready + 1'b1);

  always_comb begin
    pick_cmd      = cmd_ready != '0;
    pick_cmd_chan = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ready_from_ptr != '0 ? first_from_ptr[c] : first_any[c]) begin
        pick_cmd_chan = pick_cmd_chan | CHAN_W'(c);
      end
    end
    pick_fail      = 1'b0;
    pick_fail_chan = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (fail_ready[c]) begin
        pick_fail      = 1'b1;
        pick_fail_chan = CHAN_W'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_ptr <= '0;
    end else if (advance) begin
      rr_ptr <= (pick_cmd_chan == CHAN_W'(NUM_CH - 1)) ? '0 : pick_cmd_chan + 1'b1;
    end
  end

endmodule

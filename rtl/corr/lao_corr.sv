// Correlator engines and the dump arbiter.
module lao_corr
  import lao_pkg::*;
#(
  parameter int unsigned NUM_ENGINES  = 8,
  parameter bit          DATA_TAPS_EN = 1'b1,
  parameter bit          VEVL_TAPS_EN = 1'b1
) (
  input logic           clk,
  input logic           rst_n,
        lao_slot_if.dst slot_in,
        lao_rep_if.corr rep_in,
        lao_dump_if.src dump_out
);

  localparam int unsigned NUM_BUFFERS = SLOTS * NUM_ENGINES;

  // RESET
  logic rst_n_q;

  lao_reset #(
    .STAGES(2)
  ) u_reset (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n    (rst_n_q),
    .port_open()
  );

  // SLOT DELAY
  // Stage REP_LAT-1 meets the replica (p0), stage REP_LAT holds the accumulate step (p1).
  logic  [REP_LAT:0] valid_pipe;
  slot_t             slot_pipe  [REP_LAT+1];

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[REP_LAT-1:0], slot_in.slot.valid};
    end
  end

  always_ff @(posedge clk) begin
    slot_pipe[0] <= slot_in.slot;
    for (int k = 1; k <= REP_LAT; k++) begin
      slot_pipe[k] <= slot_pipe[k-1];
    end
  end

  // ENGINES
  logic  [NUM_BUFFERS-1:0] buf_full;
  logic  [NUM_BUFFERS-1:0] buf_write;
  logic  [NUM_BUFFERS-1:0] buf_take;
  dump_t [NUM_BUFFERS-1:0] buf_dump;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    lao_corr_engine #(
      .ENGINE      (e),
      .DATA_TAPS_EN(DATA_TAPS_EN),
      .VEVL_TAPS_EN(VEVL_TAPS_EN)
    ) u_engine (
      .clk      (clk),
      .rst_n    (rst_n_q),
      .carr_idx (slot_in.tick[e].carr_idx),
      .acc      (slot_in.tick[e].acc),
      .istart   (slot_in.tick[e].istart),
      .dump     (slot_in.tick[e].dump),
      .first    (slot_in.tick[e].first),
      .gen      (slot_in.tick[e].gen),
      .sec_idx  (slot_in.tick[e].sec_idx),
      .sec_wipe (slot_in.tick[e].sec_wipe),
      .carr_freq(slot_in.tick[e].carr_freq),
      .code_rate(slot_in.tick[e].code_rate),
      .smp_p0   (slot_pipe[REP_LAT-1].smp),
      .replica  (rep_in.replica[e]),
      .valid_p0 (valid_pipe[REP_LAT-1]),
      .slot_p0  (slot_pipe[REP_LAT-1].slot),
      .valid_p1 (valid_pipe[REP_LAT]),
      .slot_p1  (slot_pipe[REP_LAT].slot),
      .time_p1  (slot_pipe[REP_LAT].time_at),
      .buf_take (buf_take[SLOTS*e+:SLOTS]),
      .buf_full (buf_full[SLOTS*e+:SLOTS]),
      .buf_write(buf_write[SLOTS*e+:SLOTS]),
      .buf_dump (buf_dump[SLOTS*e+:SLOTS])
    );
  end

  // DUMP ARBITER
  lao_corr_arb #(
    .NUM_BUFFERS(NUM_BUFFERS)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n_q),
    .buf_full (buf_full),
    .buf_dump (buf_dump),
    .buf_take (buf_take),
    .out_valid(dump_out.valid),
    .out_ready(dump_out.ready),
    .out_dump (dump_out.dump)
  );

endmodule

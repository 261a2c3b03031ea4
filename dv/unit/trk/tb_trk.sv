// Loop processor testbench, checked against the reference model on every update, report and symbol.
module tb_trk;
  import lao_pkg::*;

`ifdef TRK_ENGINES
  localparam int unsigned NUM_ENGINES = `TRK_ENGINES;
`else
  localparam int unsigned NUM_ENGINES = 8;
`endif
`ifdef TRK_NO_DATA_TAPS
  localparam bit DATA_TAPS_EN = 1'b0;
`else
  localparam bit DATA_TAPS_EN = 1'b1;
`endif
  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;
  localparam int unsigned NUM_ROUNDS = 330;
  localparam int unsigned ROUND_LIMIT = 20000;  // cycles for one burst to drain
  localparam int unsigned RESET_ROUND = 230;

  import "DPI-C" function void trk_tb_init(
    input int seed,
    input int with_data_taps,
    input int channels
  );
  import "DPI-C" function void trk_tb_round(input int round);
  import "DPI-C" function int trk_tb_cfg_word(
    input int ch,
    input int i
  );
  import "DPI-C" function int trk_tb_cfg_field(
    input int ch,
    input int field
  );
  import "DPI-C" function int trk_tb_sec_word(
    input int ch,
    input int code,
    input int word
  );
  import "DPI-C" function void trk_tb_make_dump(input int ch);
  import "DPI-C" function void trk_tb_next_time();
  import "DPI-C" function longint trk_tb_dump_field(input int field);
  import "DPI-C" function longint trk_tb_dump_tap(
    input int tap,
    input int comp
  );
  import "DPI-C" function void trk_tb_check_update(
    input int chan,
    input int gen,
    input int carr,
    input int rate,
    input int slew,
    input int half,
    input int sync,
    input int adj
  );
  import "DPI-C" function void trk_tb_check_report(
    input int chan,
    input int gen,
    input int kind,
    input int value,
    input longint time_at
  );
  import "DPI-C" function void trk_tb_check_symbol(
    input int chan,
    input int gen,
    input int code,
    input longint time_at,
    input longint sum_i,
    input longint sum_q
  );
  import "DPI-C" function int trk_tb_outstanding();
  import "DPI-C" function void trk_tb_reset();
  import "DPI-C" function int trk_tb_finish();

  logic clk = 1'b0;
  logic rst_n;
  int   seed;

  always #1 clk = ~clk;

  lao_dump_if dump ();
  lao_upd_if update ();
  lao_report_if report ();
  lao_loop_cfg_if loop_cfg ();
  lao_sec_rd_if sec_rd ();

  lao_trk #(
    .NUM_ENGINES (NUM_ENGINES),
    .DATA_TAPS_EN(DATA_TAPS_EN),
    .VEVL_TAPS_EN(1'b1)
  ) dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .dump_in (dump),
    .upd_out (update),
    .rpt_out (report),
    .loop_cfg(loop_cfg),
    .sec_rd  (sec_rd)
  );

  // COMMITTED SETTINGS
  loop_cfg_t cfg_mem[NUM_CHANNELS];

  task automatic load_settings();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int i = 0; i < LOOP_WORDS; i++) begin
        cfg_mem[ch].word[i] = trk_tb_cfg_word(ch, i);
      end
      cfg_mem[ch].mode      = 2'(trk_tb_cfg_field(ch, 0));
      cfg_mem[ch].n_int     = NINT_W'(trk_tb_cfg_field(ch, 1));
      cfg_mem[ch].n_ext     = NEXT_W'(trk_tb_cfg_field(ch, 2));
      cfg_mem[ch].sync_en   = 1'(trk_tb_cfg_field(ch, 3));
      cfg_mem[ch].data_en   = 1'(trk_tb_cfg_field(ch, 4));
      cfg_mem[ch].sec_valid = 1'(trk_tb_cfg_field(ch, 5));
      cfg_mem[ch].off_fb    = OFF_W'(trk_tb_cfg_field(ch, 6));
      cfg_mem[ch].off_sb    = OFF_W'(trk_tb_cfg_field(ch, 7));
      cfg_mem[ch].ratio     = RATIO_W'(trk_tb_cfg_field(ch, 8));
      for (int k = 0; k < NUM_CODES; k++) begin
        cfg_mem[ch].sec_len[k] = SECLEN_W'(trk_tb_cfg_field(ch, 9 + k));
      end
    end
  endtask

  always_ff @(posedge clk) begin
    loop_cfg.rd_data <= cfg_mem[loop_cfg.rd_chan];
  end

  // SECONDARY CODE READS
  logic              sec_pipe_valid[2];
  logic [CHAN_W-1:0] sec_pipe_chan [2];
  logic [       1:0] sec_pipe_code [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_pipe_valid[0] <= 1'b0;
      sec_pipe_valid[1] <= 1'b0;
    end else begin
      sec_pipe_valid[0] <= sec_rd.req_valid;
      sec_pipe_valid[1] <= sec_pipe_valid[0];
    end
    sec_pipe_chan[0] <= sec_rd.req_chan;
    sec_pipe_code[0] <= sec_rd.req_code;
    sec_pipe_chan[1] <= sec_pipe_chan[0];
    sec_pipe_code[1] <= sec_pipe_code[0];
  end

  always_comb begin
    sec_rd.rsp_valid = sec_pipe_valid[1];
    for (int w = 0; w < 4; w++) begin
      sec_rd.rsp_data[32*w+:32] =
          trk_tb_sec_word(int'(sec_pipe_chan[1]), int'(sec_pipe_code[1]), w);
    end
  end

  // SERVICE TIME
  // Cycles from the later of a dump's arrival and the previous update to the dump's own update.
  longint push_cycle[$];
  longint cycle_count = 0;
  longint last_update = 0;
  longint worst_service = 0;

  always @(posedge clk) begin
    cycle_count++;
    if (!rst_n) begin
      push_cycle.delete();
      last_update = 0;
    end
    if (rst_n && dump.valid && dump.ready) push_cycle.push_back(cycle_count);
    if (rst_n && update.valid && push_cycle.size() != 0) begin
      longint start;
      start = push_cycle.pop_front();
      if (last_update > start) start = last_update;
      if (cycle_count - start > worst_service) worst_service = cycle_count - start;
      last_update = cycle_count;
    end
  end

  // RESULT CHECKS
  always @(posedge clk) begin
    if (rst_n && update.valid) begin
      trk_tb_check_update(int'(update.upd.chan), int'(update.upd.gen), int'(update.upd.carr_freq),
                          int'(update.upd.code_rate), int'(update.upd.slew),
                          int'(update.upd.half_cycle), int'(update.upd.sync),
                          int'(update.upd.sec_adj));
    end
    if (rst_n && report.rpt_valid) begin
      trk_tb_check_report(int'(report.rpt.chan), int'(report.rpt.gen), int'(report.rpt.kind),
                          int'(report.rpt.value), longint'(report.rpt.time_at));
    end
    if (rst_n && report.sym_valid) begin
      trk_tb_check_symbol(int'(report.sym.chan), int'(report.sym.gen), int'(report.sym.code),
                          longint'(report.sym.time_at), longint'(report.sym.sum_i),
                          longint'(report.sym.sum_q));
    end
  end

  // DUMP DRIVER
  // With at_edge set the caller already stands on a falling edge.
  task automatic send_dump(input int ch, input bit at_edge = 1'b0);
    dump_t d;
    trk_tb_make_dump(ch);
    d           = '0;
    d.chan      = CHAN_W'(trk_tb_dump_field(0));
    d.gen       = GEN_W'(trk_tb_dump_field(1));
    d.first     = 1'(trk_tb_dump_field(2));
    d.sec_wipe  = 1'(trk_tb_dump_field(3));
    d.count     = CNT_W'(trk_tb_dump_field(4));
    d.time_at   = TIME_W'(trk_tb_dump_field(5));
    d.carr_freq = CARR_W'(trk_tb_dump_field(6));
    d.code_rate = RATE_W'(trk_tb_dump_field(7));
    for (int k = 0; k < NUM_CODES; k++) begin
      d.sec_idx[k] = SEC_W'(trk_tb_dump_field(8 + k));
    end
    for (int t = 0; t < NUM_TAPS_MAX; t++) begin
      d.taps[t].i = ACC_W'(trk_tb_dump_tap(t, 0));
      d.taps[t].q = ACC_W'(trk_tb_dump_tap(t, 1));
    end
    if (!at_edge) @(negedge clk);
    dump.valid = 1'b1;
    dump.dump  = d;
    @(posedge clk);
    while (!dump.ready) @(posedge clk);
  endtask

  // Reset in mid-burst. Queued dumps are lost, and every channel starts again with a first dump of
  // the same generation, so reinitialisation cannot rest on a generation change. The task returns on
  // the falling edge before E2 of the reset exit, ready for a dump in the first cycle that can take
  // one.
  task automatic reset_in_traffic();
    @(negedge clk);
    dump.valid = 1'b0;
    repeat (150) @(negedge clk);
    rst_n = 1'b0;
    trk_tb_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // The record path stalls now and then, which the loop queue must follow. Stimulus changes on the
  // falling edge to stay clear of the DUT sampling edge.
  always @(negedge clk) begin
    dump.ready = ($urandom % 4) != 0;
  end

  initial begin
    int cycles;
    int errors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trk_tb_init(seed, int'(DATA_TAPS_EN), NUM_CHANNELS);
    load_settings();
    rst_n      = 1'b0;
    dump.valid = 1'b0;
    dump.dump  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int round = 0; round < NUM_ROUNDS; round++) begin
      trk_tb_round(round);
      load_settings();
      // every channel dumps in one burst, in a new order each round
      for (int n = 0; n < NUM_CHANNELS; n++) begin
        if (round == RESET_ROUND && n == NUM_CHANNELS / 2) begin
          reset_in_traffic();
          send_dump((n * 7 + round * 5) % NUM_CHANNELS, 1'b1);
        end else begin
          send_dump((n * 7 + round * 5) % NUM_CHANNELS);
        end
      end
      @(negedge clk);
      dump.valid = 1'b0;
      trk_tb_next_time();
      cycles = 0;
      while (trk_tb_outstanding() != 0 && cycles < ROUND_LIMIT) begin
        @(posedge clk);
        cycles++;
      end
      if (cycles >= ROUND_LIMIT) begin
        $error("round %0d did not drain in %0d cycles", round, ROUND_LIMIT);
        break;
      end
    end

    repeat (20) @(posedge clk);
    errors = trk_tb_finish();
    $display("longest service time %0d cycles", worst_service);
    if (worst_service > 400) begin
      $error("service time above the 400-cycle budget");
    end
    if (errors != 0) begin
      $error("%0d mismatches", errors);
    end else begin
      $display("PASS tb_trk seed %0d", seed);
    end
    $finish;
  end

endmodule

// Assertions on the loop processor: dumps taken in order, one timely update per dump, no overflow.
module lao_trk_chk
  import lao_pkg::*;
#(
  parameter  int unsigned QUEUE_DEPTH = 32,
  parameter  int unsigned UPD_BUDGET  = 400,                 // cycles per dump in the queue
  localparam int unsigned PTR_W       = $clog2(QUEUE_DEPTH)
) (
  input logic              clk,
  input logic              rst_n,
  input logic              dump_valid,
  input logic              dump_ready,
  input logic [CHAN_W-1:0] dump_chan,
  input logic [ GEN_W-1:0] dump_gen,
  input logic              head_valid,
  input logic [CHAN_W-1:0] head_chan,
  input logic [ GEN_W-1:0] head_gen,
  input logic              pop,
  input logic              upd_valid,
  input logic [CHAN_W-1:0] upd_chan,
  input logic [ GEN_W-1:0] upd_gen,
  input logic [   PTR_W:0] occupancy,
  input logic              overflow
);

  // DUMPS AWAITING THEIR UPDATE
  // Each dump gets a deadline of 400 cycles after the later of its arrival and the deadline of the
  // dump ahead of it.
  logic [CHAN_W-1:0] wait_chan     [QUEUE_DEPTH];
  logic [ GEN_W-1:0] wait_gen      [QUEUE_DEPTH];
  logic [      31:0] wait_deadline [QUEUE_DEPTH];
  logic [ PTR_W-1:0] wr_ptr;
  logic [ PTR_W-1:0] rd_ptr;
  logic [   PTR_W:0] waiting;
  logic [      31:0] now;
  logic [      31:0] last_deadline;
  logic [      31:0] new_deadline;
  logic              fire;

  assign fire = dump_valid && dump_ready;
  assign new_deadline = ((waiting != '0 && last_deadline > now) ? last_deadline : now) + UPD_BUDGET;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr        <= '0;
      rd_ptr        <= '0;
      waiting       <= '0;
      now           <= '0;
      last_deadline <= '0;
    end else begin
      now <= now + 1'b1;
      if (fire) begin
        wait_chan[wr_ptr]     <= dump_chan;
        wait_gen[wr_ptr]      <= dump_gen;
        wait_deadline[wr_ptr] <= new_deadline;
        last_deadline         <= new_deadline;
        wr_ptr                <= wr_ptr + 1'b1;
      end
      if (upd_valid && waiting != '0) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      waiting <= waiting + (PTR_W + 1)'(fire) - (PTR_W + 1)'(upd_valid && waiting != '0);
    end
  end

  // DUMPS TAKEN
  // Every transfer adds one to the queue fill and every pop of the head takes one away.
  logic           counted;
  logic [PTR_W:0] expected_fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted       <= 1'b0;
      expected_fill <= '0;
    end else begin
      counted       <= 1'b1;
      expected_fill <= occupancy + (PTR_W + 1)'(fire) - (PTR_W + 1)'(pop);
    end
  end

  a_queue_fill_counts_dumps :
  assert property (@(posedge clk) disable iff (!rst_n) counted |-> occupancy == expected_fill)
  else
    $error(
        "loop queue holds %0d dumps, %0d expected", $sampled(occupancy), $sampled(expected_fill)
    );

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !overflow && occupancy <= (PTR_W + 1)'(QUEUE_DEPTH))
  else $error("loop queue overflow");

  // ONE UPDATE PER DUMP
  a_update_has_dump :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> waiting != '0)
  else $error("update for channel %0d without a dump", upd_chan);

  a_update_matches_oldest_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid |-> upd_chan == wait_chan[rd_ptr] && upd_gen == wait_gen[rd_ptr])
  else
    $error(
        "update for channel %0d generation %0d, expected channel %0d generation %0d",
        upd_chan,
        upd_gen,
        wait_chan[rd_ptr],
        wait_gen[rd_ptr]
    );

  a_update_before_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting != '0 |-> now <= wait_deadline[rd_ptr])
  else $error("update for channel %0d is late", wait_chan[rd_ptr]);

  a_waiting_within_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= (PTR_W + 1)'(QUEUE_DEPTH));

  // QUEUE ORDER
  // Every dump taken reaches the head once, in arrival order, so none is lost or duplicated.
  logic [CHAN_W-1:0] taken_chan[QUEUE_DEPTH];
  logic [ GEN_W-1:0] taken_gen [QUEUE_DEPTH];
  logic [ PTR_W-1:0] taken_wr_ptr;
  logic [ PTR_W-1:0] taken_rd_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_wr_ptr <= '0;
      taken_rd_ptr <= '0;
    end else begin
      if (fire) begin
        taken_chan[taken_wr_ptr] <= dump_chan;
        taken_gen[taken_wr_ptr]  <= dump_gen;
        taken_wr_ptr             <= taken_wr_ptr + 1'b1;
      end
      if (pop) begin
        taken_rd_ptr <= taken_rd_ptr + 1'b1;
      end
    end
  end

  a_pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_head_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> head_chan == taken_chan[taken_rd_ptr] && head_gen == taken_gen[taken_rd_ptr])
  else
    $error(
        "queue head is channel %0d generation %0d, expected channel %0d generation %0d",
        head_chan,
        head_gen,
        taken_chan[taken_rd_ptr],
        taken_gen[taken_rd_ptr]
    );

  // CYCLES PER DUMP
  // Cycles from the dump reaching the head of the queue to its update, 400 at most.
  logic [31:0] head_age;
  logic        head_updated;

  always_ff @(posedge clk) begin
    if (!rst_n || !head_valid || pop) begin
      head_age     <= '0;
      head_updated <= 1'b0;
    end else begin
      if (upd_valid) begin
        head_updated <= 1'b1;
      end
      if (!head_updated && !upd_valid) begin
        head_age <= head_age + 1'b1;
      end
    end
  end

  a_update_within_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_age <= UPD_BUDGET)
  else $error("update for channel %0d more than %0d cycles after its dump reached the head",
              head_chan, UPD_BUDGET);

endmodule

// Magnitude bound of the loop CORDIC, on which the code discriminator relies.
module lao_trk_cordic_chk #(
  parameter int unsigned MAG_W = 44
) (
  input logic             clk,
  input logic             rst_n,
  input logic             out_valid,
  input logic [MAG_W-1:0] out_mag
);

  // The pipeline starts from any value, so the check starts once it has been reset. The guard sits
  // in the antecedent because disable iff would read this edge's update of reset_seen.
  bit reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_magnitude_bound :
  assert property (@(posedge clk) reset_seen && out_valid |-> !out_mag[MAG_W-1])
  else $error("CORDIC magnitude %0h reaches bit %0d", $sampled(out_mag), MAG_W - 1);

endmodule

// Magnitudes read by the code discriminator, which must keep within the CORDIC bound.
module lao_trk_disc_chk #(
  parameter int unsigned MAG_W    = 44,
  parameter int unsigned NUM_MAGS = 7
) (
  input logic             clk,
  input logic             rst_n,
  input logic             read,
  input logic [MAG_W-1:0] mag[NUM_MAGS]
);

  bit   reset_seen = 1'b0;
  logic over;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    over = 1'b0;
    for (int k = 0; k < NUM_MAGS; k++) over |= mag[k][MAG_W-1];
  end

  a_magnitude_in_bound :
  assert property (@(posedge clk) reset_seen && rst_n && read |-> !over)
  else $error("discriminator reads a magnitude with bit %0d set", MAG_W - 1);

endmodule

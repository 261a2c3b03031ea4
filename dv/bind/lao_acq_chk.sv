// Assertions on the acquisition engine's control and code ports.
module lao_acq_chk
  import lao_pkg::*;
#(
    parameter int unsigned NUM_ENGINES  = 8,
    parameter int unsigned CANCEL_BOUND = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rst_n_unit,  // registered copy inside the unit
    input logic                  req_valid,
    input logic                  req_ready,
    input acq_req_t              req,
    input logic                  cancel_valid,
    input logic                  cancel_ready,
    input logic     [CHAN_W-1:0] cancel_chan,
    input logic     [ TAG_W-1:0] cancel_tag,
    input logic                  ack_valid,
    input logic     [CHAN_W-1:0] ack_chan,
    input logic                  res_valid,
    input logic                  res_ready,
    input acq_res_t              res,
    input logic                  busy,
    input logic                  code_req_valid,
    input logic                  code_req_ready,
    input logic     [CHAN_W-1:0] code_req_chan,
    input logic     [       1:0] code_req_code,
    input logic                  code_req_sec,
    input logic     [       7:0] code_req_word,
    input logic                  code_rsp_valid,
    input logic     [       4:0] reads_outstanding,
    input logic                  capture_start,
    input logic     [TIME_W-1:0] capture_time,
    input logic                  search_start,
    input logic                  search_abort,
    input logic                  mul_issue,
    input logic                  mul_done
);

  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;

  // HANDSHAKES
  a_res_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready |=> res_valid && $stable(
      res
  ));

  // A cancelled search issues no further code read, so its abort withdraws a waiting request.
  a_code_req_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    code_req_valid && !code_req_ready && !search_abort |=> code_req_valid && $stable(
      {code_req_chan, code_req_code, code_req_sec, code_req_word}
  ));

  a_no_code_read_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) search_abort |=> !code_req_valid);

  a_at_most_four_code_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= 5'd4);

  a_readies_low_in_reset :
  assert property (@(posedge clk) !rst_n_unit |-> !req_ready && !cancel_ready);

  a_capture_only_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) capture_start |-> busy);

  // SEARCH MULTIPLIER
  // Multiplies issued since the last search start and not yet answered. A product that arrives
  // while none is pending was issued by an earlier search.
  logic [3:0] mul_pending;

  always_ff @(posedge clk) begin
    if (!rst_n_unit || search_start) begin
      mul_pending <= '0;
    end else begin
      mul_pending <= mul_pending + 4'(mul_issue) - 4'(mul_done);
    end
  end

  a_product_of_own_search :
  assert property (@(posedge clk) disable iff (!rst_n_unit) mul_done |-> mul_pending != '0);

  // LIVE REQUESTS
  // A channel is live from its request until its result is taken or its cancel is acknowledged.
  // A cancel counts only when its tag is the channel's live one.
  logic [NUM_CHANNELS-1:0] live;
  logic [NUM_CHANNELS-1:0] cancelled;
  logic [       TAG_W-1:0] live_tag   [NUM_CHANNELS];
  logic                    cancel_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live       <= '0;
      cancelled  <= '0;
      cancel_hit <= 1'b0;
    end else begin
      if (cancel_valid && cancel_ready) begin
        cancel_hit <= (cancel_chan < CHAN_W'(NUM_CHANNELS)) && live[cancel_chan] &&
                      (live_tag[cancel_chan] == cancel_tag);
      end
      if (res_valid && res_ready && (res.chan < CHAN_W'(NUM_CHANNELS))) live[res.chan] <= 1'b0;
      if (ack_valid && cancel_hit && (ack_chan < CHAN_W'(NUM_CHANNELS))) begin
        live[ack_chan]      <= 1'b0;
        cancelled[ack_chan] <= 1'b1;
      end
      if (req_valid && req_ready && (req.chan < CHAN_W'(NUM_CHANNELS))) begin
        live[req.chan]      <= 1'b1;
        cancelled[req.chan] <= 1'b0;
        live_tag[req.chan]  <= req.tag;
      end
    end
  end

  a_one_live_request_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ready |-> (req.chan >= CHAN_W'(NUM_CHANNELS)) || !live[req.chan]);

  a_no_code_read_for_cancelled_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    code_req_valid |-> (code_req_chan >= CHAN_W'(NUM_CHANNELS)) || !cancelled[code_req_chan]);

  // CANCEL BOUND
  logic                            cancel_open;
  logic [$clog2(CANCEL_BOUND+1):0] cancel_age;
  logic [              CHAN_W-1:0] open_chan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_open <= 1'b0;
      cancel_age  <= '0;
    end else if (cancel_valid && cancel_ready) begin
      cancel_open <= 1'b1;
      cancel_age  <= '0;
      open_chan   <= cancel_chan;
    end else if (ack_valid) begin
      cancel_open <= 1'b0;
    end else if (cancel_open) begin
      cancel_age <= cancel_age + 1'b1;
    end
  end

  a_ack_within_cancel_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_open |-> cancel_age < ($bits(
      cancel_age
  ))'(CANCEL_BOUND));

  a_ack_matches_open_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> cancel_open && (ack_chan == open_chan));

  a_one_cancel_open_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_open |-> !cancel_ready || ack_valid);

endmodule

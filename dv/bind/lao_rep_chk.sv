// Assertions on the code loader, code ownership, chip windows and replicas.
module lao_rep_chk
  import lao_pkg::*;
#(
    parameter int unsigned NUM_ENGINES  = 8,
    parameter bit          DATA_TAPS_EN = 1'b1,
    parameter bit          VEVL_TAPS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n_port,
    input logic rst_n_unit,
    input logic slot_valid,
    input logic [SLOT_W-1:0] slot,

    // AXI4
    input logic [ 3:0] awid,
    input logic [19:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] wdata,
    input logic [ 7:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 3:0] bid,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [ 3:0] arid,
    input logic [19:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic        arvalid,
    input logic        arready,
    input logic [ 3:0] rid,
    input logic [63:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rlast,
    input logic        rvalid,
    input logic        rready,

    // CODE OWNERSHIP AND WRITES
    input logic [     MAX_CHANNELS-1:0] code_idle,
    input logic [     MAX_CHANNELS-1:0] code_busy,
    input logic [SLOTS*NUM_ENGINES-1:0] ram_we,
    input logic                         sec_we,
    input logic [                  7:0] sec_beat,

    // READ PORTS
    input logic acq_req_valid,
    input logic acq_req_ready,
    input logic acq_rsp_valid,
    input logic sec_req_valid,
    input logic sec_rsp_valid,

    // WINDOWS AND REPLICAS
    input logic [NUM_ENGINES-1:0]                   window_miss,
    input rep_t [NUM_ENGINES-1:0][NUM_TAPS_MAX-1:0] replica
);

  localparam int unsigned NUM_CH = SLOTS * NUM_ENGINES;

  // CHECKER RESET
  // The unit's flops take their reset from a registered copy of rst_n, which changes at the
  // clock edge. A copy taken at the falling edge holds, across each rising edge, the value that
  // the flops see there, so the checks and their history pause exactly while the unit is reset.
  // The unit keeps running for two cycles after the port falls, and so do the checks. Nothing is
  // checked before the first reset, because the reset stages start from any value.
  logic rst_n_seen;
  bit   reset_done = 1'b0;
  logic rst_n;

  always @(negedge clk) begin
    rst_n_seen <= rst_n_unit;
    if (!rst_n_unit) reset_done <= 1'b1;
  end

  assign rst_n = rst_n_seen && reset_done;
  localparam logic [NUM_TAPS_MAX-1:0] TAP_MASK = tap_mask(VEVL_TAPS_EN, DATA_TAPS_EN);
  localparam int unsigned DEPTH = 4;

  typedef logic [NUM_CH-1:0] chan_mask_t;

  // Channels touched by a supported, mapped burst, none otherwise.
  function automatic chan_mask_t touched(input logic [19:0] addr, input logic [7:0] len,
                                         input logic [2:0] size, input logic [1:0] burst);
    chan_mask_t mask;
    int         first;
    int         last;
    mask  = '0;
    first = int'(addr) & ~7;
    last  = first + 8 * (int'(len) + 1) - 1;
    if (burst != 2'b01 || size != 3'd3 || (first >> 11) != (last >> 11)) return '0;
    for (int a = first; a <= last; a += 8) begin
      int c;
      if (a < 'h40000) c = a / 'h2000;
      else if (a < 'h40000 + 'h40 * MAX_CHANNELS) c = (a - 'h40000) / 'h40;
      else return '0;
      if (c >= NUM_CH) return '0;
      mask[c] = 1'b1;
    end
    return mask;
  endfunction

  // HANDSHAKES
  // A master drops its valids when the reset port falls, so a transfer waiting at that edge is
  // abandoned rather than held.
  property hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || !rst_n_port) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_payload_held :
  assert property (hold(awvalid, awready, {awid, awaddr, awlen, awsize, awburst}));
  a_w_payload_held :
  assert property (hold(wvalid, wready, {wdata, wstrb, wlast}));
  a_b_payload_held :
  assert property (hold(bvalid, bready, {bid, bresp}));
  a_ar_payload_held :
  assert property (hold(arvalid, arready, {arid, araddr, arlen, arsize, arburst}));
  a_r_payload_held :
  assert property (hold(rvalid, rready, {rid, rdata, rresp, rlast}));

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n_unit |-> !awready && !wready && !arready && !acq_req_ready);
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n_unit |-> !bvalid && !rvalid);

  // SLOT INDEX
  // The engines select one of their three channels by the slot number of the bus. The number is
  // not reset, so it is checked only with its valid.
  a_slot_range :
  assert property (@(posedge clk) !rst_n || !slot_valid || 32'(slot) < SLOTS);

  // WRITE BURST ORDER
  logic [3:0] aw_id[DEPTH];
  logic [7:0] aw_len[DEPTH];
  chan_mask_t aw_ok[DEPTH];  // channels written by the burst, idle at acceptance
  chan_mask_t aw_any[DEPTH];
  logic [2:0] aw_count;
  logic [1:0] aw_rd;
  logic [1:0] aw_wr;
  logic [2:0] w_done;  // bursts whose data is complete
  logic [7:0] w_beat;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  chan_mask_t aw_mask;
  chan_mask_t open_ok;
  chan_mask_t open_any;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign aw_mask = touched(awaddr, awlen, awsize, awburst);

  always_comb begin
    open_ok  = '0;
    open_any = '0;
    for (int n = 0; n < DEPTH; n++) begin
      if (3'(n) < aw_count) begin
        open_ok |= aw_ok[2'(aw_rd+n)];
        open_any |= aw_any[2'(aw_rd+n)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      aw_rd    <= '0;
      aw_wr    <= '0;
      w_done   <= '0;
      w_beat   <= '0;
    end else begin
      if (aw_fire) begin
        aw_id[aw_wr]  <= awid;
        aw_len[aw_wr] <= awlen;
        aw_any[aw_wr] <= aw_mask;
        aw_ok[aw_wr]  <= ((aw_mask & ~code_idle[NUM_CH-1:0]) == '0) ? aw_mask : '0;
        aw_wr         <= aw_wr + 1'b1;
      end
      if (w_fire) begin
        if (w_beat == aw_len[2'(aw_rd+w_done)]) begin
          w_beat <= '0;
          w_done <= w_done + (b_fire ? 3'd0 : 3'd1);
        end else begin
          w_beat <= w_beat + 1'b1;
          if (b_fire) w_done <= w_done - 1'b1;
        end
      end else if (b_fire) begin
        w_done <= w_done - 1'b1;
      end
      if (b_fire) aw_rd <= aw_rd + 1'b1;
      aw_count <= aw_count + 3'(aw_fire) - 3'(b_fire);
    end
  end

  a_aw_open_below_depth :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count < 3'(DEPTH));
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_done < aw_count);
  a_wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                                w_fire |-> wlast == (w_beat == aw_len[2'(aw_rd+w_done)]));
  a_b_after_last_w :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> w_done != '0);
  a_bid_matches_aw :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bid == aw_id[aw_rd]);

  // READ BURST ORDER
  logic [3:0] ar_id    [DEPTH];
  logic [7:0] ar_len   [DEPTH];
  logic [2:0] ar_count;
  logic [1:0] ar_rd;
  logic [1:0] ar_wr;
  logic [7:0] r_beat;
  logic       ar_fire;
  logic       r_fire;

  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_count <= '0;
      ar_rd    <= '0;
      ar_wr    <= '0;
      r_beat   <= '0;
    end else begin
      if (ar_fire) begin
        ar_id[ar_wr]  <= arid;
        ar_len[ar_wr] <= arlen;
        ar_wr         <= ar_wr + 1'b1;
      end
      if (r_fire) begin
        if (rlast) begin
          r_beat <= '0;
          ar_rd  <= ar_rd + 1'b1;
        end else begin
          r_beat <= r_beat + 1'b1;
        end
      end
      ar_count <= ar_count + 3'(ar_fire) - 3'(r_fire && rlast);
    end
  end

  a_ar_open_below_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count < 3'(DEPTH));
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_count != '0);
  a_rid_matches_ar :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rid == ar_id[ar_rd]);
  a_rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                               rvalid |-> rlast == (r_beat == ar_len[ar_rd]));

  // CODE OWNERSHIP
  // A channel is busy from the cycle after the acceptance of a burst into it until the response,
  // and at no other time, and only bursts accepted while it was idle write its codes.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    a_busy_held :
    assert property (@(posedge clk) disable iff (!rst_n) open_ok[c] |-> code_busy[c]);
    a_busy_from_accept :
    assert property (@(posedge clk) disable iff (!rst_n) aw_fire && aw_mask[c] |=> code_busy[c]);
    a_busy_only_burst :
    assert property (@(posedge clk) disable iff (!rst_n) code_busy[c] |-> open_any[c]);
    a_write_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
                                   ram_we[c] || (sec_we && sec_beat[7:3] == CHAN_W'(c)) |->
                                   open_ok[c]);
  end

  if (NUM_CH < MAX_CHANNELS) begin : g_pad
    a_busy_zero_past_build :
    assert property (@(posedge clk) disable iff (!rst_n) code_busy[MAX_CHANNELS-1:NUM_CH] == '0);
  end

  // READ PORT LATENCY
  // Acquisition reads wait for their channel's RAM, at most one cycle in three, so each is
  // answered two to ACQ_RSP_MAX cycles after acceptance.
  localparam int unsigned ACQ_RSP_MAX = 6;

  logic [2:0] acq_open;

  always_ff @(posedge clk) begin
    if (!rst_n) acq_open <= '0;
    else acq_open <= acq_open + 3'(acq_req_valid && acq_req_ready) - 3'(acq_rsp_valid);
  end

  a_acq_rsp_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  acq_req_valid && acq_req_ready |-> ##[2:ACQ_RSP_MAX] acq_rsp_valid);
  a_acq_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) acq_rsp_valid |-> acq_open != '0);
  a_acq_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) acq_open <= 3'd4);
  a_sec_rsp_in_two :
  assert property (@(posedge clk) disable iff (!rst_n) sec_req_valid |-> ##2 sec_rsp_valid);
  a_sec_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sec_rsp_valid |-> $past(sec_req_valid, 2));

  // WINDOWS AND REPLICA BOUNDS
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_window_holds_tap_chips :
    assert property (@(posedge clk) disable iff (!rst_n) !window_miss[e]);

    for (genvar tap = 0; tap < NUM_TAPS_MAX; tap++) begin : g_tap
      localparam int BOUND = (tap <= TAP_FB_VL) ? 8 : 4;
      if (TAP_MASK[tap]) begin : g_present
        a_replica_in_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
                                  replica[e][tap].re <= BOUND && replica[e][tap].re >= -BOUND &&
                                  replica[e][tap].im <= BOUND && replica[e][tap].im >= -BOUND);
      end else begin : g_absent
        a_absent_tap_zero :
        assert property (@(posedge clk) disable iff (!rst_n) replica[e][tap] == '0);
      end
    end
  end

endmodule

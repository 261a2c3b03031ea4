// Secondary code phase search scoring one hypothesis per cycle with a wide XOR and population count.
module lao_trk_sync
  import lao_pkg::*;
  import lao_trk_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               start,
  input  logic [   CHAN_W-1:0]               chan,
  input  logic [          1:0]               code,
  input  logic [NUM_CODES-1:0][SECLEN_W-1:0] sec_len,
  input  logic [  SEC_MAX-1:0]               hist,
  input  logic [          7:0]               threshold,
  output logic                               done,
  output logic                               found,
  output logic [    SEC_W-1:0]               delta,
  output logic [NUM_CODES-1:0][   SEC_W-1:0] adj,
  output logic                               sec_req_valid,
  output logic [   CHAN_W-1:0]               sec_req_chan,
  output logic [          1:0]               sec_req_code,
  input  logic                               sec_rsp_valid,
  input  logic [  SEC_MAX-1:0]               sec_rsp_data
);

  typedef enum logic [1:0] {
    SYNC_IDLE  = 2'd0,
    SYNC_READ  = 2'd1,
    SYNC_SCORE = 2'd2,
    SYNC_DRAIN = 2'd3
  } sync_state_e;

  sync_state_e                            state;
  logic        [ SECLEN_W-1:0]            length;
  logic        [  SEC_MAX-1:0]            in_range;  // bits below the pilot length
  logic        [  SEC_MAX-1:0]            pattern;  // transitions rotated by the hypothesis
  logic        [ SECLEN_W-1:0]            hypothesis;
  logic        [NUM_CODES-1:0][SEC_W-1:0] residue;  // hypothesis mod each code length
  logic        [  SEC_MAX-1:0]            agree;
  logic                                   agree_valid;
  logic        [    SEC_W-1:0]            agree_delta;
  logic        [NUM_CODES-1:0][SEC_W-1:0] agree_residue;
  logic        [ SECLEN_W-1:0]            score;
  logic        [ SECLEN_W-1:0]            best_score;
  logic                                   best_valid;
  logic        [  SEC_MAX-1:0]            transitions;
  logic        [  SEC_MAX-1:0]            rotated;

  // TRANSITIONS OF THE LOADED CODE
  always_comb begin
    transitions = sec_rsp_data ^ {sec_rsp_data[SEC_MAX-2:0], sec_rsp_data[SEC_W'(length-1)]};
  end

  // ROTATION BY ONE INSIDE THE CODE LENGTH
  always_comb begin
    for (int s = 0; s < SEC_MAX; s++) begin
      if (SECLEN_W'(s) == length - 1) begin
        rotated[s] = pattern[0];
      end else if (s < SEC_MAX - 1) begin
        rotated[s] = pattern[s+1];
      end else begin
        rotated[s] = 1'b0;
      end
    end
  end

  always_comb begin
    score = '0;
    for (int s = 0; s < SEC_MAX; s++) begin
      score = score + SECLEN_W'(agree[s]);
    end
  end

  // SEARCH SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= SYNC_IDLE;
      sec_req_valid <= 1'b0;
      done          <= 1'b0;
      agree_valid   <= 1'b0;
    end else begin
      sec_req_valid <= 1'b0;
      done          <= 1'b0;
      agree_valid   <= 1'b0;
      case (state)
        SYNC_IDLE: begin
          if (start) begin
            sec_req_valid <= 1'b1;
            state         <= SYNC_READ;
          end
        end
        SYNC_READ: begin
          if (sec_rsp_valid) begin
            state <= SYNC_SCORE;
          end
        end
        SYNC_SCORE: begin
          agree_valid <= 1'b1;
          if (hypothesis == length - 1) begin
            state <= SYNC_DRAIN;
          end
        end
        default: begin
          if (!agree_valid) begin
            done  <= 1'b1;
            state <= SYNC_IDLE;
          end
        end
      endcase
    end
  end

  // HYPOTHESIS REGISTERS
  always_ff @(posedge clk) begin
    if (state == SYNC_IDLE && start) begin
      sec_req_chan <= chan;
      sec_req_code <= code;
      length       <= sec_len[code];
      in_range     <= ~({SEC_MAX{1'b1}} << sec_len[code]);
    end

    if (state == SYNC_READ) begin
      pattern    <= transitions;
      hypothesis <= '0;
      residue    <= '0;
    end else if (state == SYNC_SCORE) begin
      pattern    <= rotated;
      hypothesis <= hypothesis + 1'b1;
      for (int k = 0; k < NUM_CODES; k++) begin
        residue[k] <= (SECLEN_W'(residue[k]) + 1'b1 >= sec_len[k]) ? '0 : residue[k] + 1'b1;
      end
    end

    agree         <= ~(hist ^ pattern) & in_range;
    agree_delta   <= SEC_W'(hypothesis);
    agree_residue <= residue;
  end

  // BEST HYPOTHESIS
  // The lowest hypothesis wins a tie, so only a strictly higher score replaces the best.
  always_ff @(posedge clk) begin
    if (state == SYNC_READ) begin
      best_valid <= 1'b0;
      best_score <= '0;
    end else if (agree_valid && (!best_valid || score > best_score)) begin
      best_valid <= 1'b1;
      best_score <= score;
      delta      <= agree_delta;
      adj        <= agree_residue;
    end
  end

  assign found = best_valid && (best_score >= SECLEN_W'(threshold));

endmodule

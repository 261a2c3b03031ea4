// Sizes, constants and small helpers of the acquisition engine.
package lao_acq_pkg;
  import lao_pkg::*;

  // SNAPSHOT
  localparam int unsigned SNAP_SAMPLES = 163840;
  localparam int unsigned SNAP_RAMS = 10;
  localparam int unsigned SNAP_ADDR_W = 12;
  localparam int unsigned NDEC_W = 18;  // decimated samples per capture
  localparam int unsigned SNAP_LIMIT = SNAP_SAMPLES - 1;

  // SEARCH GRID
  localparam int unsigned NUM_CORR = 256;
  localparam int unsigned CORR_GROUPS = 16;
  localparam int unsigned SUM_W = 22;  // coherent sum, |sum| <= 12 x 163840
  localparam int unsigned CELL_W = 16;
  localparam int unsigned GRID_RAMS = 16;
  localparam int unsigned TOP_ENTRIES = 16;
  localparam int unsigned DELAY_W = 10;
  localparam int unsigned BIN_W = 6;
  localparam int unsigned SHIFT_W = 5;

  // SAMPLE FORMATS
  localparam int unsigned MIX_W = 7;  // mixer and halfband outputs
  localparam int unsigned WIPE_OUT_W = 5;  // bin-wiped snapshot sample, |x| <= 12
  localparam int signed REQUANT_LEVEL = 8;

  // PHASE ARITHMETIC
  localparam int unsigned ELAPSED_W = 28;
  localparam logic [17:0] RATE_PER_CARRIER = 18'd144010;  // round(2^25 / 233)
  localparam int unsigned HANDOFF_LEAD = 256;
  localparam int unsigned MAX_READS = 4;

  // Carrier wipeoff table of the datapath, cosine and sine per phase index.
  function automatic logic signed [2:0] wipe_cos(input logic [CIDX_W-1:0] index);
    case (index)
      4'd0, 4'd15: return 3'sd3;
      4'd1, 4'd2, 4'd13, 4'd14: return 3'sd2;
      4'd3, 4'd12: return 3'sd1;
      4'd4, 4'd11: return -3'sd1;
      4'd5, 4'd6, 4'd9, 4'd10: return -3'sd2;
      default: return -3'sd3;
    endcase
  endfunction

  function automatic logic signed [2:0] wipe_sin(input logic [CIDX_W-1:0] index);
    return wipe_cos(index - 4'd4);
  endfunction

endpackage

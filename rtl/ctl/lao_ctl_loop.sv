// Committed loop settings per channel, two banks per channel in one RAM.
module lao_ctl_loop
  import lao_pkg::*;
#(
    parameter int unsigned NUM_CH = 24
) (
    input logic clk,
    input logic rst_n,

    input logic                   stage_valid,  // settings of an armed command
    input logic      [CHAN_W-1:0] stage_chan,
    input loop_cfg_t              stage_data,
    input logic      [NUM_CH-1:0] commit,       // the armed command took effect

    lao_loop_cfg_if.ctl loop_cfg
);

  localparam int unsigned DEPTH = 2 * NUM_CH;

  // The staged settings go to the bank not in use, and a commit flips the bank, so no copy is
  // needed between arming and commit.
  logic [NUM_CH-1:0] bank;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank[c] <= 1'b0;
      end else if (commit[c]) begin
        bank[c] <= !bank[c];
      end
    end
  end

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [      ADDR_W-1:0] waddr;
  logic [      ADDR_W-1:0] raddr;
  logic                    read_bank;
  logic                    read_en;

  // widened so that a channel number indexes it in every build
  logic [MAX_CHANNELS-1:0] bank_all;

  assign bank_all  = MAX_CHANNELS'(bank);
  assign waddr     = ADDR_W'({stage_chan, !bank_all[stage_chan]});
  assign read_bank = bank_all[loop_cfg.rd_chan];
  assign raddr     = ADDR_W'({loop_cfg.rd_chan, read_bank});

  // The queue head holds its power-up channel number until the first dump. Cut to the RAM address,
  // a number above the build's channels names a real word, possibly the one being staged, so the
  // RAM is read only for a channel of this build.
  assign read_en   = loop_cfg.rd_chan < CHAN_W'(NUM_CH);

  lao_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(loop_cfg_t))
  ) u_ram (
      .clk  (clk),
      .re   (read_en),
      .raddr(raddr),
      .rdata(loop_cfg.rd_data),
      .we   (stage_valid),
      .waddr(waddr),
      .wdata(stage_data)
  );

endmodule

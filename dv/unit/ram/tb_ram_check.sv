// One RAM wrapper under random reads and writes, checked every cycle against a plain array.
module tb_ram_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter bit SINGLE = 1'b0,  // lao_ram_sp, else lao_ram_1r1w
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   reads,     // reads of a written word, checked the next cycle
    output int   holds,     // cycles without a read, checked to hold the last word
    output int   same_word  // reads of the word written in the cycle before
);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  // DUT
  if (SINGLE) begin : g_sp
    // One port, so a write takes the cycle and the read waits.
    lao_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .en   (re || we),
        .we   (we),
        .addr (we ? waddr : raddr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_1r1w
    lao_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end

  // REFERENCE
  logic        [ WIDTH-1:0] model          [DEPTH];
  bit                       written        [DEPTH];
  logic        [ WIDTH-1:0] expected;
  bit                       expected_known;
  bit                       read_last;
  bit                       wrote_last;
  logic        [ADDR_W-1:0] wrote_addr;
  int                       cycle;
  int unsigned              read_percent;
  int unsigned              write_percent;
  int unsigned              same_percent;
  logic                     next_we;
  logic        [ADDR_W-1:0] next_waddr;
  logic                     next_re;
  logic        [ADDR_W-1:0] next_raddr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    for (int i = 0; i < WIDTH; i += 32) bits[i+:32] = $urandom();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return '1;
      default: return bits[WIDTH-1:0];
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int a = 0; a < DEPTH; a++) written[a] = 1'b0;
      expected_known = 1'b0;
      read_last      = 1'b0;
      wrote_last     = 1'b0;
      wrote_addr     = '0;
      re    <= 1'b0;
      we    <= 1'b0;
      raddr <= '0;
      waddr <= '0;
      wdata <= '0;
      cycle = 0;
      done <= 1'b0;
      errors    = 0;
      reads     = 0;
      holds     = 0;
      same_word = 0;
    end else if (!done) begin

      // CHECK
      // rdata is the result of the previous edge, expected its model.
      if (expected_known) begin
        if (rdata !== expected) begin
          errors++;
          $error("%0d x %0d %s: cycle %0d, rdata %h, expected %h", DEPTH, WIDTH,
                 SINGLE ? "single-port" : "1r1w", cycle, rdata, expected);
        end
        if (read_last) reads++;
        else holds++;
      end

      // MODEL
      // A read sees the contents before this edge's write. The single port drops a read that
      // comes with a write.
      read_last = re && !(SINGLE && we);
      if (read_last) begin
        expected       = model[raddr];
        expected_known = written[raddr];
        if (expected_known && wrote_last && wrote_addr == raddr) begin
          same_word++;
        end
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
      wrote_last = we;
      wrote_addr = waddr;

      // STIMULUS
      // Rates change every 500 cycles, from idle spells to a read and a write in every cycle. A
      // read of the same word follows the last write. On two ports a read never meets the write
      // of its own word, which the register-file timing does not define, so that write is dropped.
      if (cycle % 500 == 0) begin
        read_percent  = $urandom_range(4) * 25;
        write_percent = $urandom_range(4) * 25;
        same_percent  = $urandom_range(2) * 25;
      end
      next_re    = ($urandom_range(99) < read_percent);
      next_we    = ($urandom_range(99) < write_percent);
      next_waddr = random_addr();
      next_raddr = ($urandom_range(99) < same_percent) ? waddr : random_addr();
      if (!SINGLE && next_re && next_we && next_raddr == next_waddr) next_we = 1'b0;
      re    <= next_re;
      raddr <= next_raddr;
      we    <= next_we;
      waddr <= next_waddr;
      wdata <= random_word();
      cycle++;
      done <= (cycle == CYCLES);
    end
  end

endmodule

// Loop queue holding dumps in arrival order in a RAM, with a registered head.
module lao_trk_queue
  import lao_pkg::*;
#(
  parameter  int unsigned DEPTH = 32,
  parameter  int unsigned WIDTH = $bits(dump_t),
  localparam int unsigned PTR_W = $clog2(DEPTH)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_dump,
  output logic             head_valid,
  output logic [WIDTH-1:0] head,
  input  logic             pop,
  output logic [  PTR_W:0] occupancy,
  output logic             overflow
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [  PTR_W:0] stored;  // written and not yet read from the RAM
  logic             read_issue;
  logic             read_busy;
  logic [WIDTH-1:0] read_data;

  // A word is counted as stored only from the cycle after its write, so a read never meets the
  // write of the same word, which the RAM would answer with old contents.
  assign read_issue = (stored != '0) && !read_busy && (!head_valid || pop);
  assign occupancy  = stored + (PTR_W + 1)'(read_busy) + (PTR_W + 1)'(head_valid);
  assign overflow   = push && (occupancy == (PTR_W + 1)'(DEPTH)) && !pop;

  // STORAGE
  lao_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk  (clk),
    .re   (read_issue),
    .raddr(rd_ptr),
    .rdata(read_data),
    .we   (push),
    .waddr(wr_ptr),
    .wdata(push_dump)
  );

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      stored     <= '0;
      read_busy  <= 1'b0;
      head_valid <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read_issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored    <= stored + (PTR_W + 1)'(push) - (PTR_W + 1)'(read_issue);
      read_busy <= read_issue;
      if (read_busy) begin
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_busy) begin
      head <= read_data;
    end
  end

endmodule

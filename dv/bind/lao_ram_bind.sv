// Attaches the same-word checker to every one-read one-write RAM.
bind lao_ram_1r1w lao_ram_1r1w_chk #(
  .DEPTH(DEPTH)
) u_ram_chk (
  .clk  (clk),
  .re   (re),
  .raddr(raddr),
  .we   (we),
  .waddr(waddr)
);

// Exposes one word of a memory to a formal harness.
module lao_fv_peek #(
    parameter int unsigned WIDTH = 8
) (
    input logic [WIDTH-1:0] word
);
endmodule

// Pin list of the PDK's 32 x 46 single-port RAM macro, for elaboration only.
module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);
endmodule

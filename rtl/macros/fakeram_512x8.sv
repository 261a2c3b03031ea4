// Pin list of the PDK's 512 x 8 single-port RAM macro, for elaboration only.
module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);
endmodule

// Pin list of the PDK's 32 x 46 register file macro with one read and one write port, for
// elaboration only.
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);
endmodule

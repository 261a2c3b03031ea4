// Cover points of the front end, seen at its ports only.
module lao_ifm_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        in_strobe,
    input logic        out_valid,
    input logic [ 7:0] out_i,
    input logic [ 7:0] out_q,
    input logic        out_strobe,
    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic        rvalid,
    input logic        rready,
    input logic [ 1:0] rresp,
    input logic        irq
);

  // PORT HISTORY
  // The three-cycle rule and the strobe edges as the interface specification states them.
  logic [1:0]  taken_gap;  // samples taken one and two edges back
  logic        strobe_last;
  logic        edge_waiting;
  logic        aw_done;
  logic [11:0] last_awaddr;
  logic [5:0]  since_out;
  logic        taken;
  logic        dropped;
  logic        strobe_edge;

  assign dropped     = rst_n && in_valid && |taken_gap;
  assign taken       = rst_n && in_valid && !(|taken_gap);
  assign strobe_edge = in_strobe && !strobe_last;

  always_ff @(posedge clk) begin
    strobe_last <= in_strobe;
    if (!rst_n) begin
      taken_gap    <= '0;
      edge_waiting <= 1'b0;
      aw_done      <= 1'b0;
      since_out    <= '1;
    end else begin
      taken_gap <= {taken_gap[0], taken};
      if (taken) edge_waiting <= 1'b0;
      else if (strobe_edge) edge_waiting <= 1'b1;
      if (awvalid && awready) begin
        aw_done     <= 1'b1;
        last_awaddr <= awaddr;
      end
      if (out_valid) since_out <= '0;
      else if (since_out != '1) since_out <= since_out + 6'd1;
    end
  end

  // SAMPLES AND MARKS
  CP_IFM_DROP :
  cover property (@(posedge clk) dropped);
  CP_IFM_DROP_SECOND_CYCLE :
  cover property (@(posedge clk) dropped && taken_gap[1] && !taken_gap[0]);
  CP_IFM_STROBE_ON_DROP :
  cover property (@(posedge clk) dropped && strobe_edge);
  CP_IFM_STROBE_ON_SAMPLE :
  cover property (@(posedge clk) taken && strobe_edge);
  CP_IFM_STROBE_MERGED :
  cover property (@(posedge clk) rst_n && edge_waiting && strobe_edge && !taken);
  CP_IFM_MARK_OUT :
  cover property (@(posedge clk) out_valid && out_strobe);
  CP_IFM_OUT_FULL_SCALE :
  cover property (@(posedge clk) out_valid && (out_i == 8'h7F || out_i == 8'h80));
  CP_IFM_RESET_MID_STREAM :
  cover property (@(posedge clk) $fell(rst_n) && since_out < 6'd8);

  // REGISTER TRANSFERS
  CP_IFM_W_BEFORE_AW :
  cover property (@(posedge clk) rst_n && wvalid && wready && !awvalid);
  CP_IFM_READ_AND_WRITE :
  cover property (@(posedge clk) arvalid && arready && awvalid && awready);
  CP_IFM_B_STALL :
  cover property (@(posedge clk) bvalid && !bready);
  CP_IFM_R_STALL :
  cover property (@(posedge clk) rvalid && !rready);
  CP_IFM_SLVERR_READ :
  cover property (@(posedge clk) rvalid && rready && rresp == 2'b10);
  CP_IFM_APPLY_REFUSED :
  cover property (@(posedge clk) aw_done && bvalid && bready && bresp == 2'b10 && last_awaddr == 12'h008);
  CP_IFM_COMMAND_REFUSED :
  cover property (@(posedge clk) aw_done && bvalid && bready && bresp == 2'b10 && last_awaddr == 12'h054);
  CP_IFM_UNMAPPED_WRITE :
  cover property (@(posedge clk) aw_done && bvalid && bready && bresp == 2'b10 && last_awaddr == 12'h0FC);
  CP_IFM_IRQ :
  cover property (@(posedge clk) rst_n && $rose(irq));

endmodule

bind lao_ifm_top lao_ifm_cov u_ifm_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_strobe (in_strobe),
    .out_valid (out_valid),
    .out_i     (out_i),
    .out_q     (out_q),
    .out_strobe(out_strobe),
    .awvalid   (s_axil_awvalid),
    .awready   (s_axil_awready),
    .awaddr    (s_axil_awaddr),
    .wvalid    (s_axil_wvalid),
    .wready    (s_axil_wready),
    .bvalid    (s_axil_bvalid),
    .bready    (s_axil_bready),
    .bresp     (s_axil_bresp),
    .arvalid   (s_axil_arvalid),
    .arready   (s_axil_arready),
    .rvalid    (s_axil_rvalid),
    .rready    (s_axil_rready),
    .rresp     (s_axil_rresp),
    .irq       (irq)
);

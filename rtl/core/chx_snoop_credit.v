// Credit return for one inbound channel whose flits are consumed on arrival

module chx_snoop_credit #(
    parameter DEPTH = 8
) (
    input  wire clk,
    input  wire rst_n,
    input  wire sweep_done,
    input  wire flit_in,
    output wire crd
);

  localparam OWED_W = $clog2(DEPTH + 1);
  localparam [OWED_W-1:0] OWED_RESET = DEPTH;
  localparam [OWED_W-1:0] OWED_ONE = 1;

  // The whole buffer depth is owed from reset, but nothing is returned before the sweep ends.
  reg  [OWED_W-1:0] owed_reg;
  reg               crd_reg;
  wire              give = sweep_done & (flit_in | (owed_reg != {OWED_W{1'b0}}));

  assign crd = crd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= OWED_RESET;
      crd_reg  <= 1'b0;
    end else begin
      crd_reg <= give;
      if (flit_in & ~give) begin
        owed_reg <= owed_reg + OWED_ONE;
      end else if (~flit_in & give) begin
        owed_reg <= owed_reg - OWED_ONE;
      end
    end
  end

endmodule

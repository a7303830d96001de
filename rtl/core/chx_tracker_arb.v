// Round-robin arbiter over tracker entries

module chx_tracker_arb #(
    parameter N = 64,
    parameter W = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire         grant_valid,
    output wire [N-1:0] grant,
    output wire [W-1:0] grant_idx
);

  // entries above the last grant
  reg     [N-1:0] above_reg;
  reg     [N-1:0] above_next;

  wire            masked_any;
  wire    [N-1:0] masked_onehot;
  wire    [W-1:0] masked_idx;
  wire            plain_any;
  wire    [N-1:0] plain_onehot;
  wire    [W-1:0] plain_idx;

  integer         s;

  chx_tracker_first #(
      .N      (N),
      .W      (W),
      .HIGHEST(0)
  ) u_masked (
      .vec   (req & above_reg),
      .any   (masked_any),
      .onehot(masked_onehot),
      .idx   (masked_idx)
  );

  chx_tracker_first #(
      .N      (N),
      .W      (W),
      .HIGHEST(0)
  ) u_plain (
      .vec   (req),
      .any   (plain_any),
      .onehot(plain_onehot),
      .idx   (plain_idx)
  );

  assign grant_valid = plain_any;
  assign grant       = masked_any ? masked_onehot : plain_onehot;
  assign grant_idx   = masked_any ? masked_idx : plain_idx;

  // pointer update
  always @(*) begin
    above_next = grant;
    for (s = 1; s < N; s = s * 2) above_next = above_next | (above_next << s);
    above_next = ~above_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      above_reg <= above_next;
    end
  end

endmodule

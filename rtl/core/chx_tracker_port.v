// Action port of the tracker: arbiter and output register

module chx_tracker_port #(
    parameter N     = 64,
    parameter W     = 6,
    parameter PAY_W = 30
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] req,
    input  wire [N*PAY_W-1:0] payload,
    output wire [      N-1:0] load,
    output reg                out_valid,
    output reg  [  PAY_W-1:0] out_payload,
    output reg  [      W-1:0] out_idx,
    input  wire               out_ready
);

  wire                grant_valid;
  wire    [    N-1:0] grant;
  wire    [    W-1:0] grant_idx;
  wire                load_en;
  reg     [PAY_W-1:0] grant_payload;
  integer             i;

  assign load_en = grant_valid && (!out_valid || out_ready);
  assign load    = load_en ? grant : {N{1'b0}};

  chx_tracker_arb #(
      .N(N),
      .W(W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (load_en),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_idx  (grant_idx)
  );

  // one-hot payload mux
  always @(*) begin
    grant_payload = {PAY_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      grant_payload = grant_payload | (payload[i*PAY_W+:PAY_W] & {PAY_W{grant[i]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load_en) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_en) begin
      out_payload <= grant_payload;
      out_idx     <= grant_idx;
    end
  end

endmodule

// First set bit of a vector, as one-hot and as an index

module chx_tracker_first #(
    parameter N       = 64,
    parameter W       = 6,
    parameter HIGHEST = 0
) (
    input  wire [N-1:0] vec,
    output wire         any,
    output wire [N-1:0] onehot,
    output reg  [W-1:0] idx
);

  reg     [N-1:0] ordered;
  reg     [N-1:0] prefix;
  reg     [N-1:0] first;
  reg     [N-1:0] result;
  integer         i;
  integer         b;
  integer         s;

  assign any    = |vec;
  assign onehot = result;

  // The prefix OR is built in log2(N) levels so that the 64-entry case stays a shallow tree.
  always @(*) begin
    for (i = 0; i < N; i = i + 1) ordered[i] = HIGHEST ? vec[N-1-i] : vec[i];

    prefix = ordered;
    for (s = 1; s < N; s = s * 2) prefix = prefix | (prefix << s);
    first = ordered & ~(prefix << 1);

    for (i = 0; i < N; i = i + 1) result[i] = HIGHEST ? first[N-1-i] : first[i];
  end

  // one-hot to index
  always @(*) begin
    idx = {W{1'b0}};
    for (b = 0; b < W; b = b + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (((i >> b) & 1) != 0) idx[b] = idx[b] | result[i];
      end
    end
  end

endmodule

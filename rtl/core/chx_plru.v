// Tree pseudo-LRU for one 16-way set.
//
// Node n has children 2n+1 and 2n+2, and ways sit below the eight nodes of the last level. A node
// bit of one sends the victim walk to its right child. The walk skips any subtree without an
// eligible way, so a busy way is never chosen while another way is free. Touching a way points
// every node on its path away from it.

`include "chx_defines.vh"

module chx_plru (
    input  wire [`CHX_PLRU_W-1:0] plru,
    input  wire [           15:0] eligible,
    input  wire                   touch_valid,
    input  wire [            3:0] touch_way,
    output reg  [            3:0] victim,
    output wire                   victim_valid,
    output reg  [`CHX_PLRU_W-1:0] plru_next
);

  // eligible ways below each node, leaves at 15 to 30
  wire [30:0] below;

  assign below[30:15] = eligible;

  genvar node;
  generate
    for (node = 0; node < 15; node = node + 1) begin : g_below
      assign below[node] = below[2*node+1] | below[2*node+2];
    end
  endgenerate

  assign victim_valid = below[0];

  // victim walk, one way bit per level
  reg [3:0] node1;
  reg [3:0] node2;
  reg [3:0] node3;

  always @* begin
    victim[3] = (plru[0] & below[2]) | ~below[1];
    node1     = 4'd1 + {3'd0, victim[3]};
    victim[2] = (plru[node1] & below[2*node1+2]) | ~below[2*node1+1];
    node2     = 4'd3 + {2'd0, victim[3:2]};
    victim[1] = (plru[node2] & below[2*node2+2]) | ~below[2*node2+1];
    node3     = 4'd7 + {1'd0, victim[3:1]};
    victim[0] = (plru[node3] & below[2*node3+2]) | ~below[2*node3+1];
  end

  // touch
  wire [3:0] touch1 = 4'd1 + {3'd0, touch_way[3]};
  wire [3:0] touch2 = 4'd3 + {2'd0, touch_way[3:2]};
  wire [3:0] touch3 = 4'd7 + {1'd0, touch_way[3:1]};

  always @* begin
    plru_next = plru;
    if (touch_valid) begin
      plru_next[0]      = ~touch_way[3];
      plru_next[touch1] = ~touch_way[2];
      plru_next[touch2] = ~touch_way[1];
      plru_next[touch3] = ~touch_way[0];
    end
  end

endmodule

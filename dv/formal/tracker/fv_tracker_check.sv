// Tracker pool and hazard properties, as immediate assertions for the proof and as concurrent
// assertions for simulation

`include "chx_defines.vh"

module fv_tracker_check #(
    parameter NUM_TRK = 8,
    parameter TRK_W   = 3
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          iss_valid,
    input wire [       `CHX_PASS_W-1:0] iss_kind,
    input wire [             TRK_W-1:0] iss_trk,
    input wire                          d_ev_valid,
    input wire [             TRK_W-1:0] d_ev_trk,
    input wire [           NUM_TRK-1:0] free_reg,
    input wire [           NUM_TRK-1:0] cam_reg,
    input wire [           NUM_TRK-1:0] chain_wait_reg,
    input wire [           NUM_TRK-1:0] read_wait_reg,
    input wire [           NUM_TRK-1:0] run_reg,
    input wire [           NUM_TRK-1:0] replay_reg,
    input wire [           NUM_TRK-1:0] write_wait_reg,
    input wire [NUM_TRK*`CHX_REQ_W-1:0] req_reg
);

  localparam LINE_W = `CHX_LINE_W;
  localparam REQ_W = `CHX_REQ_W;

  // line of each entry
  wire [NUM_TRK*LINE_W-1:0] entry_line;

  genvar g;
  generate
    for (g = 0; g < NUM_TRK; g = g + 1) begin : gen_line
      wire [REQ_W-1:0] req = req_reg[g*REQ_W+:REQ_W];
      assign entry_line[g*LINE_W+:LINE_W] = req[`CHX_REQ_ADDR];
    end
  endgenerate

  // two live entries of one line outside a chain
  reg                   unchained_pair;
  integer               first;
  integer               second;

  // an entry behind a queued read of its line waits in that line's chain
  wire    [NUM_TRK-1:0] waiting = chain_wait_reg | read_wait_reg;

  always @* begin
    unchained_pair = 1'b0;
    for (first = 0; first < NUM_TRK; first = first + 1) begin
      for (second = first + 1; second < NUM_TRK; second = second + 1) begin
        if (cam_reg[first] && cam_reg[second] && !waiting[first] && !waiting[second]
            && entry_line[first*LINE_W+:LINE_W] == entry_line[second*LINE_W+:LINE_W]) begin
          unchained_pair = 1'b1;
        end
      end
    end
  end

  // allocations take free entries only, and never one entry twice in a cycle
  wire new_alloc = iss_valid && iss_kind == `CHX_PASS_NEW;
  wire [NUM_TRK-1:0] live = run_reg | cam_reg | replay_reg | chain_wait_reg | write_wait_reg;
  wire alloc_ok = !new_alloc || free_reg[iss_trk];
  wire evict_ok = !d_ev_valid || (free_reg[d_ev_trk] && !(new_alloc && iss_trk == d_ev_trk));
  wire idle_ok = (live & free_reg) == {NUM_TRK{1'b0}};

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      a_hazard : assert (!unchained_pair);
      a_alloc_free : assert (alloc_ok);
      a_evict_free : assert (evict_ok);
      a_free_idle : assert (idle_ok);
    end
  end
`else
  a_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) !unchained_pair);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ok);

  a_evict_free :
  assert property (@(posedge clk) disable iff (!rst_n) evict_ok);

  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_ok);
`endif

endmodule

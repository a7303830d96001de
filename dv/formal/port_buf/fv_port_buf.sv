// Port-buffer proof harness: a credit sender in the shape of the core's AXI manager, the delay
// from the core output to the push (two compare cycles, plus the line-data buffer read for W), and
// a credit return after any delay

module fv_port_buf #(
    parameter WIDTH = 4,
    parameter DEPTH = 4,
    parameter PTR_W = 2,
    parameter PUSH_DELAY = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             send_want,
    input wire [WIDTH-1:0] send_data,
    input wire             return_now,
    input wire             fenced,
    input wire             allow,
    input wire             out_ready
);

  localparam [PTR_W:0] DEPTH_COUNT = DEPTH;
  localparam [PTR_W:0] ONE = 1;

  // sender credits, as ar_crd_reg of the AXI manager
  reg  [PTR_W:0] credit_reg;
  wire           send = send_want && (credit_reg != {(PTR_W + 1) {1'b0}});
  wire           credit_back;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= DEPTH_COUNT;
    end else if (credit_back && !send) begin
      credit_reg <= credit_reg + ONE;
    end else if (!credit_back && send) begin
      credit_reg <= credit_reg - ONE;
    end
  end

  // delay to the push
  reg [PUSH_DELAY-1:0] send_stage_reg;
  reg [PUSH_DELAY*WIDTH-1:0] data_stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_stage_reg <= {PUSH_DELAY{1'b0}};
    end else begin
      send_stage_reg <= {send_stage_reg[PUSH_DELAY-2:0], send};
    end
    data_stage_reg <= {data_stage_reg[(PUSH_DELAY-1)*WIDTH-1:0], send_data};
  end

  wire send_delayed = send_stage_reg[PUSH_DELAY-1];
  wire [WIDTH-1:0] data_delayed = data_stage_reg[(PUSH_DELAY-1)*WIDTH+:WIDTH];

  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire             error;

  chx_port_buf #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send_delayed),
      .push_data (data_delayed),
      .push_code (1'b0),
      .fenced    (fenced),
      .allow     (allow),
      .out_valid (out_valid),
      .out_data  (out_data),
      .out_bad   (),
      .out_ready (out_ready),
      .out_code  (),
      .error     (error)
  );

  // Handshakes owe the sender a credit, returned after any delay
  reg  [PTR_W:0] owed_reg;
  wire           handshake = out_valid && out_ready;
  assign credit_back = return_now && (owed_reg != {(PTR_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      owed_reg <= owed_reg + {{PTR_W{1'b0}}, handshake} - {{PTR_W{1'b0}}, credit_back};
    end
  end

  // every credit is with the sender, in the delay, in the buffer or owed back
  reg [PTR_W+2:0] in_delay;

  always @(*) begin
    in_delay = {(PTR_W + 3) {1'b0}};
    for (int i = 0; i < PUSH_DELAY; i++) begin
      in_delay = in_delay + {{(PTR_W + 2) {1'b0}}, send_stage_reg[i]};
    end
  end

  wire [PTR_W+2:0] credits_total = {2'b00, credit_reg} + in_delay + {2'b00, u_buf.count} +
      {2'b00, owed_reg};

`ifdef FORMAL
  reg started_reg = 1'b0;
  reg fenced_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    fenced_reg  <= fenced;
  end

  // reset first, and the fence holds until reset
  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  always @(posedge clk) begin
    if (started_reg && $past(rst_n) && rst_n && $past(fenced)) assume (fenced);
  end

  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      a_count : assert (u_buf.count <= DEPTH_COUNT);
      a_credits : assert (credit_reg <= DEPTH_COUNT);
      a_conserved : assert (credits_total == DEPTH);
      a_no_error : assert (!error);
      a_ready_held : assert (!u_buf.ready_reg || (u_buf.count != 0 && u_buf.hold_reg == u_buf.store_reg[u_buf.head*WIDTH+:WIDTH] && u_buf.hold_parity_reg == u_buf.parity_reg[u_buf.head]));
      a_keep_ready : assert (!u_buf.keep_reg || u_buf.ready_reg);
      if ($past(rst_n) && $past(out_valid) && !$past(out_ready)) begin
        a_hold : assert (out_valid && out_data == $past(out_data));
      end
    end
  end
`endif

endmodule

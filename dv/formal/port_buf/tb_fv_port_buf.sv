// Random sender, fence, allow and port ready for the port-buffer harness

module tb_fv_port_buf;

  localparam CYCLES = 200000;
  localparam WIDTH = 4;
  localparam DEPTH = 4;
  localparam PTR_W = 2;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             send_want;
  logic [WIDTH-1:0] send_data;
  logic             return_now;
  logic             fenced;
  logic             allow;
  logic             out_ready;

  fv_port_buf #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_fv_port_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .send_want (send_want),
      .send_data (send_data),
      .return_now(return_now),
      .fenced    (fenced),
      .allow     (allow),
      .out_ready (out_ready)
  );

  // the W buffer's shape: eight entries, pushed two cycles after the compare
  fv_port_buf #(
      .WIDTH     (WIDTH),
      .DEPTH     (8),
      .PTR_W     (3),
      .PUSH_DELAY(4)
  ) u_fv_port_buf_w (
      .clk       (clk),
      .rst_n     (rst_n),
      .send_want (send_want),
      .send_data (send_data),
      .return_now(return_now),
      .fenced    (fenced),
      .allow     (allow),
      .out_ready (out_ready)
  );

  always #5 clk = ~clk;

  // Resets come every few thousand cycles, and a fence that stays until the next reset in some
  // of the stretches between them.
  initial begin
    rst_n  = 1'b0;
    fenced = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 4000 < 4) begin
        rst_n  = 1'b0;
        fenced = 1'b0;
      end else begin
        rst_n = 1'b1;
        if ($urandom_range(999) == 0) fenced = 1'b1;
      end
      send_want  = $urandom_range(3) != 0;
      send_data  = WIDTH'($urandom);
      return_now = $urandom_range(1) != 0;
      allow      = $urandom_range(3) != 0;
      out_ready  = $urandom_range(2) == 0;
    end
    @(negedge clk);
    $display("fv_port_buf: %0d cycles", CYCLES);
    $finish;
  end

endmodule

// Random inputs for the alignment harness, with stretches where the shadow repeats the main side

module tb_fv_align;

  localparam CYCLES = 200000;
  localparam TAP_W = 3;
  localparam CTRL_W = 2;
  localparam DATA_W = 3;

  logic              clk = 1'b0;
  logic              fv_rst;
  logic              rst_n;
  logic [ TAP_W-1:0] main_in;
  logic [CTRL_W-1:0] main_ctrl;
  logic [DATA_W-1:0] main_data;
  logic [CTRL_W-1:0] shadow_ctrl;
  logic [DATA_W-1:0] shadow_data;
  logic              invert;
  logic [CTRL_W-1:0] ctrl_history[2];
  logic [DATA_W-1:0] data_history[2];
  logic              follow;

  fv_align #(
      .TAP_W (TAP_W),
      .CTRL_W(CTRL_W),
      .DATA_W(DATA_W)
  ) u_fv_align (
      .clk        (clk),
      .fv_rst     (fv_rst),
      .rst_n      (rst_n),
      .main_in    (main_in),
      .main_ctrl  (main_ctrl),
      .main_data  (main_data),
      .shadow_ctrl(shadow_ctrl),
      .shadow_data(shadow_data),
      .invert     (invert)
  );

  always #5 clk = ~clk;

  initial begin
    fv_rst = 1'b1;
    follow = 1'b1;
    ctrl_history = '{default: '0};
    data_history = '{default: '0};
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      fv_rst = cycle == 0;
      if ($urandom_range(63) == 0) follow = !follow;
      rst_n = $urandom_range(15) != 0;
      main_in = TAP_W'($urandom);
      main_ctrl = $urandom_range(3) == 0 ? CTRL_W'($urandom) : '0;
      main_data = DATA_W'($urandom);
      invert = $urandom_range(31) == 0;

      // a following shadow is the main side two cycles late, otherwise mostly so
      shadow_ctrl = ctrl_history[1];
      shadow_data = data_history[1];
      if (!follow && $urandom_range(3) == 0) begin
        shadow_ctrl = CTRL_W'($urandom);
        shadow_data = DATA_W'($urandom);
      end
      ctrl_history[1] = ctrl_history[0];
      data_history[1] = data_history[0];
      ctrl_history[0] = main_ctrl;
      data_history[0] = main_data;
    end
    @(negedge clk);
    $display("fv_align: %0d cycles", CYCLES);
    $finish;
  end

endmodule

// APB4 register block of one slice. Configuration registers are stored with a parity bit that
// is checked in every cycle, and a parity error is reported to the shell as a fatal fault. The
// block holds PREADY low until the slice has finished its reset sweep, or has been fenced.

`include "chx_defines.vh"

module chx_regs (
    input wire clk,
    input wire rst_n,

    // APB4 subordinate, one 4 KiB window
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               11:0] s_apb_paddr,
    input  wire [`CHX_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    output wire [`CHX_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // slice status
    input wire       status_ready,
    input wire       status_fence,
    input wire       status_fault,
    input wire [2:0] fault_cause,

    // configuration
    output wire        cfg_scrub_en,
    output wire [15:0] cfg_scrub_interval,
    output wire        cfg_parity_err
);

  // Register map
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_CTRL = 12'h004;
  localparam [11:0] ADDR_SCRUB_INTERVAL = 12'h008;
  localparam [11:0] ADDR_STATUS = 12'h00C;
  localparam [11:0] ADDR_FAULT_CAUSE = 12'h010;

  localparam [31:0] ID_VALUE = 32'h4348_0100;
  localparam [15:0] SCRUB_INTERVAL_RESET = 16'h0100;

  reg         scrub_en_reg;
  reg  [15:0] scrub_interval_reg;
  reg         cfg_parity_reg;

  wire        unused_apb = ^{s_apb_paddr[1:0], s_apb_pwdata[31:16], s_apb_pstrb[3:2]};

  // Access decode
  wire [11:0] word_addr = {s_apb_paddr[11:2], 2'b00};
  wire        access = s_apb_psel && s_apb_penable && s_apb_pready;
  wire        write = access && s_apb_pwrite;
  wire        write_ctrl = write && (word_addr == ADDR_CTRL);
  wire        write_interval = write && (word_addr == ADDR_SCRUB_INTERVAL);

  // Configuration with parity
  wire        scrub_en_next = (write_ctrl && s_apb_pstrb[0]) ? s_apb_pwdata[0] : scrub_en_reg;
  wire [15:0] scrub_interval_next;

  assign scrub_interval_next[7:0] = (write_interval && s_apb_pstrb[0]) ?
      s_apb_pwdata[7:0] : scrub_interval_reg[7:0];
  assign scrub_interval_next[15:8] = (write_interval && s_apb_pstrb[1]) ?
      s_apb_pwdata[15:8] : scrub_interval_reg[15:8];

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_en_reg       <= 1'b0;
      scrub_interval_reg <= SCRUB_INTERVAL_RESET;
      cfg_parity_reg     <= ^SCRUB_INTERVAL_RESET;
    end else if (write_ctrl || write_interval) begin
      scrub_en_reg       <= scrub_en_next;
      scrub_interval_reg <= scrub_interval_next;
      cfg_parity_reg     <= ^{scrub_en_next, scrub_interval_next};
    end
  end

  assign cfg_scrub_en       = scrub_en_reg;
  assign cfg_scrub_interval = scrub_interval_reg;
  assign cfg_parity_err     = ^{scrub_en_reg, scrub_interval_reg, cfg_parity_reg};

  // Read data
  reg [31:0] read_data;

  always @(*) begin
    case (word_addr)
      ADDR_ID:             read_data = ID_VALUE;
      ADDR_CTRL:           read_data = {31'd0, scrub_en_reg};
      ADDR_SCRUB_INTERVAL: read_data = {16'd0, scrub_interval_reg};
      ADDR_STATUS:         read_data = {29'd0, status_fault, status_fence, status_ready};
      ADDR_FAULT_CAUSE:    read_data = {29'd0, fault_cause};
      default:             read_data = 32'd0;
    endcase
  end

  assign s_apb_prdata  = (s_apb_psel && !s_apb_pwrite) ? read_data : 32'd0;
  assign s_apb_pready  = status_ready || status_fence;
  assign s_apb_pslverr = 1'b0;

endmodule

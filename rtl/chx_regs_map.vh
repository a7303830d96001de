// Register map of the slice APB window and the fields shared by its writers and readers

localparam [11:0] ADDR_ID = 12'h000;
localparam [11:0] ADDR_CTRL = 12'h004;
localparam [11:0] ADDR_SCRUB_INTERVAL = 12'h008;
localparam [11:0] ADDR_STATUS = 12'h00C;
localparam [11:0] ADDR_FAULT_CAUSE = 12'h010;
localparam [11:0] ADDR_IRQ_ENABLE = 12'h014;
localparam [11:0] ADDR_IRQ_STATUS = 12'h018;
localparam [11:0] ADDR_INJ_ARRAY_SET = 12'h040;
localparam [11:0] ADDR_INJ_ARRAY = 12'h044;
localparam [11:0] ADDR_INJ_CMP = 12'h048;
localparam [11:0] ADDR_INJ_PIPE = 12'h04C;
localparam [11:0] ADDR_INJ_ARM = 12'h050;
localparam [11:0] ADDR_INJ_DATA = 12'h054;
localparam [11:0] ADDR_CE_LOG = 12'h080;
localparam [11:0] ADDR_UE_LOG = 12'h084;
localparam [11:0] ADDR_AXI_LOG = 12'h088;
localparam [11:0] ADDR_PROTO_LOG = 12'h08C;
localparam [11:0] ADDR_DCE_LOG = 12'h090;
localparam [11:0] ADDR_DCE_ADDR = 12'h094;
localparam [11:0] ADDR_DUE_LOG = 12'h098;
localparam [11:0] ADDR_DUE_ADDR = 12'h09C;
localparam [11:0] ADDR_CE_COUNT = 12'h0C0;
localparam [11:0] ADDR_UE_COUNT = 12'h0C4;
localparam [11:0] ADDR_AXI_COUNT = 12'h0C8;
localparam [11:0] ADDR_PROTO_COUNT = 12'h0CC;
localparam [11:0] ADDR_RETRY_COUNT = 12'h0D0;
localparam [11:0] ADDR_DCE_COUNT = 12'h0D4;
localparam [11:0] ADDR_DUE_COUNT = 12'h0D8;
localparam [11:0] ADDR_QUAR_BASE = 12'h100;

// interrupt sources, the bit order of IRQ_ENABLE and IRQ_STATUS
localparam IRQ_CE = 0;
localparam IRQ_UE = 1;
localparam IRQ_AXI = 2;
localparam IRQ_PROTO = 3;
localparam IRQ_INJ = 4;
localparam IRQ_DCE = 5;
localparam IRQ_DUE = 6;

// injection kinds, the bit order of INJ_ARM and of the fired flags
localparam INJ_ARRAY = 0;
localparam INJ_CMP = 1;
localparam INJ_PIPE = 2;
localparam INJ_DATA = 3;

// log fields
localparam LOG_VALID = 0;
localparam LOG_OVERFLOW = 1;

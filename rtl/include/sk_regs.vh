// Skive-IPsec register map

// Register addresses
localparam [15:0] SK_REG_ID = 16'h0000;
localparam [15:0] SK_REG_CTRL = 16'h0004;
localparam [15:0] SK_REG_STATUS = 16'h0008;
localparam [15:0] SK_REG_CTX_BASE_LO = 16'h0010;
localparam [15:0] SK_REG_CTX_BASE_HI = 16'h0014;
localparam [15:0] SK_REG_UDP_PORT = 16'h0018;
localparam [15:0] SK_REG_IRQ_STATUS = 16'h0020;
localparam [15:0] SK_REG_IRQ_MASK = 16'h0024;
localparam [15:0] SK_REG_CMD_WORD = 16'h0030;
localparam [15:0] SK_REG_CMD_ARG = 16'h0034;
localparam [15:0] SK_REG_CMD_SPACE = 16'h0038;
localparam [15:0] SK_REG_EVT_LO = 16'h0040;
localparam [15:0] SK_REG_EVT_HI = 16'h0044;
localparam [15:0] SK_REG_EVT_POP = 16'h0048;
localparam [15:0] SK_REG_EVT_COUNT = 16'h004C;
localparam [15:0] SK_REG_EVT_LOST = 16'h0050;
localparam [15:0] SK_REG_ECC_CORRECTED = 16'h0060;

// ID values
localparam [31:0] SK_ID_EGRESS = 32'h534B_0100;
localparam [31:0] SK_ID_INGRESS = 32'h534B_0101;

// Reset values
localparam [15:0] SK_UDP_PORT_RESET = 16'd4500;

// CTRL fields
localparam SK_CTRL_ENABLE = 0;

// STATUS fields
localparam SK_STATUS_READY = 0;
localparam SK_STATUS_CMD_FULL = 1;
localparam SK_STATUS_EVT_EMPTY = 2;

// IRQ_STATUS and IRQ_MASK fields
localparam SK_IRQ_EVENT = 0;
localparam SK_IRQ_OVERFLOW = 1;
localparam SK_IRQ_W = 2;

// CMD_WORD fields
localparam SK_CMDW_OP_LSB = 28;
localparam SK_CMDW_TAG_LSB = 20;
localparam SK_CMDW_LAI_LSB = 12;
localparam SK_CMDW_SA_LSB = 0;

// CTX_BASE alignment
localparam SK_CTX_BASE_ALIGN_W = 9;

// Queue depths
localparam SK_CMD_DEPTH = 8;
localparam SK_EVT_DEPTH = 64;
localparam SK_REC_DEPTH = 16;

// AXI4-Lite responses
localparam [1:0] SK_AXIL_OKAY = 2'b00;
localparam [1:0] SK_AXIL_SLVERR = 2'b10;

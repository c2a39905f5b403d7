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
localparam [15:0] SK_REG_ECC_UNCORRECTABLE = 16'h0064;
localparam [15:0] SK_REG_SA_DROP_INDEX = 16'h0070;
localparam [15:0] SK_REG_SA_DROP_COUNT = 16'h0074;

// Traffic counters, 64 bits each, low word at the lower address
localparam [15:0] SK_REG_CNT_BASE = 16'h0200;
localparam [15:0] SK_REG_IN_PKTS_LO = 16'h0200;
localparam [15:0] SK_REG_IN_PKTS_HI = 16'h0204;
localparam [15:0] SK_REG_IN_BYTES_LO = 16'h0208;
localparam [15:0] SK_REG_IN_BYTES_HI = 16'h020C;
localparam [15:0] SK_REG_PROCESSED_PKTS_LO = 16'h0210;
localparam [15:0] SK_REG_PROCESSED_PKTS_HI = 16'h0214;
localparam [15:0] SK_REG_PROCESSED_BYTES_LO = 16'h0218;
localparam [15:0] SK_REG_PROCESSED_BYTES_HI = 16'h021C;
localparam [15:0] SK_REG_BYPASS_PKTS_LO = 16'h0220;
localparam [15:0] SK_REG_BYPASS_PKTS_HI = 16'h0224;
localparam [15:0] SK_REG_BYPASS_BYTES_LO = 16'h0228;
localparam [15:0] SK_REG_BYPASS_BYTES_HI = 16'h022C;
localparam [15:0] SK_REG_EXCEPTION_PKTS_LO = 16'h0230;
localparam [15:0] SK_REG_EXCEPTION_PKTS_HI = 16'h0234;
localparam [15:0] SK_REG_EXCEPTION_BYTES_LO = 16'h0238;
localparam [15:0] SK_REG_EXCEPTION_BYTES_HI = 16'h023C;
localparam [15:0] SK_REG_RECORDS_LO = 16'h0240;
localparam [15:0] SK_REG_RECORDS_HI = 16'h0244;

// Traffic counter numbers, the counter at SK_REG_CNT_BASE + 8 * number
localparam SK_CNT_IN_PKTS = 0;
localparam SK_CNT_IN_BYTES = 1;
localparam SK_CNT_PROCESSED_PKTS = 2;
localparam SK_CNT_PROCESSED_BYTES = 3;
localparam SK_CNT_BYPASS_PKTS = 4;
localparam SK_CNT_BYPASS_BYTES = 5;
localparam SK_CNT_EXCEPTION_PKTS = 6;
localparam SK_CNT_EXCEPTION_BYTES = 7;
localparam SK_CNT_RECORDS = 8;
localparam SK_CNT_NUM = 9;

// Reason counters, the counter of reason r at SK_REG_RSN_BASE + 4 * r
localparam [15:0] SK_REG_RSN_BASE = 16'h0300;
localparam SK_RSN_CNT_FIRST = 1;
localparam SK_RSN_CNT_LAST = 20;

// Per-SA drop counters take drop records from this reason up
localparam [7:0] SK_SA_DROP_RSN_MIN = 8'h07;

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

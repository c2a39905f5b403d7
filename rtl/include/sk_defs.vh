// Skive-IPsec shared definitions

// Stream widths
localparam SK_DATA_W = 256;
localparam SK_KEEP_W = 32;
localparam SK_BEAT_BYTES = 32;

// Packet limits
localparam SK_LEN_W = 14;
localparam SK_MAX_PKT = 9216;
localparam SK_ORD_W = 16;

// SA indices and cache geometry
localparam SK_SA_W = 12;
localparam SK_SA_NUM = 4096;
localparam SK_LINE_W = 8;
localparam SK_LINES = 256;
localparam SK_SET_W = 6;
localparam SK_WAYS = 4;
localparam SK_FILL_SLOTS = 8;
localparam SK_WB_SLOTS = 4;

// Packet buffer pages
localparam SK_HANDLE_W = 8;
localparam SK_PAGES = 256;
localparam SK_PAGE_BEATS = 8;

// Ingress local-address index
localparam SK_LAI_W = 8;

// Ingress SA table
localparam SK_LKP_SETS = 1024;
localparam SK_LKP_SET_W = 10;
localparam SK_LKP_WAYS = 4;
localparam SK_LKP_KEY_W = 40;

// Ingress anti-replay window
localparam SK_WIN_SIZE = 1024;

// ESP framing
localparam [7:0] SK_PROTO_ESP = 8'd50;
localparam [7:0] SK_PROTO_UDP = 8'd17;
localparam [7:0] SK_PROTO_TCP = 8'd6;
localparam [7:0] SK_NH_IPV4 = 8'd4;
localparam [7:0] SK_NH_IPV6 = 8'd41;
localparam [7:0] SK_NH_DUMMY = 8'd59;
localparam SK_ESP_HDR_BYTES = 8;
localparam SK_IV_BYTES = 8;
localparam SK_ICV_BYTES = 16;
localparam SK_UDP_HDR_BYTES = 8;

// ECN codepoints
localparam [1:0] SK_ECN_NOT_ECT = 2'b00;
localparam [1:0] SK_ECN_ECT1 = 2'b01;
localparam [1:0] SK_ECN_ECT0 = 2'b10;
localparam [1:0] SK_ECN_CE = 2'b11;

// Sequence lease
localparam [63:0] SK_LEASE_STEP = 64'd65536;
localparam [63:0] SK_LEASE_LOW = 64'd32768;

// Output status in m_axis_pkt tuser
localparam [1:0] SK_ST_PROCESSED = 2'd1;
localparam [1:0] SK_ST_BYPASS = 2'd2;
localparam [1:0] SK_ST_EXCEPTION = 2'd3;

// m_axis_pkt tuser fields
localparam SK_OUSER_W = 32;
localparam SK_OUSER_ORD_LSB = 0;
localparam SK_OUSER_SA_LSB = 16;
localparam SK_OUSER_ST_LSB = 28;

// Packet kinds after dispatch
localparam [1:0] SK_KIND_PROCESS = 2'd0;
localparam [1:0] SK_KIND_EXCEPTION = 2'd1;
localparam [1:0] SK_KIND_DROP = 2'd2;
localparam [1:0] SK_KIND_BYPASS = 2'd3;

// Drop and exception reasons
localparam SK_RSN_W = 8;
localparam [7:0] SK_RSN_NONE = 8'h00;
localparam [7:0] SK_RSN_MALFORMED = 8'h01;
localparam [7:0] SK_RSN_OVERSIZE = 8'h02;
localparam [7:0] SK_RSN_FRAGMENT = 8'h03;
localparam [7:0] SK_RSN_IPV4_OPTIONS = 8'h04;
localparam [7:0] SK_RSN_IPV6_EXT = 8'h05;
localparam [7:0] SK_RSN_NO_SA = 8'h06;
localparam [7:0] SK_RSN_CTX_INVALID = 8'h07;
localparam [7:0] SK_RSN_NOT_INSTALLED = 8'h08;
localparam [7:0] SK_RSN_SA_FAULTED = 8'h09;
localparam [7:0] SK_RSN_SEQ_OVERFLOW = 8'h0A;
localparam [7:0] SK_RSN_HARD_LIFETIME = 8'h0B;
localparam [7:0] SK_RSN_REPLAY = 8'h0C;
localparam [7:0] SK_RSN_BELOW_WINDOW = 8'h0D;
localparam [7:0] SK_RSN_ICV = 8'h0E;
localparam [7:0] SK_RSN_PAD = 8'h0F;
localparam [7:0] SK_RSN_NEXT_HDR = 8'h10;
localparam [7:0] SK_RSN_INNER_LEN = 8'h11;
localparam [7:0] SK_RSN_DUMMY = 8'h12;
localparam [7:0] SK_RSN_CIPHER = 8'h13;
localparam [7:0] SK_RSN_ECN = 8'h14;

// Record word (m_axis_rec)
localparam [3:0] SK_REC_DROP = 4'h1;
localparam [3:0] SK_REC_EXCEPTION = 4'h2;
localparam SK_REC_TYPE_LSB = 60;
localparam SK_REC_RSN_LSB = 52;
localparam SK_REC_SA_LSB = 40;
localparam SK_REC_ORD_LSB = 24;
localparam SK_REC_LEN_LSB = 10;

// Event word
localparam [7:0] SK_EVT_SOFT_EXPIRY = 8'h01;
localparam [7:0] SK_EVT_HARD_EXPIRY = 8'h02;
localparam [7:0] SK_EVT_SA_FAULT = 8'h03;
localparam [7:0] SK_EVT_CMD_DONE = 8'h04;
localparam SK_EVT_TYPE_LSB = 56;
localparam SK_EVT_SA_LSB = 40;
localparam SK_EVT_TAG_LSB = 32;
localparam SK_EVT_STATUS_LSB = 24;
localparam SK_EVT_INFO_LSB = 0;

// Commands
localparam SK_CMD_OP_W = 4;
localparam [3:0] SK_CMD_INSTALL = 4'h1;
localparam [3:0] SK_CMD_UNINSTALL = 4'h2;
localparam [3:0] SK_CMD_INVALIDATE = 4'h3;
localparam [3:0] SK_CMD_FLUSH = 4'h4;
localparam [3:0] SK_CMD_LKP_INSERT = 4'h5;
localparam [3:0] SK_CMD_LKP_DELETE = 4'h6;

// Command completion status
localparam [7:0] SK_CST_OK = 8'h00;
localparam [7:0] SK_CST_BAD_OP = 8'h01;
localparam [7:0] SK_CST_SET_FULL = 8'h02;
localparam [7:0] SK_CST_NOT_FOUND = 8'h03;
localparam [7:0] SK_CST_AXI_ERROR = 8'h04;
localparam [7:0] SK_CST_EXISTS = 8'h05;

// SA context in host memory, byte offsets within the 512-byte stride
localparam SK_CTX_STRIDE_LOG2 = 9;
localparam SK_CTX_FLAGS = 9'h000;
localparam SK_CTX_SPI = 9'h004;
localparam SK_CTX_SALT = 9'h008;
localparam SK_CTX_NAT_ADJ = 9'h00C;
localparam SK_CTX_SOFT_BYTES = 9'h010;
localparam SK_CTX_HARD_BYTES = 9'h018;
localparam SK_CTX_SOFT_PKTS = 9'h020;
localparam SK_CTX_HARD_PKTS = 9'h028;
localparam SK_CTX_CIPHER_KEY = 9'h040;
localparam SK_CTX_HMAC_KEY = 9'h060;
localparam SK_CTX_TEMPLATE = 9'h080;
localparam SK_CTX_SEQ = 9'h0C0;
localparam SK_CTX_LEASE = 9'h0C8;
localparam SK_CTX_BYTES = 9'h0D0;
localparam SK_CTX_PKTS = 9'h0D8;
localparam SK_CTX_STATE = 9'h0E0;
localparam SK_CTX_WINDOW = 9'h100;

// Context beats (32 bytes each)
localparam SK_CTX_MUT_BEAT = 6;
localparam SK_CTX_EG_FILL_BEATS = 8;
localparam SK_CTX_IG_FILL_BEATS = 12;

// Context flag bits (word at SK_CTX_FLAGS)
localparam SK_FLG_VALID = 0;
localparam SK_FLG_INGRESS = 1;
localparam SK_FLG_CBC = 2;
localparam SK_FLG_KEY256 = 3;
localparam SK_FLG_TUNNEL = 4;
localparam SK_FLG_OUTER_V6 = 5;
localparam SK_FLG_UDP = 6;
localparam SK_FLG_ESN = 7;
localparam SK_FLG_DSCP_SET = 8;

// Context state bits (word at SK_CTX_STATE)
localparam SK_STB_CHECKED_OUT = 0;
localparam SK_STB_SOFT_EXPIRED = 1;
localparam SK_STB_HARD_EXPIRED = 2;

// Template byte offsets
localparam SK_TPL_UDP_SPORT = 40;
localparam SK_TPL_UDP_DPORT = 42;

// AXI4 master
localparam SK_AXI_ID_W = 4;
localparam SK_AXI_ADDR_W = 64;
localparam [3:0] SK_AXI_WR_ID = 4'd0;
localparam [1:0] SK_AXI_RESP_OKAY = 2'b00;
localparam [1:0] SK_AXI_RESP_SLVERR = 2'b10;
localparam [1:0] SK_AXI_RESP_DECERR = 2'b11;

// AXI4-Lite
localparam SK_AXIL_ADDR_W = 16;

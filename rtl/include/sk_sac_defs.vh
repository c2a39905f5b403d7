// SA cache local definitions

// Line states
localparam [1:0] SAC_LN_IDLE = 2'd0;
localparam [1:0] SAC_LN_FILLING = 2'd1;
localparam [1:0] SAC_LN_LEASING = 2'd2;
localparam [1:0] SAC_LN_REPLAYING = 2'd3;

// Per-line packet counts, up to one per packet handle
localparam SAC_CNT_W = 9;

// Write request kinds
localparam [1:0] SAC_WR_LEASE = 2'd0;
localparam [1:0] SAC_WR_EVICT = 2'd1;
localparam [1:0] SAC_WR_FLUSH = 2'd2;

// Fault sources, one entry each on the fault bus
localparam SAC_FLT_SRC = 5;
localparam SAC_FLT_DSP = 0;
localparam SAC_FLT_WD = 1;
localparam SAC_FLT_FD = 2;
localparam SAC_FLT_SNAP = 3;
localparam SAC_FLT_CM = 4;

// Lease block queries of the dispatch candidates, one line each
localparam SAC_QL_FR = 0;
localparam SAC_QL_RP = 1;
localparam SAC_QL_LQ = 2;

// Sequence unit operations
localparam [1:0] SEQ_OP_PKT = 2'd0;
localparam [1:0] SEQ_OP_FILL = 2'd1;
localparam [1:0] SEQ_OP_SNAP = 2'd2;
localparam [1:0] SEQ_OP_FLUSH = 2'd3;

// Descriptor word
localparam SAC_DSC_HANDLE_LSB = 0;
localparam SAC_DSC_LEN_LSB = 8;
localparam SAC_DSC_SA_LSB = 22;
localparam SAC_DSC_ORD_LSB = 34;
localparam SAC_DSC_V6_BIT = 50;
localparam SAC_DSC_HLEN_LSB = 51;
localparam SAC_DSC_PROTO_LSB = 58;
localparam SAC_DSC_TOS_LSB = 66;
localparam SAC_DSC_KIND_LSB = 74;
localparam SAC_DSC_RSN_LSB = 76;
localparam SAC_DSC_W = 84;

// Ingress descriptor extension above the egress word
localparam SAC_DSC_SEQLO_LSB = 84;
localparam SAC_DSC_IV_LSB = 116;
localparam SAC_DSC_UDP_BIT = 180;
localparam SAC_DSC_TLEN_LSB = 181;
localparam SAC_DSC_EXT_W = 111;
localparam SAC_DSC_ING_W = 195;

// Context RAM rows in 64-bit words
localparam SAC_KEY_WORDS = 30;
localparam SAC_HK_WORDS = 8;
localparam SAC_PRM_WORDS = 6;
localparam SAC_TPL_WORDS = 8;
localparam SAC_ECC_W = 72;

// Parameter row fields
localparam SAC_PRM_FLAGS_LSB = 0;
localparam SAC_PRM_SPI_LSB = 32;
localparam SAC_PRM_SALT_LSB = 64;
localparam SAC_PRM_NAT_LSB = 96;
localparam SAC_PRM_LIMITS_LSB = 128;

// Mutable context image, bytes 0xC0 onward
localparam SAC_MUT_SEQ_LSB = 0;
localparam SAC_MUT_LEASE_LSB = 64;
localparam SAC_MUT_BYTES_LSB = 128;
localparam SAC_MUT_PKTS_LSB = 192;
localparam SAC_MUT_STATE_LSB = 256;

// Lifetime limit image, soft bytes first
localparam SAC_LIM_SOFT_BYTES_LSB = 0;
localparam SAC_LIM_HARD_BYTES_LSB = 64;
localparam SAC_LIM_SOFT_PKTS_LSB = 128;
localparam SAC_LIM_HARD_PKTS_LSB = 192;

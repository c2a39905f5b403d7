// GCM datapath definitions

// Blocks and round keys
localparam SK_GCM_BLOCK_W = 128;
localparam SK_GCM_RK_W = 1920;
localparam SK_GCM_NONCE_W = 96;

// Keystream pipeline, one AES round per stage
localparam SK_GCM_STAGES = 14;
localparam SK_GCM_SKIP_STAGES = 4;
localparam SK_GCM_BUS_KEYS = 105;

// Keystream FIFO, one 256-bit beat an entry
localparam SK_GCM_KS_DEPTH = 32;
localparam SK_GCM_KS_ADDR_W = 5;
localparam SK_GCM_KS_CNT_W = 6;

// Packets admitted between key job and tag
localparam SK_GCM_PKT_DEPTH = 16;
localparam SK_GCM_PKT_ADDR_W = 4;
localparam SK_GCM_PKT_CNT_W = 5;

// Per-packet counts
localparam SK_GCM_BEATS_W = 10;
localparam SK_GCM_CTR_W = 11;

// GHASH packet record: text length, ESN, H, H squared and AAD times H
localparam SK_GCM_META_W = 3 * 128 + 14 + 1;

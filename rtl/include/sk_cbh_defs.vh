// CBC pool definitions

// Engines and their outstanding jobs
localparam SK_CBH_ENGINES = 8;
localparam SK_CBH_ENG_W = 3;
localparam SK_CBH_ENG_JOBS = 4;
localparam SK_CBH_ENG_JOB_CNT_W = 3;

// Ring of 256-bit beats in eight one-port banks
localparam SK_CBH_RING_BEATS = 2048;
localparam SK_CBH_RING_ADDR_W = 11;
localparam SK_CBH_RING_CNT_W = 12;
localparam SK_CBH_RING_BANKS = 8;

// Packet sizes in blocks and beats
localparam SK_CBH_BLOCKS_W = 10;
localparam SK_CBH_BEATS_W = 9;
localparam SK_CBH_TAG_W = 8;

// Engine job fields
localparam SK_CBH_RK_PAIR_W = 256;
localparam SK_CBH_PAD_W = 256;
localparam SK_CBH_BLOCK_W = 128;

// Packets between dispatch and release
localparam SK_CBH_DESC_DEPTH = 32;
localparam SK_CBH_DESC_CNT_W = 6;

// Collector output queue and reads in flight
localparam SK_CBH_OUT_DEPTH = 8;
localparam SK_CBH_OUT_CNT_W = 4;

// Packet descriptor, low field first
localparam SK_CBH_DSC_START_LSB = 0;
localparam SK_CBH_DSC_BEATS_LSB = SK_CBH_DSC_START_LSB + SK_CBH_RING_ADDR_W;
localparam SK_CBH_DSC_CLEAR_BIT = SK_CBH_DSC_BEATS_LSB + SK_CBH_BEATS_W;
localparam SK_CBH_DSC_CKEEP_LSB = SK_CBH_DSC_CLEAR_BIT + 1;
localparam SK_CBH_DSC_LKEEP_LSB = SK_CBH_DSC_CKEEP_LSB + 32;
localparam SK_CBH_DSC_KIND_LSB = SK_CBH_DSC_LKEEP_LSB + 32;
localparam SK_CBH_DSC_TAG_LSB = SK_CBH_DSC_KIND_LSB + 2;
localparam SK_CBH_DSC_W = SK_CBH_DSC_TAG_LSB + SK_CBH_TAG_W;

// Round-key pair cut from the 1,920-bit schedule: round keys 0 and 1 for
// the cipher, and 9 and 10 or 13 and 14 for the inverse cipher
localparam SK_CBH_RK_FIRST_LSB = 0;
localparam SK_CBH_RK_LAST_128_LSB = 1152;
localparam SK_CBH_RK_LAST_256_LSB = 1664;

// Collector read sideband: keep, last, clear, kind
localparam SK_CBH_SIDE_W = 32 + 1 + 1 + 2;

// CBC/HMAC engine constants

localparam SK_CBH_BLOCK_W = 128;
localparam SK_CBH_BEAT_W = 256;
localparam SK_CBH_RK_PAIR_W = 256;
localparam SK_CBH_PAD_W = 256;
localparam SK_CBH_BLOCKS_W = 10;
localparam SK_CBH_TAG_W = 8;

// Local text ring, in 16-byte entries
localparam SK_CBH_RING_DEPTH = 16;
localparam SK_CBH_RING_INDEX_W = 4;
localparam SK_CBH_RING_PTR_W = 5;

// AES rounds
localparam SK_CBH_ROUND_W = 4;
localparam [3:0] SK_CBH_ROUNDS_128 = 4'd10;
localparam [3:0] SK_CBH_ROUNDS_256 = 4'd14;

// HMAC message, counted in 32-bit words and 64-byte blocks
localparam SK_CBH_WORD_INDEX_W = 12;
localparam SK_CBH_SHA_BLOCKS_W = 8;
localparam [SK_CBH_WORD_INDEX_W-1:0] SK_CBH_HEADER_WORDS = 12'd6;
localparam [31:0] SK_CBH_PAD_WORD = 32'h80000000;
localparam [31:0] SK_CBH_OUTER_BITS = 32'd768;

// SHA-256 rounds that decide on the next block and fetch the last word
localparam [5:0] SK_CBH_SHA_DECIDE = 6'd61;
localparam [5:0] SK_CBH_SHA_LAST_FETCH = 6'd13;

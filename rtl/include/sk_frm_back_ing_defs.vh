// Ingress back editor definitions

// Output framing of a delivered item
localparam [1:0] SK_BI_MODE_PASS = 2'd0;
localparam [1:0] SK_BI_MODE_V4 = 2'd1;
localparam [1:0] SK_BI_MODE_V6 = 2'd2;

// Checksum word patched in the first text beat, one-hot by byte lane
localparam SK_BI_WORD_W = 3;
localparam SK_BI_WORD_AT_6 = 0;
localparam SK_BI_WORD_AT_10 = 1;
localparam SK_BI_WORD_AT_16 = 2;

// Transport header sizes in bytes
localparam SK_BI_V4_HDR_BYTES = 20;
localparam SK_BI_V6_HDR_BYTES = 40;

// Items decided and waiting for disposition, and verdicts kept for them
localparam SK_BI_PEND_DEPTH = 16;

// Beat counts within one item (9,216 bytes is 288 beats)
localparam SK_BI_BEATS_W = 9;

// Longest run of rising pad bytes worth counting
localparam SK_BI_RUN_W = 8;

// Ingress sequence unit definitions

// Request kinds in the pipeline, operations first to match SEQ_OP_*
localparam SEQ_KIND_W = 3;
localparam [2:0] SEQ_KIND_PKT = 3'd0;
localparam [2:0] SEQ_KIND_FILL = 3'd1;
localparam [2:0] SEQ_KIND_SNAP = 3'd2;
localparam [2:0] SEQ_KIND_COMMIT = 3'd4;
localparam [2:0] SEQ_KIND_RELEASE = 3'd5;
localparam [2:0] SEQ_KIND_SCRUB = 3'd6;

// State row fields, one 64-bit ECC word each
localparam SEQ_ST_WORDS = 4;
localparam SEQ_ST_TOP_LSB = 0;
localparam SEQ_ST_LEASE_LSB = 64;
localparam SEQ_ST_BYTES_LSB = 128;
localparam SEQ_ST_PKTS_LSB = 192;

// Soft limit row fields
localparam SEQ_LIM_WORDS = 2;
localparam SEQ_LIM_BYTES_LSB = 0;
localparam SEQ_LIM_PKTS_LSB = 64;

// Host window image width in the context
localparam SEQ_HOST_WIN_W = 1024;

// Forwarding history ages, a write is visible to reads three cycles on
localparam SEQ_AGE_W = 3;
localparam [2:0] SEQ_AGE_LIVE = 3'd2;
localparam [2:0] SEQ_AGE_OLD = 3'd3;

// Commit queue, deep enough for the three commits in flight and one waiting
localparam SEQ_CQ_DEPTH = 4;
localparam SEQ_CQ_CNT_W = 3;

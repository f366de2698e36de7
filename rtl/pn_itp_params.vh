// Pinite-ITP sizes, field layouts and register map, included inside every module body

// REQUEST FIELDS
localparam integer SLOTS     = 2;                 // resolution ports, commits a cycle
localparam integer ADDR_W    = 39;
localparam integer OFS_W     = 4;
localparam integer BLK_LSB   = 5;                 // 32-byte fetch block
localparam integer PC_W      = 38;                // PC bits 38:1
localparam integer TGT_W     = 38;                // target bits 38:1

// TABLES
localparam integer T0_N      = 1 << T0_W;
localparam integer TAB_N     = 1 << TAB_W;
localparam integer ITAG_W    = 10;                // tag of a tagged entry
localparam integer CTR_W     = 2;
localparam [CTR_W-1:0] CTR_MAX = {CTR_W{1'b1}};
localparam integer T0E_W     = 1 + CTR_W + TGT_W;             // {valid, ctr, target}
localparam integer TABE_W    = 1 + ITAG_W + CTR_W + TGT_W;    // {valid, tag, ctr, target}
localparam integer LVL_W     = 3;                 // 0 none, 1 T0, k + 1 for Tk
localparam [LVL_W-1:0] LVL_NONE = 3'd0;
localparam [LVL_W-1:0] LVL_T0   = 3'd1;

// PATH HISTORY
localparam integer CHUNK_W   = 8;
localparam integer NCHUNK    = 1 << (NT - 1);     // Tk folds the newest 2^(k-1) chunks
localparam integer HIST_W    = NCHUNK * CHUNK_W;  // chunk 0, the newest, in bits 7:0
localparam integer IFOLD_W   = NT * TAB_W;        // index folds, T1 lowest
localparam integer TFOLD_W   = NT * ITAG_W;       // tag folds, T1 lowest
localparam integer FOLD_W    = IFOLD_W + TFOLD_W;
localparam integer CKPT_W    = FOLD_W + HIST_W;   // {folds, history}

// RING AND UPDATE QUEUE
localparam integer RING      = 1 << RING_W;
localparam integer TAG_W     = RING_W;
localparam integer PTR_W     = RING_W + 1;        // head and tail carry a wrap bit
localparam integer UQ        = 1 << UQ_W;

// PREDICTION RECORD
// {hit, alternate target, provider ctr, provider target, alternate, provider, PC}
localparam integer REC_PC      = 0;
localparam integer REC_PROV    = REC_PC + PC_W;
localparam integer REC_ALT     = REC_PROV + LVL_W;
localparam integer REC_PTGT    = REC_ALT + LVL_W;
localparam integer REC_PCTR    = REC_PTGT + TGT_W;
localparam integer REC_ATGT    = REC_PCTR + CTR_W;
localparam integer REC_HIT     = REC_ATGT + TGT_W;
localparam integer REC_W       = REC_HIT + 1;

// REGISTER MAP
localparam integer APB_AW    = 12;
localparam integer APB_DW    = 32;
localparam [APB_AW-1:0] REG_CTRL   = 12'h000;
localparam [APB_AW-1:0] REG_STATUS = 12'h008;
localparam [APB_AW-1:0] REG_CONFIG = 12'h00C;
localparam [APB_AW-1:0] REG_NANS   = 12'h010;
localparam [APB_AW-1:0] REG_NHIT   = 12'h014;
localparam [APB_AW-1:0] REG_NCMT   = 12'h018;
localparam [APB_AW-1:0] REG_NMISP  = 12'h01C;
localparam [APB_AW-1:0] REG_NSTALL = 12'h020;

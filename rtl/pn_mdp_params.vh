// Pinite-MDP sizes, field layouts and register map, included inside every module body

// DISPATCH FIELDS
localparam integer PC_W      = 38;                // PC bits 38:1
localparam integer ISSUE     = 2;                 // store-issue ports
localparam integer SQ        = 1 << SQ_W;         // store-queue entries of the core
localparam integer STAG_W    = SQ_W + 1;          // store tag {wrap, index}

// STORE SET TABLE
localparam integer LANE_W    = 3;
localparam integer LANES     = 1 << LANE_W;       // entries a word
localparam integer ENTRY_W   = 1 + SSID_W;        // {valid, SSID}
localparam integer WORD_W    = LANES * ENTRY_W;
localparam integer WORD_AW   = SSIT_W - LANE_W;
localparam integer WORDS     = 1 << WORD_AW;
localparam integer COPIES    = SLOTS + 1;         // one a dispatch slot, then the training copy
localparam integer TRN_COPY  = SLOTS;

// VIOLATION QUEUE
localparam integer VQ        = 1 << VQ_W;

// CLEAR INTERVAL
localparam integer LOG2_W      = 5;
localparam integer TIMER_W     = 31;              // counts up to 2^30
localparam [LOG2_W-1:0] LOG2_MIN   = 5'd10;
localparam [LOG2_W-1:0] LOG2_MAX   = 5'd30;
localparam [LOG2_W-1:0] LOG2_RESET = 5'd20;

// REGISTER MAP
localparam integer APB_AW    = 12;
localparam integer APB_DW    = 32;
localparam [APB_AW-1:0] REG_CTRL       = 12'h000;
localparam [APB_AW-1:0] REG_CLEAR_LOG2 = 12'h004;
localparam [APB_AW-1:0] REG_STATUS     = 12'h008;
localparam [APB_AW-1:0] REG_CONFIG     = 12'h00C;
localparam [APB_AW-1:0] REG_NLOAD      = 12'h010;
localparam [APB_AW-1:0] REG_NSTORE     = 12'h014;
localparam [APB_AW-1:0] REG_NLOAD_WAIT = 12'h018;
localparam [APB_AW-1:0] REG_NSTORE_WAIT = 12'h01C;
localparam [APB_AW-1:0] REG_NVIOL      = 12'h020;
localparam [APB_AW-1:0] REG_NVSTALL    = 12'h024;
localparam [APB_AW-1:0] REG_NSWEEP     = 12'h028;

// Derived sizes and register map, included inside every module body

// SIZES
localparam integer BANKS     = H + 1;             // bank 0 holds the bias
localparam integer NROWS     = 1 << LOG2N;
localparam integer WGT_W     = 8;
localparam integer SUM_W     = 14;
localparam integer SUB_W     = 2;
localparam integer SUBBANKS  = 1 << SUB_W;        // sub-bank = row mod 4
localparam integer SUBROW_W  = LOG2N - SUB_W;
localparam integer SUBROWS   = 1 << SUBROW_W;
localparam integer TAG_W     = RING_W;
localparam integer RING      = 1 << RING_W;
localparam integer PTR_W     = RING_W + 1;        // head and tail carry a wrap bit
localparam integer UQ        = 1 << UQ_W;
localparam integer SR_W      = H * SUM_W;         // SR[1..H]; SR[0] is zero
localparam integer HIST_W    = H;
localparam integer CKPT_W    = SR_W + HIST_W;
localparam integer PWGT_W    = H * WGT_W;         // banks 1..H of one row
localparam integer ROWW_W    = BANKS * WGT_W;     // banks 0..H of one row
localparam integer OP_W      = LOG2N + 1;         // row and increment flag
localparam integer THETA_W   = SUM_W - 1;
localparam integer THETA_RST = (193 * H + 1400) / 100;

// REQUEST FIELDS
localparam integer SLOTS     = 2;                 // branch slots a block, commits a cycle
localparam integer ADDR_W    = 39;
localparam integer OFS_W     = 4;
localparam integer BLK_LSB   = 5;                 // 32-byte fetch block

// REGISTER MAP
localparam integer APB_AW    = 12;
localparam integer APB_DW    = 32;
localparam [APB_AW-1:0] REG_CTRL   = 12'h000;
localparam [APB_AW-1:0] REG_THETA  = 12'h004;
localparam [APB_AW-1:0] REG_STATUS = 12'h008;
localparam [APB_AW-1:0] REG_CONFIG = 12'h00C;
localparam [APB_AW-1:0] REG_NPRED  = 12'h010;
localparam [APB_AW-1:0] REG_NCMT   = 12'h014;
localparam [APB_AW-1:0] REG_NMISP  = 12'h018;
localparam [APB_AW-1:0] REG_NSTALL = 12'h01C;

// read answer kinds from a tag pipe
localparam [1:0] RANS_ACCEPT = 2'd0;
localparam [1:0] RANS_ERROR = 2'd1;
localparam [1:0] RANS_REFUSE = 2'd2;

// write answer kinds from a tag pipe
localparam [1:0] WANS_DONE = 2'd0;
localparam [1:0] WANS_PENDING = 2'd1;
localparam [1:0] WANS_REFUSE = 2'd2;

// refusal wake classes, one bit each
localparam integer WAKE_W = 2;
localparam integer WAKE_MSHR = 0;
localparam integer WAKE_WBB = 1;

// maintenance requests into a tag pipe
localparam integer MOP_W = 4;
localparam [3:0] MOP_CLEAN_ADDR = 4'd0;
localparam [3:0] MOP_INV_ADDR = 4'd1;
localparam [3:0] MOP_CINV_ADDR = 4'd2;
localparam [3:0] MOP_CLEAN_WAY = 4'd3;
localparam [3:0] MOP_INV_WAY = 4'd4;
localparam [3:0] MOP_CINV_WAY = 4'd5;
localparam [3:0] MOP_RELEASE_WAY = 4'd6;
localparam [3:0] MOP_SCRUB_SET = 4'd7;

// stage-5 commands to the mshrs
localparam integer MCMD_W = 2;
localparam [1:0] MCMD_ALLOC = 2'd0;
localparam [1:0] MCMD_MERGE = 2'd1;

// mshr target kinds
localparam integer TGT_KIND_W = 2;
localparam [1:0] TGT_NONE = 2'd0;
localparam [1:0] TGT_READ = 2'd1;
localparam [1:0] TGT_WRITE = 2'd2;

// registered owner answers for the next stage-5 request
localparam integer NAK_W = 3;
localparam [2:0] NAK_NONE = 3'd0;
localparam [2:0] NAK_POOL = 3'd1;
localparam [2:0] NAK_PART = 3'd2;
localparam [2:0] NAK_LINE = 3'd3;
localparam [2:0] NAK_TOKEN = 3'd4;

// stage-5 commands to the write-back buffer
localparam integer BCMD_W = 3;
localparam [2:0] BCMD_PUSH_VICTIM = 3'd0;
localparam [2:0] BCMD_PUSH_PARTIAL = 3'd1;
localparam [2:0] BCMD_TAKE = 3'd2;
localparam [2:0] BCMD_COPY = 3'd3;
localparam [2:0] BCMD_DROP = 3'd4;

// commit monitor: request source
localparam integer MSRC_W = 3;
localparam [2:0] MSRC_READ = 3'd0;
localparam [2:0] MSRC_WRITE = 3'd1;
localparam [2:0] MSRC_PREFETCH = 3'd2;
localparam [2:0] MSRC_MAINT = 3'd3;
localparam [2:0] MSRC_FILLUPD = 3'd4;

// commit monitor: outcome
localparam integer MOUT_W = 4;
localparam [3:0] MOUT_HIT = 4'd0;
localparam [3:0] MOUT_ALLOC = 4'd1;
localparam [3:0] MOUT_NOALLOC = 4'd2;
localparam [3:0] MOUT_MERGE = 4'd3;
localparam [3:0] MOUT_REFUSE = 4'd4;
localparam [3:0] MOUT_ERROR = 4'd5;
localparam [3:0] MOUT_DROP = 4'd6;
localparam [3:0] MOUT_MAINT = 4'd7;
localparam [3:0] MOUT_FULLWRITE = 4'd8;

// error events to the register block
localparam integer ERR_W = 3;
localparam [2:0] ERR_TAG_CE = 3'd0;
localparam [2:0] ERR_TAG_UE = 3'd1;
localparam [2:0] ERR_DATA_CE = 3'd2;
localparam [2:0] ERR_DATA_UE = 3'd3;
localparam [2:0] ERR_POISON_WB = 3'd4;
localparam [2:0] ERR_MEM_WRITE = 3'd5;
localparam [2:0] ERR_RSTATE = 3'd6;
localparam [2:0] ERR_FILL = 3'd7;

// build selection: BUILD is a parameter of every module that includes this file
localparam integer FL_LARGE = 0;
localparam integer FL_SMALL = 1;
localparam integer FL_FORMAL = 2;

// geometry
localparam integer SLICES = (BUILD == FL_FORMAL) ? 1 : (BUILD == FL_SMALL) ? 2 : 8;
localparam integer SETS = (BUILD == FL_FORMAL) ? 4 : (BUILD == FL_SMALL) ? 1024 : 2048;
localparam integer WAYS = (BUILD == FL_FORMAL) ? 2 : (BUILD == FL_SMALL) ? 8 : 16;
localparam integer PA_W = (BUILD == FL_FORMAL) ? 16 : 48;
localparam integer LINE_BYTES = 64;
localparam integer OFF_W = 6;
localparam integer PAGE_W = 12;
localparam integer LA_W = PA_W - OFF_W;
localparam integer SET_W = $clog2(SETS);
localparam integer WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
localparam integer TAG_W = PA_W - OFF_W - SET_W;
localparam integer SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;

// pipes and banks: set bit 0 picks the tag pipe, set bits 1:0 the data bank
localparam integer PIPES = 2;
localparam integer BANKS = 4;
localparam integer TBANK_ROWS = SETS / 4;
localparam integer TROW_W = (TBANK_ROWS > 1) ? $clog2(TBANK_ROWS) : 1;
localparam integer RSTATE_ROWS = SETS / 2;
localparam integer RSROW_W = (RSTATE_ROWS > 1) ? $clog2(RSTATE_ROWS) : 1;
localparam integer DBANK_ROWS = TBANK_ROWS * WAYS;
localparam integer DROW_W = $clog2(DBANK_ROWS);

// queues
localparam integer MSHRS = (BUILD == FL_FORMAL) ? 4 : (BUILD == FL_SMALL) ? 24 : 96;
localparam integer MSHR_RSV = (BUILD == FL_FORMAL) ? 1 : (BUILD == FL_SMALL) ? 4 : 16;
localparam integer MSHR_W = $clog2(MSHRS);
localparam integer MSHR_CNT_W = $clog2(MSHRS + 1);
localparam integer TARGETS = (BUILD == FL_FORMAL) ? 2 : 8;
localparam integer TGT_W = $clog2(TARGETS);
localparam integer PARTS = (BUILD == FL_FORMAL) ? 2 : (BUILD == FL_SMALL) ? 4 : 16;
localparam integer PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
localparam integer ROBS = (BUILD == FL_FORMAL) ? 4 : 128;
localparam integer ROB_W = $clog2(ROBS);
localparam integer WDBS = (BUILD == FL_FORMAL) ? 4 : 32;
localparam integer WDB_W = $clog2(WDBS);
localparam integer WBBS = (BUILD == FL_FORMAL) ? 2 : 16;
localparam integer WBB_W = $clog2(WBBS);
localparam integer WBB_CNT_W = $clog2(WBBS + 1);
localparam integer MWRS = (BUILD == FL_FORMAL) ? 2 : 32;
localparam integer MWR_W = $clog2(MWRS);
localparam integer STREAMS = (BUILD == FL_FORMAL) ? 2 : 32;
localparam integer STREAM_W = $clog2(STREAMS);
// partition mshr and token rooms, saturating at ROOM_TOP
localparam integer ROOM_W = 3;
localparam integer ROOM_TOP = (1 << ROOM_W) - 1;
// data-bank queue slots of each pipe and bank, counted as credits in the tag pipe
localparam integer DOP_SLOTS = 2;
localparam integer DRD_SLOTS = 2;
localparam integer SLOT_CNT_W = 2;
localparam integer SPLIT_BURSTS = (BUILD == FL_FORMAL) ? 2 : 8;

// axi
localparam integer AXI_ID_W = 12;
localparam integer AXI_USER_W = 4;
localparam integer DATA_W = 512;
localparam integer STRB_W = DATA_W / 8;
localparam integer MEM_ID_W = 8;

// apb
localparam integer APB_ADDR_W = 16;
localparam integer REG_W = 32;

// ecc: (72,64) words, eight per line
localparam integer ECC_WORDS = DATA_W / 64;
localparam integer ECC_LINE_W = ECC_WORDS * 72;

// tag entry payload: valid, dirty, retained, reserved, owner, tag
localparam integer TENT_W = 4 + PART_W + TAG_W;
localparam integer TCHK_W = (TENT_W > 57) ? 8 : (TENT_W > 26) ? 7 : (TENT_W > 11) ? 6 : 5;
localparam integer TCODE_W = TENT_W + TCHK_W;

// replacement state per way: rrpv, accessed, prefetched
localparam integer RRPV_W = 2;
localparam integer RWAY_W = RRPV_W + 2;
localparam integer RROW_W = WAYS * RWAY_W + 1;

// prefetch levels and throttle counters
localparam integer LEVEL_W = 3;
localparam integer LEVEL_MAX = 5;
localparam integer CNT16_W = 16;

// axi responses
localparam [1:0] RESP_OKAY = 2'b00;
localparam [1:0] RESP_EXOKAY = 2'b01;
localparam [1:0] RESP_SLVERR = 2'b10;
localparam [1:0] RESP_DECERR = 2'b11;

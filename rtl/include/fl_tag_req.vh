// every stage of the tag pipe includes this file and takes only some of it
/* verilator lint_off UNUSEDPARAM */

// request record carried down the pipe
localparam integer R_SRC = 0;
localparam integer R_ADDR = R_SRC + MSRC_W;
localparam integer R_SET = R_ADDR + LA_W;
localparam integer R_PART = R_SET + SET_W;
localparam integer R_ROB = R_PART + PART_W;
localparam integer R_WDB = R_ROB + ROB_W;
localparam integer R_WFULL = R_WDB + WDB_W;
localparam integer R_MOP = R_WFULL + 1;
localparam integer R_MWAY = R_MOP + MOP_W;
localparam integer R_MPART = R_MWAY + WAY_W;
localparam integer R_MONLY = R_MPART + PART_W;
localparam integer REQ_W = R_MONLY + 1;

// arbitration sources
localparam integer SRCS = 5;
localparam integer SRC_RD = 0;
localparam integer SRC_WR = 1;
localparam integer SRC_FUPD = 2;
localparam integer SRC_MNT = 3;
localparam integer SRC_PRB = 4;

// tag and replacement-state rows
localparam integer TROW_BITS = WAYS * TCODE_W;
localparam integer RS_BITS = WAYS * RWAY_W;
localparam [RWAY_W-1:0] RS_WAY_RESET = {2'd3, 1'b0, 1'b0};

/* verilator lint_on UNUSEDPARAM */

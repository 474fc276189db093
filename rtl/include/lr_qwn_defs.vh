// Quiet-window unit internal sizes

// requests held per port and queue
localparam integer LR_QWN_DEPTH = 4;
localparam integer LR_QWN_LEVEL_W = 3;
localparam integer LR_QWN_SLOT_W = 2;

// request states
localparam [1:0] LR_QWN_WAIT = 2'd0;
localparam [1:0] LR_QWN_READY = 2'd1;
localparam [1:0] LR_QWN_TAKEN = 2'd2;

// Window request RAM of all ports. It has 32 rows although the ports use
// 16, so that the RAM wrapper places it in a register-file macro.
localparam integer LR_QWN_RAM_ROWS = 32;

// window request payload: allocation, start, length and end
localparam integer LR_QWN_QW_W = 58;
localparam integer LR_QWN_QW_ALLOC_LSB = 0;
localparam integer LR_QWN_QW_START_LSB = 10;
localparam integer LR_QWN_QW_LEN_LSB = 26;
localparam integer LR_QWN_QW_END_LSB = 42;

// positions and sums, one bit wider than a word count
localparam integer LR_QWN_POS_W = 17;
localparam integer LR_QWN_OH_W = 10;

// REQ_STATUS fields
localparam integer LR_QWN_RS_QW_LEVEL_LSB = 0;
localparam integer LR_QWN_RS_QW_TAKEN_LSB = 4;
localparam integer LR_QWN_RS_PL_LEVEL_LSB = 8;
localparam integer LR_QWN_RS_PL_TAKEN_LSB = 12;

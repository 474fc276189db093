// Burst planner internal sizes

// grant record bits kept in a grant-list entry, all but the window flag
localparam integer LR_BPL_REC_W = 56;

// anchor lists: spread 8, spread 4 or 8, any spread
localparam integer LR_BPL_NLIST = 3;

// overhead and position widths, one bit wider than a word count needs
localparam integer LR_BPL_OH_W = 10;
localparam integer LR_BPL_LEN_W = 17;

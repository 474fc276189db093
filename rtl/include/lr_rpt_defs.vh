// lr_rpt local formats

// report table entry
localparam integer LR_RPT_E_W = 121;
localparam integer LR_RPT_E_OCC_LSB = 0;
localparam integer LR_RPT_E_STAMP_LSB = 24;
localparam integer LR_RPT_E_HOLD_LSB = 40;
localparam integer LR_RPT_E_HOLD_W = 8;
localparam integer LR_RPT_E_STALE = 48;
localparam integer LR_RPT_E_SLOT_LSB = 49;
localparam integer LR_RPT_NSLOT = 4;

// History slot inside the entry. Slot k holds only tags whose low bits are k,
// so it keeps the upper tag bits, and a slot of zero words is empty.
localparam integer LR_RPT_SLOT_W = 18;
localparam integer LR_RPT_SLOT_TAG_LSB = 0;
localparam integer LR_RPT_SLOT_TAG_W = 2;
localparam integer LR_RPT_SLOT_WORDS_LSB = 2;

// ingest FIFO entry: one record and the barriers seen in its cycle
localparam integer LR_RPT_FE_W = 60;
localparam integer LR_RPT_FE_REC_LSB = 0;
localparam integer LR_RPT_FE_RV = 57;
localparam integer LR_RPT_FE_FS = 58;
localparam integer LR_RPT_FE_CO = 59;

// entries staged ahead of the ingest RAM, per port
localparam integer LR_RPT_STAGE_DEPTH = 4;

// refused updates held for a second issue
localparam integer LR_RPT_PARK_DEPTH = 4;

// update kinds in the RMW pipeline
localparam [1:0] LR_RPT_OP_REPORT = 2'd0;
localparam [1:0] LR_RPT_OP_CORRUPT = 2'd1;
localparam [1:0] LR_RPT_OP_GRANT = 2'd2;
localparam [1:0] LR_RPT_OP_SWEEP = 2'd3;

// update payload: report fields, or grant size and tag at the same bits
localparam integer LR_RPT_PL_W = 48;
localparam integer LR_RPT_PL_OCC_LSB = 0;
localparam integer LR_RPT_PL_STAMP_LSB = 24;
localparam integer LR_RPT_PL_WANT_LSB = 40;
localparam integer LR_RPT_PL_UTAG_LSB = 44;
localparam integer LR_RPT_PL_SIZE_LSB = 0;
localparam integer LR_RPT_PL_TAG_LSB = 24;

// sweep pace in cycles per visit, and the visits owed before a visit goes first
localparam integer LR_RPT_SWEEP_GAP = 256;
localparam integer LR_RPT_SWEEP_LAG = 1024;

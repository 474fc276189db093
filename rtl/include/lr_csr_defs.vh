// lr_csr local definitions

// admission rules, as reported in COMMIT_DETAIL.RULE
localparam [3:0] LR_CSR_RULE_NONE = 4'd0;
localparam [3:0] LR_CSR_RULE_RATE = 4'd1;
localparam [3:0] LR_CSR_RULE_CLASS = 4'd2;
localparam [3:0] LR_CSR_RULE_SPREAD = 4'd3;
localparam [3:0] LR_CSR_RULE_PROFILE = 4'd4;
localparam [3:0] LR_CSR_RULE_ONU = 4'd5;
localparam [3:0] LR_CSR_RULE_CAPACITY = 4'd6;
localparam [3:0] LR_CSR_RULE_EIGHTH = 4'd7;
localparam [3:0] LR_CSR_RULE_GRANTS = 4'd8;
localparam [3:0] LR_CSR_RULE_BURSTS = 4'd9;
localparam [3:0] LR_CSR_RULE_OVERHEAD = 4'd10;

// commit phases, as reported in COMMIT_STATUS.PHASE
localparam [2:0] LR_CSR_PHASE_IDLE = 3'd0;
localparam [2:0] LR_CSR_PHASE_QUEUED = 3'd1;
localparam [2:0] LR_CSR_PHASE_SCAN = 3'd2;
localparam [2:0] LR_CSR_PHASE_BUILD = 3'd3;
localparam [2:0] LR_CSR_PHASE_FLIP = 3'd4;
localparam [2:0] LR_CSR_PHASE_COPY = 3'd5;

// commit results, as reported in COMMIT_STATUS.RESULT
localparam [1:0] LR_CSR_RESULT_NONE = 2'd0;
localparam [1:0] LR_CSR_RESULT_ADMITTED = 2'd1;
localparam [1:0] LR_CSR_RESULT_REJECTED = 2'd2;

// admission limits
localparam [27:0] LR_CSR_EIGHTH_LIMIT = 28'd4860;
localparam [15:0] LR_CSR_MAX_CAPACITY = 16'd38880;
localparam [3:0] LR_CSR_MAX_DBA = 4'd8;

// an admitted cluster length is at most 4,860 words
localparam integer LR_CSR_CLUSTER_W = 13;

// configuration RAM row of one port and bank
localparam integer LR_CSR_ROW_CAP_LSB = 0;
localparam integer LR_CSR_ROW_DBA_LSB = 16;
localparam integer LR_CSR_ROW_PROF_LSB = 20;
localparam integer LR_CSR_ROW_CLUSTER_LSB = 116;
localparam integer LR_CSR_ROW_AGING_LSB = 220;
localparam integer LR_CSR_ROW_HOLD_LSB = 236;
localparam integer LR_CSR_ROW_ALARM_LSB = 244;
localparam integer LR_CSR_ROW_EVEN_LSB = 252;
localparam integer LR_CSR_ROW_TMPROBE_LSB = 268;
localparam integer LR_CSR_ROW_TMHIGH_LSB = 288;
localparam integer LR_CSR_ROW_W = 296;

// flop fields of one port and bank, kept beside the RAM
localparam integer LR_CSR_FF_AGING_LSB = 0;
localparam integer LR_CSR_FF_HOLD_LSB = 16;
localparam integer LR_CSR_FF_ALARM_LSB = 24;
localparam integer LR_CSR_FF_EVEN_LSB = 32;
localparam integer LR_CSR_FF_TMSIZE_LSB = 48;
localparam integer LR_CSR_FF_TMPER_LSB = 64;
localparam integer LR_CSR_FF_TMHIGH_LSB = 68;
localparam integer LR_CSR_FF_LEAD_LSB = 76;
localparam integer LR_CSR_FF_DBA_LSB = 140;
localparam integer LR_CSR_FF_W = 144;

// read groups of a register access
localparam [2:0] LR_CSR_RG_GLOBAL = 3'd0;
localparam [2:0] LR_CSR_RG_ROW = 3'd1;
localparam [2:0] LR_CSR_RG_STATE = 3'd3;
localparam [2:0] LR_CSR_RG_ONU = 3'd4;

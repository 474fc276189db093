// Assignment engine table formats

// entry state, one copy
localparam integer LR_AS_DEF_LSB = 0;
localparam integer LR_AS_DEF_W = 24;
localparam integer LR_AS_ACC_LSB = 24;
localparam integer LR_AS_ACC_W = 19;
localparam integer LR_AS_TAG_LSB = 43;
localparam integer LR_AS_AGE_LSB = 47;
localparam integer LR_AS_OWED = 55;
localparam integer LR_AS_W = 56;

// state table word, base copy low and pending copy high
localparam integer LR_AST_W = 112;

// scratch record, configuration part
localparam integer LR_SC_VALID = 0;
localparam integer LR_SC_CLASS_LSB = 1;
localparam integer LR_SC_TM = 3;
localparam integer LR_SC_ONU_LSB = 4;
localparam integer LR_SC_PROF_LSB = 12;
localparam integer LR_SC_SPREAD_LSB = 14;
localparam integer LR_SC_WT_LSB = 16;

// scratch record, grants and state as read
localparam integer LR_SC_REG_LSB = 24;
localparam integer LR_SC_ANC_LSB = 40;
localparam integer LR_SC_EXG_LSB = 56;
localparam integer LR_SC_ST_LSB = 72;

// scratch record, pass 1 to pass 2 view
localparam integer LR_SC_DL_LSB = 128;
localparam integer LR_SC_AW_LSB = 144;
localparam integer LR_SC_XR_LSB = 160;
localparam integer LR_SC_PD = 176;

// scratch record, pass 2 to passes 3 and 4 view
localparam integer LR_SC_L_LSB = 128;
localparam integer LR_SC_EL = 144;
localparam integer LR_SC_CAPD = 145;
localparam integer LR_SC_NOWED = 146;
localparam integer LR_SC_NDEF_LSB = 147;
localparam integer LR_SC_CREDIT = 171;
localparam integer LR_SC_W = 177;

// port state, one copy
localparam integer LR_PS_R2_LSB = 0;
localparam integer LR_PS_R3_LSB = 10;
localparam integer LR_PS_R4_LSB = 20;
localparam integer LR_PS_E_LSB = 30;
localparam integer LR_PS_QN_LSB = 33;
localparam integer LR_PS_QB_LSB = 57;
localparam integer LR_PS_MN_LSB = 81;
localparam integer LR_PS_MB_LSB = 99;
localparam integer LR_PS_W = 117;

// widths of the job sums and counters
localparam integer LR_AS_CL_W = 28;
localparam integer LR_AS_CNT_W = 16;
localparam integer LR_AS_Q_W = 24;
localparam integer LR_AS_REM_W = 18;
localparam integer LR_AS_WSUM_W = 18;
localparam integer LR_AS_LSUM_W = 26;
localparam integer LR_AS_BSUM_W = 34;
localparam integer LR_AS_RSUM_W = 17;
localparam integer LR_AS_NSH_W = 11;
localparam integer LR_AS_DEF_MAX = 16777215;

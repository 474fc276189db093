// Assignment engine table formats

// entry state, one copy
localparam integer LR_AS_DEF_LSB = 0;
localparam integer LR_AS_DEF_W = 25;
localparam integer LR_AS_ACC_LSB = 25;
localparam integer LR_AS_ACC_W = 19;
localparam integer LR_AS_TAG_LSB = 44;
localparam integer LR_AS_AGE_LSB = 48;
localparam integer LR_AS_OWED = 56;
localparam integer LR_AS_PO_LSB = 57;
localparam integer LR_AS_PO_W = 6;
localparam integer LR_AS_W = 63;

// state table word, base copy low and pending copy high
localparam integer LR_AST_W = 126;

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
localparam integer LR_SC_DL_LSB = 135;
localparam integer LR_SC_AW_LSB = 151;
localparam integer LR_SC_XR_LSB = 167;
localparam integer LR_SC_PD = 183;
localparam integer LR_SC_PA = 184;
localparam integer LR_SC_PLREQ = 185;

// scratch record, pass 2 to passes 3 and 4 view
localparam integer LR_SC_L_LSB = 135;
localparam integer LR_SC_EL = 151;
localparam integer LR_SC_CAPD = 152;
localparam integer LR_SC_NOWED = 153;
localparam integer LR_SC_NDEF_LSB = 154;
localparam integer LR_SC_CREDIT = 179;
localparam integer LR_SC_PO_LSB = 180;

// scratch record, PLOAM flag in pass 1, PLOAM grant from pass 2 on
localparam integer LR_SC_PLOAM = 186;
localparam integer LR_SC_W = 187;

// port state, one copy
localparam integer LR_PS_R2_LSB = 0;
localparam integer LR_PS_R3_LSB = 10;
localparam integer LR_PS_R4_LSB = 20;
localparam integer LR_PS_E_LSB = 30;
localparam integer LR_PS_QN_LSB = 33;
localparam integer LR_PS_QB_LSB = 65;
localparam integer LR_PS_MN_LSB = 97;
localparam integer LR_PS_MB_LSB = 115;
localparam integer LR_PS_ME_LSB = 133;
localparam integer LR_PS_SN_LSB = 136;
localparam integer LR_PS_DN_LSB = 142;
localparam integer LR_PS_AN_LSB = 148;
localparam integer LR_PS_SB_LSB = 177;
localparam integer LR_PS_DB_LSB = 183;
localparam integer LR_PS_AB_LSB = 189;
localparam integer LR_PS_W = 218;

// reasons of a dropped PLOAM request
localparam [1:0] LR_AS_DROP_INVALID = 2'd0;
localparam [1:0] LR_AS_DROP_OFF = 2'd1;
localparam [1:0] LR_AS_DROP_ROOM = 2'd2;

// widths of the job sums and counters
localparam integer LR_AS_CL_W = 28;
localparam integer LR_AS_CNT_W = 16;
localparam integer LR_AS_Q_W = 32;
localparam integer LR_AS_REM_W = 18;
localparam integer LR_AS_WSUM_W = 18;
localparam integer LR_AS_LSUM_W = 26;
localparam integer LR_AS_BSUM_W = 36;
localparam integer LR_AS_RSUM_W = 17;
localparam integer LR_AS_ASUM_W = 26;
localparam integer LR_AS_NSH_W = 11;
localparam integer LR_AS_CLM_W = 24;
localparam integer LR_AS_GSUM_W = 30;
localparam integer LR_AS_LOAD_W = 35;
localparam integer LR_AS_MOVE_W = 29;
localparam integer LR_AS_PH_W = 6;
localparam integer LR_AS_NGRP = 64;

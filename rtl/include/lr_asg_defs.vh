// Assignment engine table formats

// entry state, one copy
localparam integer LR_AS_DEF_LSB = 0;
localparam integer LR_AS_DEF_W = 25;
localparam integer LR_AS_ACC_LSB = 25;
localparam integer LR_AS_ACC_W = 19;
localparam integer LR_AS_TAG_LSB = 44;
localparam integer LR_AS_AGE_LSB = 48;
localparam integer LR_AS_KIND_LSB = 56;
localparam integer LR_AS_LIM = 58;
localparam integer LR_AS_W = 59;

// state table word, base copy low and pending copy high
localparam integer LR_AST_W = 118;

// round kinds of a sharing entry
localparam [1:0] LR_KIND_NONE = 2'd0;
localparam [1:0] LR_KIND_LAP = 2'd1;
localparam [1:0] LR_KIND_CAP = 2'd2;
localparam [1:0] LR_KIND_BIG = 2'd3;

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
localparam integer LR_SC_DL_LSB = 131;
localparam integer LR_SC_AW_LSB = 147;
localparam integer LR_SC_XR_LSB = 163;
localparam integer LR_SC_PD = 179;
localparam integer LR_SC_PA = 180;
localparam integer LR_SC_PLREQ = 181;
localparam integer LR_SC_PI_LSB = 217;

// scratch record, excess rate and DBA-cycle room from pass 1 on
localparam integer LR_SC_MX_LSB = 182;
localparam integer LR_SC_RM_LSB = 198;
localparam integer LR_SC_RM_W = 19;

// scratch record, pass 2 to pass 3 view
localparam integer LR_SC_L_LSB = 131;
localparam integer LR_SC_DL2_LSB = 147;
localparam integer LR_SC_LC_LSB = 163;
localparam integer LR_SC_D_LSB = 217;
localparam integer LR_SC_KIND_LSB = 242;
localparam integer LR_SC_LIM = 244;
localparam integer LR_SC_LZ = 245;

// scratch record, pass 3 to pass 4 view (L, kind and limit flag as above)
localparam integer LR_SC_WN_LSB = 147;

// scratch record, PLOAM flag in pass 1, PLOAM grant from pass 2 on
localparam integer LR_SC_PLOAM = 246;
localparam integer LR_SC_W = 247;

// port state, one copy
localparam integer LR_PS_R2_LSB = 0;
localparam integer LR_PS_E_LSB = 10;
localparam integer LR_PS_XF_LSB = 13;
localparam integer LR_PS_XH_LSB = 16;
localparam integer LR_PS_RV = 19;
localparam integer LR_PS_RB = 20;
localparam integer LR_PS_RF_LSB = 21;
localparam integer LR_PS_RA_LSB = 37;
localparam integer LR_PS_LS_LSB = 59;
localparam integer LR_PS_LD_LSB = 67;
localparam integer LR_PS_CUT = 76;
localparam integer LR_PS_QN_LSB = 77;
localparam integer LR_PS_QB_LSB = 107;
localparam integer LR_PS_W = 137;

// reasons of a dropped PLOAM request
localparam [1:0] LR_AS_DROP_INVALID = 2'd0;
localparam [1:0] LR_AS_DROP_OFF = 2'd1;
localparam [1:0] LR_AS_DROP_ROOM = 2'd2;

// widths of the job sums and counters
localparam integer LR_AS_CL_W = 28;
localparam integer LR_AS_CNT_W = 16;
localparam integer LR_AS_Q_W = 30;
localparam integer LR_AS_PROD_W = 38;
localparam integer LR_AS_WSUM_W = 18;
localparam integer LR_AS_RSUM_W = 17;
localparam integer LR_AS_ASUM_W = 26;
localparam integer LR_AS_DS_W = 35;
localparam integer LR_AS_CT_W = 32;
localparam integer LR_AS_WS_W = 26;
localparam integer LR_AS_ND_W = 11;
localparam integer LR_AS_ER_W = 27;
localparam integer LR_AS_RA_W = 22;
localparam integer LR_AS_K_W = 17;
localparam integer LR_AS_OV_W = 20;

// per-ONU flags of a job, one bit each
localparam integer LR_AF_OPEN = 0;
localparam integer LR_AF_HOLD = 1;
localparam integer LR_AF_RSV = 2;
localparam integer LR_AF_MEM = 3;
localparam integer LR_AF_WANT = 4;
localparam integer LR_AF_RSV2 = 5;
localparam integer LR_AF_EVF = 6;
localparam integer LR_AF_W = 7;

// want RAM row
localparam integer LR_WR_WS2_LSB = 0;
localparam integer LR_WR_WS3_LSB = 26;
localparam integer LR_WR_WL2_LSB = 52;
localparam integer LR_WR_WL3_LSB = 78;
localparam integer LR_WR_ND2_LSB = 104;
localparam integer LR_WR_ND3_LSB = 115;
localparam integer LR_WR_PRF_LSB = 126;
localparam integer LR_WR_W = 128;

// round context of a job, from the port state and lr_asg_round to the pipeline
localparam integer LR_RD_E_LSB = 0;
localparam integer LR_RD_FL_LSB = 3;
localparam integer LR_RD_QNP_LSB = 10;
localparam integer LR_RD_QBP_LSB = 40;
localparam integer LR_RD_QN_LSB = 70;
localparam integer LR_RD_QB_LSB = 100;
localparam integer LR_RD_K_LSB = 130;
localparam integer LR_RD_F2 = 147;
localparam integer LR_RD_F3 = 148;
localparam integer LR_RD_W = 149;

// lap position of a job
localparam integer LR_LAP_LS_LSB = 0;
localparam integer LR_LAP_LD_LSB = 8;
localparam integer LR_LAP_W = 17;

// scan result, taken ONUs and what the cut ONU may still take
localparam integer LR_SCAN_NT_LSB = 0;
localparam integer LR_SCAN_CUT = 9;
localparam integer LR_SCAN_CUTO_LSB = 10;
localparam integer LR_SCAN_CW2_LSB = 18;
localparam integer LR_SCAN_CW3_LSB = 34;
localparam integer LR_SCAN_CD2_LSB = 50;
localparam integer LR_SCAN_CD3_LSB = 66;
localparam integer LR_SCAN_W = 82;

// kind of an entry decided in pass 2
localparam integer LR_AK_KIND_LSB = 0;
localparam integer LR_AK_LIM = 2;
localparam integer LR_AK_LZ = 3;
localparam integer LR_AK_DZ_LSB = 4;
localparam integer LR_AK_LC_LSB = 29;
localparam integer LR_AS_CLASS_W = 45;

// job sums of passes 2 and 3
localparam integer LR_SUM_KIND_LSB = 0;
localparam integer LR_SUM_W2_LSB = 0;
localparam integer LR_SUM_W3_LSB = 18;
localparam integer LR_SUM_DS_LSB = 36;
localparam integer LR_SUM_CT_LSB = 71;
localparam integer LR_SUM_LT2_LSB = 103;
localparam integer LR_SUM_PM_LSB = 129;
localparam integer LR_SUM_LT3_LSB = 137;
localparam integer LR_SUM_WM2_LSB = 163;
localparam integer LR_SUM_WM3_LSB = 181;
localparam integer LR_SUM_KIND_W = 199;
localparam integer LR_SUM_LAP_LSB = 199;
localparam integer LR_SUM_UW_LSB = 199;
localparam integer LR_SUM_UL_LSB = 225;
localparam integer LR_SUM_UO_LSB = 251;
localparam integer LR_SUM_NDL_LSB = 268;
localparam integer LR_SUM_NBL_LSB = 279;
localparam integer LR_SUM_CC = 290;
localparam integer LR_SUM_OV_LSB = 291;
localparam integer LR_SUM_ER_LSB = 311;
localparam integer LR_SUM_LAP_W = 139;
localparam integer LR_SUMS_W = 338;

// Linarite-DBA shared sizes and formats
//
// Included inside module bodies. Record and descriptor formats have fixed
// field widths whatever the build size, so reduced builds exchange the same
// words as the full one.

// frame and word units
localparam integer LR_FRAME_WORDS = 38880;
localparam integer LR_EIGHTH_WORDS = 4860;
localparam integer LR_WORD_W = 16;
localparam integer LR_OCC_W = 24;
localparam integer LR_FNUM_W = 16;
localparam integer LR_FTAG_W = 4;

// index field widths
localparam integer LR_ALLOC_W = 10;
localparam integer LR_ONU_W = 8;
localparam integer LR_PROF_W = 2;
localparam integer LR_NPROF = 4;
localparam integer LR_SPREAD_W = 2;
localparam integer LR_CLASS_W = 2;
localparam integer LR_WEIGHT_W = 8;
localparam integer LR_POLL_W = 8;
localparam integer LR_DBA_W = 4;
localparam integer LR_DTAG_W = 4;
localparam integer LR_GIDX_W = 9;
localparam integer LR_GCNT_W = 10;
localparam integer LR_PORT_W = 2;
localparam integer LR_MAX_PORTS = 4;

// allocation classes
localparam [1:0] LR_CLASS_FIXED = 2'd0;
localparam [1:0] LR_CLASS_ASSURED = 2'd1;
localparam [1:0] LR_CLASS_NONASSURED = 2'd2;
localparam [1:0] LR_CLASS_BESTEFFORT = 2'd3;

// spread codes of low-latency fixed grants
localparam [1:0] LR_SPREAD_NONE = 2'd0;
localparam [1:0] LR_SPREAD_2 = 2'd1;
localparam [1:0] LR_SPREAD_4 = 2'd2;
localparam [1:0] LR_SPREAD_8 = 2'd3;

// configuration entry, three 32-bit columns
localparam integer LR_CFG_COLS = 3;
localparam integer LR_CFG_W = 96;
localparam integer LR_CFG_VALID = 0;
localparam integer LR_CFG_CLASS_LSB = 1;
localparam integer LR_CFG_TM = 3;
localparam integer LR_CFG_ONU_LSB = 4;
localparam integer LR_CFG_PROF_LSB = 12;
localparam integer LR_CFG_SPREAD_LSB = 14;
localparam integer LR_CFG_WEIGHT_LSB = 16;
localparam integer LR_CFG_POLL_LSB = 24;
localparam integer LR_CFG_FIXED_LSB = 32;
localparam integer LR_CFG_ASSURED_LSB = 48;
localparam integer LR_CFG_MAX_LSB = 64;
localparam integer LR_CFG_RSVD_LSB = 80;

// port configuration, one copy per bank
localparam integer LR_PCFG_CAP_LSB = 0;
localparam integer LR_PCFG_DBA_LSB = 16;
localparam integer LR_PCFG_PROF_LSB = 20;
localparam integer LR_PCFG_PROF_W = 24;
localparam integer LR_PCFG_AGING_LSB = 116;
localparam integer LR_PCFG_HOLD_LSB = 132;
localparam integer LR_PCFG_ALARM_LSB = 140;
localparam integer LR_PCFG_EVEN_LSB = 148;
localparam integer LR_PCFG_TMSIZE_LSB = 164;
localparam integer LR_PCFG_TMPER_LSB = 180;
localparam integer LR_PCFG_TMHIGH_LSB = 184;
localparam integer LR_PCFG_CLUSTER_LSB = 192;
localparam integer LR_PCFG_W = 320;

// job row of the configuration, read at the job start
localparam integer LR_JC_CAP_LSB = 0;
localparam integer LR_JC_DBA_LSB = 16;
localparam integer LR_JC_OH_LSB = 20;
localparam integer LR_JC_OH_W = 8;
localparam integer LR_JC_CLUSTER_LSB = 52;
localparam integer LR_JC_CLUSTER_W = 13;
localparam integer LR_JC_W = 156;

// replay fields of one port and bank, lead and overhead per profile
localparam integer LR_RPC_PROF_W = 16;
localparam integer LR_RPC_LEAD_LSB = 0;
localparam integer LR_RPC_OH_LSB = 8;
localparam integer LR_RPC_TMHIGH_LSB = 64;
localparam integer LR_RPC_W = 72;

// active-bank fields of the shared pipelines, per port
localparam integer LR_RPTC_AGING_LSB = 0;
localparam integer LR_RPTC_HOLD_LSB = 16;
localparam integer LR_RPTC_W = 24;
localparam integer LR_TMP_SIZE_LSB = 0;
localparam integer LR_TMP_PER_LSB = 16;
localparam integer LR_TMP_W = 20;

// burst profile fields inside LR_PCFG_PROF_W
localparam integer LR_PROF_GUARD_LSB = 0;
localparam integer LR_PROF_PRE_LSB = 8;
localparam integer LR_PROF_DELIM_LSB = 16;

// grant descriptor at the framer port
localparam integer LR_GD_W = 47;
localparam integer LR_GD_ALLOC_LSB = 0;
localparam integer LR_GD_START_LSB = 10;
localparam integer LR_GD_SIZE_LSB = 26;
localparam integer LR_GD_PROF_LSB = 42;
localparam integer LR_GD_RREQ = 44;
localparam integer LR_GD_PLOAM = 45;
localparam integer LR_GD_EOM = 46;

// status record from the upstream framer
localparam integer LR_ST_W = 57;
localparam integer LR_ST_KIND = 0;
localparam integer LR_ST_FTAG_LSB = 53;
localparam integer LR_ST_ALLOC_LSB = 1;
localparam integer LR_ST_USED_LSB = 11;
localparam integer LR_ST_RPRES = 27;
localparam integer LR_ST_OCC_LSB = 28;
localparam integer LR_ST_CORRUPT = 52;
localparam integer LR_ST_ONU_LSB = 1;
localparam integer LR_ST_BSTART_LSB = 9;
localparam integer LR_ST_VERDICT_LSB = 25;
localparam [0:0] LR_ST_KIND_ALLOC = 1'b0;
localparam [0:0] LR_ST_KIND_BURST = 1'b1;
localparam [1:0] LR_VERDICT_RECEIVED = 2'd0;
localparam [1:0] LR_VERDICT_MISSING = 2'd1;
localparam [1:0] LR_VERDICT_ROGUE = 2'd2;

// timeline event
localparam integer LR_TL_W = 31;
localparam integer LR_TL_TYPE = 0;
localparam integer LR_TL_STAMP_LSB = 1;
localparam integer LR_TL_ONU_LSB = 17;
localparam integer LR_TL_PROF_LSB = 25;
localparam integer LR_TL_FTAG_LSB = 27;
localparam [0:0] LR_TL_RESET = 1'b0;
localparam [0:0] LR_TL_ENABLE = 1'b1;

// map region entry, written by lr_bpl and read by lr_map
localparam integer LR_ME_W = 55;
localparam integer LR_ME_ALLOC_LSB = 0;
localparam integer LR_ME_START_LSB = 10;
localparam integer LR_ME_SIZE_LSB = 26;
localparam integer LR_ME_PROF_LSB = 42;
localparam integer LR_ME_RREQ = 44;
localparam integer LR_ME_PLOAM = 45;
localparam integer LR_ME_ONU_LSB = 46;
localparam integer LR_ME_WINDOW = 54;

// replayed descriptor, a map entry with its frame tag, a last flag and the
// configuration bank that built the map
localparam integer LR_RP_W = 61;
localparam integer LR_RP_FTAG_LSB = 55;
localparam integer LR_RP_LAST = 59;
localparam integer LR_RP_BANK = 60;

// grant record from lr_asg to lr_bpl, regular and anchored words of one allocation
localparam integer LR_GR_W = 57;
localparam integer LR_GR_ALLOC_LSB = 0;
localparam integer LR_GR_ONU_LSB = 10;
localparam integer LR_GR_PROF_LSB = 18;
localparam integer LR_GR_SIZE_LSB = 20;
localparam integer LR_GR_ANCHOR_LSB = 36;
localparam integer LR_GR_SPREAD_LSB = 52;
localparam integer LR_GR_RREQ = 54;
localparam integer LR_GR_PLOAM = 55;
localparam integer LR_GR_WINDOW = 56;

// quiet windows and PLOAM grants
localparam integer LR_PLOAM_WORDS = 12;
localparam integer LR_QW_MAX = 2;
localparam integer LR_QWE_W = 43;
localparam integer LR_QWE_VALID = 0;
localparam integer LR_QWE_ALLOC_LSB = 1;
localparam integer LR_QWE_START_LSB = 11;
localparam integer LR_QWE_LEN_LSB = 27;
localparam integer LR_QF_W = 1;
localparam integer LR_QF_PLOAM = 0;

// job kinds
localparam [0:0] LR_JOB_MAP = 1'b0;
localparam [0:0] LR_JOB_FALLBACK = 1'b1;

// pass numbers
localparam [2:0] LR_PASS_IDLE = 3'd0;
localparam [2:0] LR_PASS_1 = 3'd1;
localparam [2:0] LR_PASS_2 = 3'd2;
localparam [2:0] LR_PASS_3 = 3'd3;
localparam [2:0] LR_PASS_4 = 3'd4;

// pass 1 table reads return this many cycles after the request
localparam integer LR_P1_LAT = 3;

// slice requesters of the configuration banks
localparam integer LR_CFG_NREQ = 3;
localparam integer LR_CFG_REQ_APB = 0;
localparam integer LR_CFG_REQ_SCAN = 1;
localparam integer LR_CFG_REQ_COPY = 2;

// slice requesters of the report table
localparam integer LR_RPT_NREQ = 3;
localparam integer LR_RPT_REQ_INGEST = 0;
localparam integer LR_RPT_REQ_GRANT = 1;
localparam integer LR_RPT_REQ_SWEEP = 2;

// unit register targets behind lr_csr
localparam integer LR_UR_NTGT = 3;
localparam integer LR_UR_QWN = 0;
localparam integer LR_UR_EVQ = 1;
localparam integer LR_UR_MON = 2;
localparam integer LR_UR_ADDR_W = 16;

// event sources into lr_evq, one event per port and source in a cycle
localparam integer LR_EVS_N = 6;
localparam integer LR_EVS_CSR = 0;
localparam integer LR_EVS_MAP = 1;
localparam integer LR_EVS_QWN = 2;
localparam integer LR_EVS_MON = 3;
localparam integer LR_EVS_ALARM = 4;
localparam integer LR_EVS_RPT = 5;

// event codes
localparam integer LR_EV_W = 32;
localparam [3:0] LR_EV_COMMIT_DONE = 4'd0;
localparam [3:0] LR_EV_COMMIT_REJECT = 4'd1;
localparam [3:0] LR_EV_FALLBACK = 4'd2;
localparam [3:0] LR_EV_QW_REJECT = 4'd3;
localparam [3:0] LR_EV_QW_DONE = 4'd4;
localparam [3:0] LR_EV_PLOAM_DONE = 4'd5;
localparam [3:0] LR_EV_MISSING = 4'd6;
localparam [3:0] LR_EV_ROGUE = 4'd7;
localparam [3:0] LR_EV_PROTOCOL = 4'd8;
localparam [3:0] LR_EV_ALARM = 4'd9;
localparam [3:0] LR_EV_INGEST_FULL = 4'd10;
localparam [3:0] LR_EV_PLOAM_DROPPED = 4'd11;
localparam integer LR_EV_CODE_LSB = 0;
localparam integer LR_EV_FTAG_LSB = 4;
localparam integer LR_EV_INDEX_LSB = 8;
localparam integer LR_EV_AUX_LSB = 18;

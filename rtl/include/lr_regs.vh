// Linarite-DBA register map
//
// Byte offsets on the APB4 bus. The C header sw/lr_regs.h is generated
// from this file by scripts/gen_regs_h.py and must be regenerated after
// every change here.

localparam integer LR_PADDR_W = 18;

// address windows
localparam [17:0] LR_WIN_REGS = 18'h00000;
localparam [17:0] LR_WIN_CFG_SHADOW = 18'h10000;
localparam [17:0] LR_WIN_CFG_ACTIVE = 18'h20000;
localparam [17:0] LR_WIN_COUNTERS = 18'h30000;
localparam integer LR_WIN_PORT_STRIDE = 16384;
localparam integer LR_WIN_ENTRY_STRIDE = 16;

// global registers
localparam [17:0] LR_REG_ID = 18'h00000;
localparam [17:0] LR_REG_VERSION = 18'h00004;
localparam [17:0] LR_REG_PARAMS = 18'h00008;
localparam [17:0] LR_REG_STATUS = 18'h0000C;
localparam [17:0] LR_REG_SCRATCH = 18'h00010;

// per-port register block
localparam [17:0] LR_PORT_BASE = 18'h01000;
localparam integer LR_PORT_STRIDE = 256;

// per-port offsets, shadowed through the commit
localparam [7:0] LR_P_CAPACITY = 8'h00;
localparam [7:0] LR_P_DBA_CYCLE = 8'h04;
localparam [7:0] LR_P_PROFILE0 = 8'h08;
localparam [7:0] LR_P_PROFILE1 = 8'h0C;
localparam [7:0] LR_P_PROFILE2 = 8'h10;
localparam [7:0] LR_P_PROFILE3 = 8'h14;
localparam [7:0] LR_P_AGING = 8'h18;
localparam [7:0] LR_P_HOLDOVER = 8'h1C;
localparam [7:0] LR_P_ALARM = 8'h20;
localparam [7:0] LR_P_EVENT_EN = 8'h24;
localparam [7:0] LR_P_TM_PROBE = 8'h28;
localparam [7:0] LR_P_TM_HIGH = 8'h2C;

// per-port offsets, direct
localparam [7:0] LR_P_COMMIT = 8'h40;
localparam [7:0] LR_P_COMMIT_STATUS = 8'h44;
localparam [7:0] LR_P_COMMIT_DETAIL = 8'h48;
localparam [7:0] LR_P_FRAME = 8'h4C;
localparam [7:0] LR_P_BANK = 8'h50;
localparam [7:0] LR_P_CLUSTER01 = 8'h54;
localparam [7:0] LR_P_CLUSTER23 = 8'h58;
localparam [7:0] LR_P_CLUSTER45 = 8'h5C;
localparam [7:0] LR_P_CLUSTER67 = 8'h60;
localparam [7:0] LR_P_QW_START = 8'h68;
localparam [7:0] LR_P_QW_LENGTH = 8'h6C;
localparam [7:0] LR_P_QW_PUSH = 8'h70;
localparam [7:0] LR_P_PLOAM_PUSH = 8'h74;
localparam [7:0] LR_P_REQ_STATUS = 8'h78;
localparam [7:0] LR_P_EVQ_DATA = 8'h80;
localparam [7:0] LR_P_EVQ_STATUS = 8'h84;
localparam [7:0] LR_P_EVQ_CTRL = 8'h88;
localparam [7:0] LR_P_ONU_EN0 = 8'hA0;
localparam integer LR_P_ONU_EN_WORDS = 8;

// per-port offsets answered by other units
localparam [7:0] LR_P_QWN_FIRST = 8'h68;
localparam [7:0] LR_P_QWN_LAST = 8'h7C;
localparam [7:0] LR_P_EVQ_FIRST = 8'h80;
localparam [7:0] LR_P_EVQ_LAST = 8'h8C;

// per-entry offsets in the configuration windows
localparam [3:0] LR_E_CTRL = 4'h0;
localparam [3:0] LR_E_RATES = 4'h4;
localparam [3:0] LR_E_MAX = 4'h8;

// per-entry offsets in the counter window
localparam [3:0] LR_E_GRANTED_LO = 4'h0;
localparam [3:0] LR_E_GRANTED_HI = 4'h4;
localparam [3:0] LR_E_USED_LO = 4'h8;
localparam [3:0] LR_E_USED_HI = 4'hC;

// register values
localparam [31:0] LR_ID_VALUE = 32'h4C52_4442;
localparam [31:0] LR_VERSION_VALUE = 32'h0001_0000;

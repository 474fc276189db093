// lr_tme local formats

// TM table entry
localparam integer LR_TME_E_W = 104;
localparam integer LR_TME_E_USED_LSB = 0;
localparam integer LR_TME_E_GNT_LSB = 16;
localparam integer LR_TME_E_SEQ_LSB = 32;
localparam integer LR_TME_E_AVGU_LSB = 48;
localparam integer LR_TME_E_AVGG_LSB = 68;
localparam integer LR_TME_E_EST_LSB = 88;
localparam integer LR_TME_SEQ_W = 16;
localparam integer LR_TME_AVG_W = 20;
localparam integer LR_TME_HIGH_W = 8;

// probe fields of the port configuration
localparam integer LR_TME_PER_W = 4;

// lr_evq local sizes and register fields

// queue of one port, one RAM row per cycle with records
localparam integer LR_EVQ_DEPTH = 16;
localparam integer LR_EVQ_ROW_W = 4;
localparam integer LR_EVQ_LEVEL_W = 5;
localparam integer LR_EVQ_COUNT_W = 3;

// EVQ_STATUS
localparam integer LR_EVQ_ST_LEVEL_LSB = 0;
localparam integer LR_EVQ_ST_OVF = 8;
localparam integer LR_EVQ_ST_PEND = 9;
localparam integer LR_EVQ_ST_IRQ = 10;

// EVQ_CTRL
localparam integer LR_EVQ_CTRL_IRQ_EN = 0;
localparam integer LR_EVQ_CTRL_OVF_CLR = 1;

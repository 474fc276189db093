// Register read multiplexer
module lr_csr_read #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256
) (
    read_group,
    reg_port,
    reg_word,
    glob_word,
    reg_wdata,
    reg_strb,
    init_done,
    pending,
    bank,
    scratch,
    row_rdata,
    status_words,
    detail_words,
    frame_words,
    onu_word,
    reg_value,
    merged
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_csr_defs.vh"

  localparam integer CLUSTERS_W = 8 * LR_CSR_CLUSTER_W;
  localparam [31:0] PARAMS_VALUE = (NPORT & 32'hF) | ((NALLOC & 32'hFFF) << 4) | ((NONU & 32'h1FF) << 16);

  // register words
  localparam [5:0] W_CAPACITY = LR_P_CAPACITY[7:2];
  localparam [5:0] W_DBA_CYCLE = LR_P_DBA_CYCLE[7:2];
  localparam [5:0] W_PROFILE0 = LR_P_PROFILE0[7:2];
  localparam [5:0] W_PROFILE1 = LR_P_PROFILE1[7:2];
  localparam [5:0] W_PROFILE2 = LR_P_PROFILE2[7:2];
  localparam [5:0] W_PROFILE3 = LR_P_PROFILE3[7:2];
  localparam [5:0] W_AGING = LR_P_AGING[7:2];
  localparam [5:0] W_HOLDOVER = LR_P_HOLDOVER[7:2];
  localparam [5:0] W_ALARM = LR_P_ALARM[7:2];
  localparam [5:0] W_EVENT_EN = LR_P_EVENT_EN[7:2];
  localparam [5:0] W_TM_PROBE = LR_P_TM_PROBE[7:2];
  localparam [5:0] W_TM_HIGH = LR_P_TM_HIGH[7:2];
  localparam [5:0] W_COMMIT_STATUS = LR_P_COMMIT_STATUS[7:2];
  localparam [5:0] W_COMMIT_DETAIL = LR_P_COMMIT_DETAIL[7:2];
  localparam [5:0] W_FRAME = LR_P_FRAME[7:2];
  localparam [5:0] W_BANK = LR_P_BANK[7:2];
  localparam [9:0] G_ID = LR_REG_ID[11:2];
  localparam [9:0] G_VERSION = LR_REG_VERSION[11:2];
  localparam [9:0] G_PARAMS = LR_REG_PARAMS[11:2];
  localparam [9:0] G_STATUS = LR_REG_STATUS[11:2];
  localparam [9:0] G_SCRATCH = LR_REG_SCRATCH[11:2];

  // registered address of the access
  input wire [2:0] read_group;
  input wire [LR_PORT_W-1:0] reg_port;
  input wire [5:0] reg_word;
  input wire [9:0] glob_word;
  input wire [31:0] reg_wdata;
  input wire [3:0] reg_strb;

  // register sources
  input wire init_done;
  input wire [NPORT-1:0] pending;
  input wire [NPORT-1:0] bank;
  input wire [31:0] scratch;
  input wire [LR_CSR_ROW_W-1:0] row_rdata;
  input wire [NPORT*6-1:0] status_words;
  input wire [NPORT*32-1:0] detail_words;
  input wire [NPORT*23-1:0] frame_words;
  input wire [31:0] onu_word;

  output reg [31:0] reg_value;
  output wire [31:0] merged;

  // select the addressed port with AND-OR gates
  reg bank_bit;
  reg [5:0] view_status;
  reg [31:0] view_detail;
  reg [22:0] view_frame;
  reg port_hot;
  integer vp;

  always @(*) begin
    bank_bit = 1'b0;
    view_status = 6'd0;
    view_detail = 32'd0;
    view_frame  = 23'd0;
    for (vp = 0; vp < NPORT; vp = vp + 1) begin
      port_hot = (reg_port == vp[LR_PORT_W-1:0]);
      bank_bit = bank_bit | (bank[vp] & port_hot);
      view_status = view_status | (status_words[vp*6+:6] & {6{port_hot}});
      view_detail = view_detail | (detail_words[vp*32+:32] & {32{port_hot}});
      view_frame  = view_frame | (frame_words[vp*23+:23] & {23{port_hot}});
    end
  end

  wire [31:0] cluster_value = cluster_pair(row_rdata[LR_CSR_ROW_CLUSTER_LSB+:CLUSTERS_W],
                                           reg_word[1:0] + 2'd3);
  reg [31:0] glob_value;
  reg [31:0] row_value;
  reg [31:0] state_value;

  always @(*) begin
    glob_value = 32'd0;
    case (glob_word)
      G_ID: glob_value = LR_ID_VALUE;
      G_VERSION: glob_value = LR_VERSION_VALUE;
      G_PARAMS: glob_value = PARAMS_VALUE;
      G_STATUS: begin
        glob_value[0] = init_done;
        glob_value[4+:NPORT] = pending;
        glob_value[8+:NPORT] = bank;
      end
      G_SCRATCH: glob_value = scratch;
      default: glob_value = 32'd0;
    endcase

    row_value = 32'd0;
    case (reg_word)
      W_CAPACITY: row_value[15:0] = row_rdata[LR_CSR_ROW_CAP_LSB+:16];
      W_DBA_CYCLE: row_value[3:0] = row_rdata[LR_CSR_ROW_DBA_LSB+:4];
      W_PROFILE0: row_value[23:0] = row_rdata[LR_CSR_ROW_PROF_LSB+:24];
      W_PROFILE1: row_value[23:0] = row_rdata[LR_CSR_ROW_PROF_LSB+24+:24];
      W_PROFILE2: row_value[23:0] = row_rdata[LR_CSR_ROW_PROF_LSB+48+:24];
      W_PROFILE3: row_value[23:0] = row_rdata[LR_CSR_ROW_PROF_LSB+72+:24];
      W_AGING: row_value[15:0] = row_rdata[LR_CSR_ROW_AGING_LSB+:16];
      W_HOLDOVER: row_value[7:0] = row_rdata[LR_CSR_ROW_HOLD_LSB+:8];
      W_ALARM: row_value[7:0] = row_rdata[LR_CSR_ROW_ALARM_LSB+:8];
      W_EVENT_EN: row_value[15:0] = row_rdata[LR_CSR_ROW_EVEN_LSB+:16];
      W_TM_PROBE: row_value[19:0] = row_rdata[LR_CSR_ROW_TMPROBE_LSB+:20];
      W_TM_HIGH: row_value[7:0] = row_rdata[LR_CSR_ROW_TMHIGH_LSB+:8];
      default: row_value = cluster_value;
    endcase

    state_value = 32'd0;
    case (reg_word)
      W_COMMIT_STATUS: state_value[5:0] = view_status;
      W_COMMIT_DETAIL: state_value = view_detail;
      W_FRAME: state_value[22:0] = view_frame;
      W_BANK: state_value[0] = bank_bit;
      default: state_value = 32'd0;
    endcase

    case (read_group)
      LR_CSR_RG_GLOBAL: reg_value = glob_value;
      LR_CSR_RG_ROW: reg_value = row_value;
      LR_CSR_RG_ONU: reg_value = onu_word;
      default: reg_value = state_value;
    endcase
  end

  // merge the byte lanes of a register write
  wire [31:0] reg_mask = {{8{reg_strb[3]}}, {8{reg_strb[2]}}, {8{reg_strb[1]}}, {8{reg_strb[0]}}};
  assign merged = (reg_value & ~reg_mask) | (reg_wdata & reg_mask);

  // two cluster lengths of a CLUSTER register
  function [31:0] cluster_pair;
    input [CLUSTERS_W-1:0] cluster;
    input [1:0] pair;
    integer i;
    begin
      cluster_pair = 32'd0;
      for (i = 0; i < 4; i = i + 1) begin
        if (pair == i[1:0]) begin
          cluster_pair[0+:LR_CSR_CLUSTER_W] = cluster[(2*i)*LR_CSR_CLUSTER_W+:LR_CSR_CLUSTER_W];
          cluster_pair[16+:LR_CSR_CLUSTER_W] = cluster[(2*i+1)*LR_CSR_CLUSTER_W+:LR_CSR_CLUSTER_W];
        end
      end
    end
  endfunction

endmodule

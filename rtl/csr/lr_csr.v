// Register file, shadow banks and commit
module lr_csr #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256
) (
    clk,
    rst_n,
    init_done,
    csr_init_done,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    fs,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_bank,
    asg_p1_index,
    csr_p1_cfg,
    cfg_req,
    cfg_gnt,
    arb_bank_use,
    map_bank_busy,
    bpl_done,
    bpl_done_port,
    bpl_done_kind,
    bpl_done_ok,
    csr_fbj_req,
    csr_bank,
    csr_flip,
    csr_frame_num,
    csr_dba_tag,
    csr_dba_first,
    csr_pcfg,
    csr_onu_en,
    csr_room_grants,
    csr_room_bursts,
    csr_ev_valid,
    csr_ev_data,
    csr_ur_req,
    csr_ur_write,
    csr_ur_port,
    csr_ur_addr,
    csr_ur_wdata,
    csr_ur_strb,
    qwn_ur_done,
    qwn_ur_rdata,
    qwn_ur_err,
    evq_ur_done,
    evq_ur_rdata,
    evq_ur_err,
    mon_ur_done,
    mon_ur_rdata,
    mon_ur_err
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_csr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  output wire csr_init_done;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LR_PADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire [NPORT-1:0] fs;

  // pass 1 reads, data LR_P1_LAT cycles after the request
  input wire asg_p1_rd;
  input wire [LR_PORT_W-1:0] asg_p1_port;
  input wire asg_p1_bank;
  input wire [LR_ALLOC_W-1:0] asg_p1_index;
  output wire [LR_CFG_W-1:0] csr_p1_cfg;

  // slice arbitration
  output wire [NPORT*LR_CFG_NREQ-1:0] cfg_req;
  input wire [NPORT*LR_CFG_NREQ-1:0] cfg_gnt;
  input wire [2*NPORT-1:0] arb_bank_use;
  input wire [2*NPORT-1:0] map_bank_busy;

  // fallback build completion
  input wire bpl_done;
  input wire [LR_PORT_W-1:0] bpl_done_port;
  input wire bpl_done_kind;
  input wire bpl_done_ok;
  output wire [NPORT-1:0] csr_fbj_req;

  // frame state and port configuration
  output wire [NPORT-1:0] csr_bank;
  output wire [NPORT-1:0] csr_flip;
  output wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;
  output wire [NPORT*LR_DTAG_W-1:0] csr_dba_tag;
  output wire [NPORT-1:0] csr_dba_first;
  output wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;
  output wire [NPORT*NONU-1:0] csr_onu_en;
  output wire [NPORT*LR_GCNT_W-1:0] csr_room_grants;
  output wire [NPORT*LR_GCNT_W-1:0] csr_room_bursts;

  // events
  output wire [NPORT-1:0] csr_ev_valid;
  output wire [NPORT*LR_EV_W-1:0] csr_ev_data;

  // unit register bus
  output wire [LR_UR_NTGT-1:0] csr_ur_req;
  output wire csr_ur_write;
  output wire [LR_PORT_W-1:0] csr_ur_port;
  output wire [LR_UR_ADDR_W-1:0] csr_ur_addr;
  output wire [31:0] csr_ur_wdata;
  output wire [3:0] csr_ur_strb;
  input wire qwn_ur_done;
  input wire [31:0] qwn_ur_rdata;
  input wire qwn_ur_err;
  input wire evq_ur_done;
  input wire [31:0] evq_ur_rdata;
  input wire evq_ur_err;
  input wire mon_ur_done;
  input wire [31:0] mon_ur_rdata;
  input wire mon_ur_err;

  localparam integer IDX_W = $clog2(NALLOC);
  localparam integer ONU_PAD = 32 * LR_P_ONU_EN_WORDS;
  localparam integer VIEW_W = LR_PCFG_CLUSTER_LSB;

  // readable fields of a port, selected by port before the word
  localparam integer F_PENDING = VIEW_W;
  localparam integer F_PHASE = F_PENDING + 1;
  localparam integer F_RESULT = F_PHASE + 3;
  localparam integer F_BANK = F_RESULT + 2;
  localparam integer F_FRAME = F_BANK + 1;
  localparam integer F_DETAIL = F_FRAME + LR_FNUM_W + LR_DTAG_W + 3;
  localparam integer F_CLUSTER = F_DETAIL + 4 + LR_ALLOC_W + LR_WORD_W;
  localparam integer F_ONU = F_CLUSTER + 8 * LR_WORD_W;
  localparam integer FIELDS_W = F_ONU + 32;

  // commit states, PHASE shows COPY_WAIT and COPY alike
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_QUEUED = 3'd1;
  localparam [2:0] CS_SCAN = 3'd2;
  localparam [2:0] CS_BUILD = 3'd3;
  localparam [2:0] CS_FLIP = 3'd4;
  localparam [2:0] CS_COPY_WAIT = 3'd5;
  localparam [2:0] CS_COPY = 3'd6;

  // APB states
  localparam [2:0] AS_IDLE = 3'd0;
  localparam [2:0] AS_DONE = 3'd1;
  localparam [2:0] AS_WAIT = 3'd2;
  localparam [2:0] AS_READ = 3'd3;
  localparam [2:0] AS_UNIT = 3'd4;

  // per-port register words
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
  localparam [5:0] W_COMMIT = LR_P_COMMIT[7:2];
  localparam [5:0] W_COMMIT_STATUS = LR_P_COMMIT_STATUS[7:2];
  localparam [5:0] W_COMMIT_DETAIL = LR_P_COMMIT_DETAIL[7:2];
  localparam [5:0] W_FRAME = LR_P_FRAME[7:2];
  localparam [5:0] W_BANK = LR_P_BANK[7:2];
  localparam [5:0] W_CLUSTER01 = LR_P_CLUSTER01[7:2];
  localparam [5:0] W_CLUSTER23 = LR_P_CLUSTER23[7:2];
  localparam [5:0] W_CLUSTER45 = LR_P_CLUSTER45[7:2];
  localparam [5:0] W_CLUSTER67 = LR_P_CLUSTER67[7:2];
  localparam [5:0] W_QWN_FIRST = LR_P_QWN_FIRST[7:2];
  localparam [5:0] W_QWN_LAST = LR_P_QWN_LAST[7:2];
  localparam [5:0] W_EVQ_FIRST = LR_P_EVQ_FIRST[7:2];
  localparam [5:0] W_EVQ_LAST = LR_P_EVQ_LAST[7:2];
  localparam [5:0] W_ONU_EN0 = LR_P_ONU_EN0[7:2];
  localparam [5:0] W_ONU_EN7 = W_ONU_EN0 + 6'd7;

  // global register words
  localparam [9:0] G_ID = LR_REG_ID[11:2];
  localparam [9:0] G_VERSION = LR_REG_VERSION[11:2];
  localparam [9:0] G_PARAMS = LR_REG_PARAMS[11:2];
  localparam [9:0] G_STATUS = LR_REG_STATUS[11:2];
  localparam [9:0] G_SCRATCH = LR_REG_SCRATCH[11:2];

  localparam [31:0] PARAMS_VALUE = (NPORT & 32'hF) | ((NALLOC & 32'hFFF) << 4) | ((NONU & 32'h1FF) << 16);
  localparam integer CLUSTERS_W = 8 * LR_CSR_CLUSTER_W;
  localparam [2*LR_GCNT_W-1:0] ROOM_RESET = {
    LR_CSR_MAX_BURSTS[LR_GCNT_W-1:0], LR_CSR_MAX_GRANTS[LR_GCNT_W-1:0]
  };
  localparam [VIEW_W-1:0] PCFG_RESET = {
    {(VIEW_W - LR_PCFG_DBA_LSB - 4) {1'b0}}, 4'd1, {LR_PCFG_DBA_LSB{1'b0}}
  };

  // initialization sweep
  reg init_active_q;
  reg [IDX_W-1:0] init_addr_q;
  reg init_done_q;

  // APB state
  reg [2:0] apb_state_q;
  reg pready_q;
  reg pslverr_q;
  reg [31:0] prdata_q;
  reg reg_write_q;
  reg glob_write_q;
  reg commit_write_q;
  reg [LR_PORT_W-1:0] reg_port_q;
  reg [5:0] reg_word_q;
  reg [31:0] reg_wdata_q;
  reg [LR_PORT_W-1:0] tbl_port_q;
  reg [IDX_W-1:0] tbl_index_q;
  reg [1:0] tbl_col_q;
  reg tbl_active_q;
  reg tbl_write_q;
  reg apb_req_hold_q;
  reg [31:0] scratch_q;
  reg [LR_UR_NTGT-1:0] ur_target_q;
  reg [LR_UR_NTGT-1:0] ur_req_q;
  reg ur_issue_q;

  // admission scan
  reg scan_port_valid_q;
  reg [LR_PORT_W-1:0] scan_port_q;
  wire scan_req;
  wire scan_busy;
  wire [IDX_W-1:0] scan_index;
  wire scan_done;
  wire scan_ok;
  wire [3:0] scan_rule;
  wire [LR_ALLOC_W-1:0] scan_fail_index;
  wire [LR_WORD_W-1:0] scan_total;
  wire [8*LR_WORD_W-1:0] scan_cluster;
  wire [LR_GCNT_W-1:0] scan_room_grants;
  wire [LR_GCNT_W-1:0] scan_room_bursts;
  reg scan_start;
  reg [LR_PORT_W-1:0] scan_next_port;
  reg [LR_CFG_W-1:0] scan_rdata;
  reg [4*8-1:0] scan_overhead;
  reg [LR_WORD_W-1:0] scan_capacity;

  // pass 1 read pipeline
  reg [LR_PORT_W-1:0] p1_port_s1_q;
  reg [LR_CFG_W-1:0] p1_cfg_s2_q;
  reg [LR_CFG_W-1:0] p1_cfg_s3_q;

  // per-port views
  wire [NPORT-1:0] pending;
  wire [NPORT-1:0] copy_phase;
  wire [NPORT-1:0] queued;
  wire [NPORT*FIELDS_W-1:0] port_fields;
  wire [NPORT*VIEW_W-1:0] port_view;
  wire [NPORT*LR_CFG_W-1:0] slice_rdata;
  wire [NPORT-1:0] p1_hit;
  wire [NPORT-1:0] apb_hit;
  wire [NPORT-1:0] scan_hit;
  wire [NPORT-1:0] copy_hit;
  wire [NPORT-1:0] copy_req;
  wire [LR_MAX_PORTS-1:0] pending_pad;
  wire [LR_MAX_PORTS-1:0] copy_phase_pad;
  wire [LR_MAX_PORTS-1:0] bank_pad;

  // clear every table after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_addr_q   <= {IDX_W{1'b0}};
      init_done_q   <= 1'b0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == NALLOC[IDX_W-1:0] - 1'b1) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign csr_init_done = init_done_q;

  // decode the setup phase
  wire apb_setup = psel && !penable && (apb_state_q == AS_IDLE);
  wire [1:0] apb_window = paddr[17:16];
  wire glob_hit = (apb_window == 2'd0) && (paddr[15:12] == 4'd0);
  wire port_hit = (apb_window == 2'd0) && (paddr[15:12] == 4'd1) && ({28'd0, paddr[11:8]} < NPORT);
  wire [9:0] glob_word = paddr[11:2];
  wire [LR_PORT_W-1:0] reg_port = paddr[8+:LR_PORT_W];
  wire [5:0] reg_word = paddr[7:2];
  wire [LR_PORT_W-1:0] tbl_port = paddr[14+:LR_PORT_W];
  wire [9:0] tbl_index = paddr[13:4];
  wire [1:0] tbl_col = paddr[3:2];
  wire tbl_window = (apb_window == 2'd1) || (apb_window == 2'd2);
  wire tbl_hit = tbl_window && ({30'd0, paddr[15:14]} < NPORT) && ({22'd0, tbl_index} < NALLOC);
  wire tbl_is_active = (apb_window == 2'd2);
  wire cnt_hit = (apb_window == 2'd3) && ({30'd0, paddr[15:14]} < NPORT) &&
      ({22'd0, tbl_index} < NALLOC);
  wire qwn_hit = port_hit && (reg_word >= W_QWN_FIRST) && (reg_word <= W_QWN_LAST);
  wire evq_hit = port_hit && (reg_word >= W_EVQ_FIRST) && (reg_word <= W_EVQ_LAST);
  wire [LR_UR_NTGT-1:0] unit_hit = unit_onehot(qwn_hit, evq_hit, cnt_hit);
  wire [31:0] strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // read the global registers
  reg [31:0] glob_rdata;
  reg glob_read_ok;

  always @(*) begin
    glob_rdata   = 32'd0;
    glob_read_ok = 1'b1;
    case (glob_word)
      G_ID: glob_rdata = LR_ID_VALUE;
      G_VERSION: glob_rdata = LR_VERSION_VALUE;
      G_PARAMS: glob_rdata = PARAMS_VALUE;
      G_STATUS: begin
        glob_rdata[0] = init_done;
        glob_rdata[4+:NPORT] = pending;
        glob_rdata[8+:NPORT] = csr_bank;
      end
      G_SCRATCH: glob_rdata = scratch_q;
      default: glob_read_ok = 1'b0;
    endcase
  end

  // classify a port register access
  reg port_read_ok;
  reg port_write_ok;
  reg port_shadowed;

  always @(*) begin
    port_read_ok  = 1'b1;
    port_write_ok = 1'b0;
    port_shadowed = 1'b0;
    if (reg_word <= W_TM_HIGH) begin
      port_write_ok = 1'b1;
      port_shadowed = 1'b1;
    end else if ((reg_word == W_COMMIT) || ((reg_word >= W_ONU_EN0) && (reg_word <= W_ONU_EN7))) begin
      port_write_ok = 1'b1;
    end else if (!((reg_word >= W_COMMIT_STATUS) && (reg_word <= W_CLUSTER67))) begin
      port_read_ok = 1'b0;
    end
  end

  // read the port registers
  reg [FIELDS_W-1:0] fields;
  reg [31:0] port_value;
  integer fp;

  always @(*) begin
    fields = port_fields[0+:FIELDS_W];
    for (fp = 1; fp < NPORT; fp = fp + 1) begin
      if (reg_port == fp[LR_PORT_W-1:0]) begin
        fields = port_fields[fp*FIELDS_W+:FIELDS_W];
      end
    end
  end

  always @(*) begin
    port_value = 32'd0;
    case (reg_word)
      W_CAPACITY: port_value[15:0] = fields[LR_PCFG_CAP_LSB+:16];
      W_DBA_CYCLE: port_value[3:0] = fields[LR_PCFG_DBA_LSB+:4];
      W_PROFILE0: port_value[23:0] = fields[LR_PCFG_PROF_LSB+:24];
      W_PROFILE1: port_value[23:0] = fields[LR_PCFG_PROF_LSB+24+:24];
      W_PROFILE2: port_value[23:0] = fields[LR_PCFG_PROF_LSB+48+:24];
      W_PROFILE3: port_value[23:0] = fields[LR_PCFG_PROF_LSB+72+:24];
      W_AGING: port_value[15:0] = fields[LR_PCFG_AGING_LSB+:16];
      W_HOLDOVER: port_value[7:0] = fields[LR_PCFG_HOLD_LSB+:8];
      W_ALARM: port_value[7:0] = fields[LR_PCFG_ALARM_LSB+:8];
      W_EVENT_EN: port_value[15:0] = fields[LR_PCFG_EVEN_LSB+:16];
      W_TM_PROBE: port_value[19:0] = {fields[LR_PCFG_TMPER_LSB+:4], fields[LR_PCFG_TMSIZE_LSB+:16]};
      W_TM_HIGH: port_value[7:0] = fields[LR_PCFG_TMHIGH_LSB+:8];
      W_COMMIT_STATUS: port_value[5:0] = fields[F_PENDING+:6];
      W_COMMIT_DETAIL:
      port_value = {fields[F_DETAIL+4+LR_ALLOC_W+:LR_WORD_W], 2'd0, fields[F_DETAIL+:4+LR_ALLOC_W]};
      W_FRAME: port_value[22:0] = fields[F_FRAME+:23];
      W_BANK: port_value[0] = fields[F_BANK];
      W_CLUSTER01: port_value = fields[F_CLUSTER+:32];
      W_CLUSTER23: port_value = fields[F_CLUSTER+32+:32];
      W_CLUSTER45: port_value = fields[F_CLUSTER+64+:32];
      W_CLUSTER67: port_value = fields[F_CLUSTER+96+:32];
      default: begin
        if ((reg_word >= W_ONU_EN0) && (reg_word <= W_ONU_EN7)) begin
          port_value = fields[F_ONU+:32];
        end
      end
    endcase
  end

  // merge the byte lanes of a register write
  wire [31:0] merged = (port_value & ~strobe_mask) | (pwdata & strobe_mask);

  wire port_pending = pending_pad[reg_port];
  wire commit_set = (reg_word == W_COMMIT) && pwdata[0] && pstrb[0];
  wire port_write_err = !port_write_ok || (port_shadowed && port_pending) ||
      (commit_set && port_pending);
  wire tbl_write_err = tbl_is_active || (tbl_col == 2'd3) || (pstrb != 4'hF) || pending_pad[tbl_port];
  wire tbl_access = tbl_hit && (tbl_col != 2'd3) && !(pwrite && tbl_write_err);

  // classify the whole access
  reg setup_err;
  reg [31:0] setup_rdata;

  always @(*) begin
    setup_err   = 1'b0;
    setup_rdata = 32'd0;
    if (glob_hit) begin
      setup_err   = pwrite ? (glob_word != G_SCRATCH) : !glob_read_ok;
      setup_rdata = glob_read_ok ? glob_rdata : 32'd0;
    end else if (qwn_hit || evq_hit || cnt_hit) begin
      setup_err = 1'b0;
    end else if (port_hit) begin
      setup_err   = pwrite ? port_write_err : !port_read_ok;
      setup_rdata = port_read_ok ? port_value : 32'd0;
    end else if (tbl_hit) begin
      setup_err = pwrite && tbl_write_err;
    end else begin
      setup_err = 1'b1;
    end
    if (setup_err || pwrite) begin
      setup_rdata = 32'd0;
    end
  end

  // table request, held until granted
  wire tbl_gate = init_done && (tbl_active_q || !copy_phase_pad[tbl_port_q]);
  wire apb_req = (apb_state_q == AS_WAIT) && (apb_req_hold_q || tbl_gate);
  wire apb_gnt = apb_req && cfg_gnt[tbl_port_q*LR_CFG_NREQ+LR_CFG_REQ_APB];
  wire apb_bank = (tbl_active_q || copy_phase_pad[tbl_port_q]) ? bank_pad[tbl_port_q] :
      !bank_pad[tbl_port_q];
  wire [31:0] apb_wdata = (tbl_col_q == 2'd2) ? {16'd0, pwdata[15:0]} : pwdata;
  wire [LR_CFG_W-1:0] apb_entry = port_entry(slice_rdata, tbl_port_q);

  // answer of the unit being served
  wire ur_done = |(ur_target_q & unit_onehot(qwn_ur_done, evq_ur_done, mon_ur_done));
  wire ur_err = |(ur_target_q & unit_onehot(qwn_ur_err, evq_ur_err, mon_ur_err));
  wire [31:0] ur_rdata = ({32{ur_target_q[LR_UR_QWN]}} & qwn_ur_rdata) |
      ({32{ur_target_q[LR_UR_EVQ]}} & evq_ur_rdata) | ({32{ur_target_q[LR_UR_MON]}} & mon_ur_rdata);
  wire ur_gate = init_done || !ur_target_q[LR_UR_MON];

  // run the APB access phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= AS_IDLE;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= 32'd0;
      reg_write_q <= 1'b0;
      glob_write_q <= 1'b0;
      commit_write_q <= 1'b0;
      reg_port_q <= {LR_PORT_W{1'b0}};
      reg_word_q <= 6'd0;
      reg_wdata_q <= 32'd0;
      tbl_port_q <= {LR_PORT_W{1'b0}};
      tbl_index_q <= {IDX_W{1'b0}};
      tbl_col_q <= 2'd0;
      tbl_active_q <= 1'b0;
      tbl_write_q <= 1'b0;
      apb_req_hold_q <= 1'b0;
      ur_target_q <= {LR_UR_NTGT{1'b0}};
      ur_req_q <= {LR_UR_NTGT{1'b0}};
      ur_issue_q <= 1'b0;
    end else begin
      ur_req_q <= {LR_UR_NTGT{1'b0}};
      case (apb_state_q)
        AS_IDLE: begin
          if (apb_setup) begin
            reg_port_q <= reg_port;
            reg_word_q <= reg_word;
            reg_wdata_q <= glob_hit ? ((scratch_q & ~strobe_mask) | (pwdata & strobe_mask)) : merged;
            glob_write_q <= pwrite && !setup_err && glob_hit;
            reg_write_q <= pwrite && !setup_err && port_hit && (unit_hit == {LR_UR_NTGT{1'b0}});
            commit_write_q <= pwrite && !setup_err && port_hit && commit_set;
            tbl_port_q <= tbl_port;
            tbl_index_q <= tbl_index[IDX_W-1:0];
            tbl_col_q <= tbl_col;
            tbl_active_q <= tbl_is_active;
            tbl_write_q <= pwrite;
            ur_target_q <= unit_hit;
            ur_issue_q <= (unit_hit != {LR_UR_NTGT{1'b0}});
            if (unit_hit != {LR_UR_NTGT{1'b0}}) begin
              apb_state_q <= AS_UNIT;
            end else if (!setup_err && tbl_access) begin
              apb_state_q <= AS_WAIT;
            end else begin
              apb_state_q <= AS_DONE;
              pready_q <= 1'b1;
              pslverr_q <= setup_err;
              prdata_q <= setup_rdata;
            end
          end
        end
        AS_WAIT: begin
          apb_req_hold_q <= apb_req && !apb_gnt;
          if (apb_gnt) begin
            if (tbl_write_q) begin
              apb_state_q <= AS_DONE;
              pready_q <= 1'b1;
            end else begin
              apb_state_q <= AS_READ;
            end
          end
        end
        AS_READ: begin
          apb_state_q <= AS_DONE;
          pready_q <= 1'b1;
          prdata_q <= apb_entry[tbl_col_q*32+:32];
        end
        AS_UNIT: begin
          if (ur_issue_q && ur_gate) begin
            ur_req_q   <= ur_target_q;
            ur_issue_q <= 1'b0;
          end
          if (ur_done) begin
            apb_state_q <= AS_DONE;
            pready_q <= 1'b1;
            pslverr_q <= ur_err;
            prdata_q <= (ur_err || tbl_write_q) ? 32'd0 : ur_rdata;
          end
        end
        default: begin
          apb_state_q <= AS_IDLE;
          pready_q <= 1'b0;
          pslverr_q <= 1'b0;
          prdata_q <= 32'd0;
          glob_write_q <= 1'b0;
          reg_write_q <= 1'b0;
          commit_write_q <= 1'b0;
          ur_target_q <= {LR_UR_NTGT{1'b0}};
        end
      endcase
    end
  end

  // address bits 1:0 and PPROT are not used, nor index bits above a small table
  wire unused_inputs = &{1'b0, paddr[1:0], pprot, asg_p1_index};

  // Check the range of a shadowed write in its access cycle, from the merged
  // value, to keep the check out of the read path of the setup cycle.
  wire [9:0] profile_sum = {2'd0, reg_wdata_q[7:0]} + {2'd0, reg_wdata_q[15:8]} +
      {2'd0, reg_wdata_q[23:16]};
  reg value_bad;

  always @(*) begin
    value_bad = 1'b0;
    case (reg_word_q)
      W_CAPACITY: value_bad = reg_wdata_q[15:0] > LR_CSR_MAX_CAPACITY;
      W_DBA_CYCLE: value_bad = (reg_wdata_q[3:0] == 4'd0) || (reg_wdata_q[3:0] > LR_CSR_MAX_DBA);
      W_PROFILE0, W_PROFILE1, W_PROFILE2, W_PROFILE3: value_bad = profile_sum > 10'd255;
      default: value_bad = 1'b0;
    endcase
  end

  wire value_err = (apb_state_q == AS_DONE) && reg_write_q && value_bad;

  assign pready = pready_q;
  assign pslverr = pslverr_q || value_err;
  assign prdata = prdata_q;

  // The master holds address, data and strobes until PREADY, so the unit bus
  // takes them straight from the APB inputs.
  assign csr_ur_req = ur_req_q;
  assign csr_ur_write = pwrite;
  assign csr_ur_port = ur_target_q[LR_UR_MON] ? paddr[14+:LR_PORT_W] : paddr[8+:LR_PORT_W];
  assign csr_ur_addr = paddr[LR_UR_ADDR_W-1:0];
  assign csr_ur_wdata = pwdata;
  assign csr_ur_strb = pstrb;

  wire write_fire = (apb_state_q == AS_DONE) && reg_write_q && !value_bad;

  // write the scratch register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= 32'd0;
    end else if ((apb_state_q == AS_DONE) && glob_write_q) begin
      scratch_q <= reg_wdata_q;
    end
  end

  // start the scan of the lowest queued port
  integer q;

  always @(*) begin
    scan_next_port = {LR_PORT_W{1'b0}};
    for (q = NPORT - 1; q >= 0; q = q - 1) begin
      if (queued[q]) begin
        scan_next_port = q[LR_PORT_W-1:0];
      end
    end
    scan_start = (queued != {NPORT{1'b0}}) && !scan_busy && !scan_port_valid_q && init_done;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_port_valid_q <= 1'b0;
      scan_port_q <= {LR_PORT_W{1'b0}};
    end else if (scan_start) begin
      scan_port_valid_q <= 1'b1;
      scan_port_q <= scan_next_port;
    end else if (scan_done) begin
      scan_port_valid_q <= 1'b0;
    end
  end

  // Feed the scan with the register view of its port, which is the shadow
  // copy because a queued or scanning port is not in the copy phase.
  wire [VIEW_W-1:0] next_view = port_select_view(port_view, scan_next_port);
  integer s;
  integer sp;

  always @(*) begin
    scan_overhead = 32'd0;
    scan_capacity = port_view[LR_PCFG_CAP_LSB+:LR_WORD_W];
    for (sp = 1; sp < NPORT; sp = sp + 1) begin
      if (scan_port_q == sp[LR_PORT_W-1:0]) begin
        scan_capacity = port_view[sp*VIEW_W+LR_PCFG_CAP_LSB+:LR_WORD_W];
      end
    end
    scan_rdata = port_entry(slice_rdata, scan_port_q);
    for (s = 0; s < 4; s = s + 1) begin
      scan_overhead[s*8+:8] = profile_overhead(
          next_view[LR_PCFG_PROF_LSB+s*LR_PCFG_PROF_W+:LR_PCFG_PROF_W]);
    end
  end

  function [7:0] profile_overhead;
    input [LR_PCFG_PROF_W-1:0] profile;
    begin
      profile_overhead = profile[LR_PROF_GUARD_LSB+:8] + profile[LR_PROF_PRE_LSB+:8] +
          profile[LR_PROF_DELIM_LSB+:8];
    end
  endfunction

  lr_csr_scan #(
      .NALLOC(NALLOC),
      .NONU  (NONU)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .scan_start(scan_start),
      .scan_overhead(scan_overhead),
      .scan_capacity(scan_capacity),
      .scan_req(scan_req),
      .scan_gnt(cfg_gnt[scan_port_q*LR_CFG_NREQ+LR_CFG_REQ_SCAN]),
      .scan_index(scan_index),
      .scan_rdata(scan_rdata),
      .scan_busy(scan_busy),
      .scan_done(scan_done),
      .scan_ok(scan_ok),
      .scan_rule(scan_rule),
      .scan_fail_index(scan_fail_index),
      .scan_total(scan_total),
      .scan_cluster(scan_cluster),
      .scan_room_grants(scan_room_grants),
      .scan_room_bursts(scan_room_bursts)
  );

  // place a shadowed register write in the port configuration
  wire [VIEW_W-1:0] shadow_mask = shadow_place(24'hFF_FFFF, reg_word_q);
  wire [VIEW_W-1:0] shadow_value = shadow_place(reg_wdata_q[23:0], reg_word_q);

  // register pass 1 data twice after the RAM
  wire [LR_CFG_W-1:0] p1_entry = port_entry(slice_rdata, p1_port_s1_q);

  always @(posedge clk) begin
    p1_port_s1_q <= asg_p1_port;
    p1_cfg_s2_q  <= p1_entry;
    p1_cfg_s3_q  <= p1_cfg_s2_q;
  end

  assign csr_p1_cfg = p1_cfg_s3_q;

  genvar p;
  genvar b;
  generate
    // pad the per-port flags to the port field of an address
    for (p = NPORT; p < LR_MAX_PORTS; p = p + 1) begin : g_pad
      assign pending_pad[p] = 1'b0;
      assign copy_phase_pad[p] = 1'b0;
      assign bank_pad[p] = 1'b0;
    end

    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      reg [2:0] state_q;
      reg bank_q;
      reg flip_q;
      reg started_q;
      reg [LR_FNUM_W-1:0] frame_q;
      reg [2:0] index_q;
      reg [LR_DTAG_W-1:0] tag_q;
      reg first_q;
      reg [VIEW_W-1:0] pcfg0_q;
      reg [VIEW_W-1:0] pcfg1_q;
      reg [CLUSTERS_W-1:0] cluster0_q;
      reg [CLUSTERS_W-1:0] cluster1_q;
      reg [2*LR_GCNT_W-1:0] room0_q;
      reg [2*LR_GCNT_W-1:0] room1_q;
      reg [NONU-1:0] onu_en_q;
      reg [1:0] result_q;
      reg [3:0] rule_q;
      reg [LR_ALLOC_W-1:0] fail_index_q;
      reg [LR_WORD_W-1:0] total_q;
      reg fbj_q;
      reg ev_valid_q;
      reg ev_reject_q;
      wire copy_done;

      wire [LR_DBA_W-1:0] dba_length = bank_q ? pcfg1_q[LR_PCFG_DBA_LSB+:LR_DBA_W] :
          pcfg0_q[LR_PCFG_DBA_LSB+:LR_DBA_W];
      wire view_bank = copy_phase[p] ? bank_q : !bank_q;
      wire [VIEW_W-1:0] view = view_bank ? pcfg1_q : pcfg0_q;
      wire boundary = !started_q || (({1'b0, index_q} + 4'd1) >= dba_length);
      wire flip_now = fs[p] && boundary && (state_q == CS_FLIP);
      wire port_write = write_fire && (reg_port_q == p);
      wire scan_mine = scan_done && (scan_port_q == p);
      wire build_done = bpl_done && (bpl_done_port == p) && (bpl_done_kind == LR_JOB_FALLBACK);
      // Copy once no job holds the old bank and no map built from it waits
      // for emission or replay, because a replay reads its own bank.
      wire copy_start = (state_q == CS_COPY_WAIT) && !arb_bank_use[p*2+(bank_q?0 : 1)] &&
          !map_bank_busy[p*2+(bank_q?0 : 1)];
      wire [ONU_PAD-1:0] onu_padded = {{(ONU_PAD - NONU) {1'b0}}, onu_en_q};
      reg [31:0] onu_word;
      integer ow;

      assign pending[p] = (state_q != CS_IDLE);
      assign queued[p] = (state_q == CS_QUEUED);
      assign copy_phase[p] = (state_q == CS_COPY_WAIT) || (state_q == CS_COPY);
      assign port_view[p*VIEW_W+:VIEW_W] = view;

      // count frames and DBA cycles, flip at a boundary
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_q <= 1'b0;
          flip_q <= 1'b0;
          started_q <= 1'b0;
          frame_q <= {LR_FNUM_W{1'b0}};
          index_q <= 3'd0;
          tag_q <= {LR_DTAG_W{1'b0}};
          first_q <= 1'b0;
        end else begin
          flip_q <= flip_now;
          if (fs[p]) begin
            started_q <= 1'b1;
            frame_q   <= frame_q + 1'b1;
            first_q   <= boundary;
            if (boundary) begin
              index_q <= 3'd0;
              tag_q   <= tag_q + 1'b1;
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
          if (flip_now) begin
            bank_q <= !bank_q;
          end
        end
      end

      // step the commit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= CS_IDLE;
          result_q <= LR_CSR_RESULT_NONE;
          rule_q <= LR_CSR_RULE_NONE;
          fail_index_q <= {LR_ALLOC_W{1'b0}};
          total_q <= {LR_WORD_W{1'b0}};
          fbj_q <= 1'b0;
          ev_valid_q <= 1'b0;
          ev_reject_q <= 1'b0;
        end else begin
          fbj_q <= 1'b0;
          ev_valid_q <= 1'b0;
          case (state_q)
            CS_IDLE: begin
              if (commit_write_q && port_write) begin
                state_q  <= CS_QUEUED;
                result_q <= LR_CSR_RESULT_NONE;
              end
            end
            CS_QUEUED: begin
              if (scan_start && (scan_next_port == p)) begin
                state_q <= CS_SCAN;
              end
            end
            CS_SCAN: begin
              if (scan_mine) begin
                rule_q <= scan_rule;
                fail_index_q <= scan_fail_index;
                total_q <= scan_total;
                if (scan_ok) begin
                  state_q <= CS_BUILD;
                  result_q <= LR_CSR_RESULT_ADMITTED;
                  fbj_q <= 1'b1;
                end else begin
                  state_q <= CS_IDLE;
                  result_q <= LR_CSR_RESULT_REJECTED;
                  ev_valid_q <= 1'b1;
                  ev_reject_q <= 1'b1;
                end
              end
            end
            CS_BUILD: begin
              if (build_done) begin
                if (bpl_done_ok) begin
                  state_q <= CS_FLIP;
                end else begin
                  fbj_q <= 1'b1;
                end
              end
            end
            CS_FLIP: begin
              if (flip_now) begin
                state_q <= CS_COPY_WAIT;
                ev_valid_q <= 1'b1;
                ev_reject_q <= 1'b0;
              end
            end
            CS_COPY_WAIT: begin
              if (copy_start) begin
                state_q <= CS_COPY;
              end
            end
            default: begin
              if (copy_done) begin
                state_q <= CS_IDLE;
              end
            end
          endcase
        end
      end

      // Hold the port configuration in both banks. The copy and a register
      // write only load the shadow bank, the copy taking every bit.
      wire [VIEW_W-1:0] shadow_load = {VIEW_W{copy_start}} | ({VIEW_W{port_write}} & shadow_mask);
      integer pbit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pcfg0_q <= PCFG_RESET;
          pcfg1_q <= PCFG_RESET;
        end else begin
          for (pbit = 0; pbit < VIEW_W; pbit = pbit + 1) begin
            if (shadow_load[pbit] && bank_q) begin
              pcfg0_q[pbit] <= copy_start ? pcfg1_q[pbit] : shadow_value[pbit];
            end
            if (shadow_load[pbit] && !bank_q) begin
              pcfg1_q[pbit] <= copy_start ? pcfg0_q[pbit] : shadow_value[pbit];
            end
          end
        end
      end

      // Keep only the cluster bits that an admitted table can use, so that
      // each length takes LR_CSR_CLUSTER_W flops per bank.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cluster0_q <= {CLUSTERS_W{1'b0}};
          cluster1_q <= {CLUSTERS_W{1'b0}};
        end else if (copy_start) begin
          if (bank_q) begin
            cluster0_q <= cluster1_q;
          end else begin
            cluster1_q <= cluster0_q;
          end
        end else if (scan_mine && scan_ok) begin
          if (bank_q) begin
            cluster0_q <= cluster_trim(scan_cluster);
          end else begin
            cluster1_q <= cluster_trim(scan_cluster);
          end
        end
      end

      // keep the room of each bank, descriptors in the low half
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          room0_q <= ROOM_RESET;
          room1_q <= ROOM_RESET;
        end else if (copy_start) begin
          if (bank_q) begin
            room0_q <= room1_q;
          end else begin
            room1_q <= room0_q;
          end
        end else if (scan_mine && scan_ok) begin
          if (bank_q) begin
            room0_q <= {scan_room_bursts, scan_room_grants};
          end else begin
            room1_q <= {scan_room_bursts, scan_room_grants};
          end
        end
      end

      // write the ONU enables, one word at a time
      integer onu;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          onu_en_q <= {NONU{1'b0}};
        end else begin
          for (onu = 0; onu < NONU; onu = onu + 1) begin
            if (port_write && (reg_word_q == W_ONU_EN0 + onu[10:5])) begin
              onu_en_q[onu] <= reg_wdata_q[onu&31];
            end
          end
        end
      end

      // select the addressed ONU enable word
      always @(*) begin
        onu_word = onu_padded[0+:32];
        for (ow = 1; ow < LR_P_ONU_EN_WORDS; ow = ow + 1) begin
          if (reg_word[2:0] == ow[2:0]) begin
            onu_word = onu_padded[ow*32+:32];
          end
        end
      end

      wire [2:0] status_phase = commit_phase(state_q);
      // Gather the readable fields of the port. ONU_EN0 is word 40, so the low
      // three bits of the word number select the ONU word.
      assign port_fields[p*FIELDS_W+:FIELDS_W] = {
        onu_word,
        cluster_expand(bank_q ? cluster1_q : cluster0_q),
        total_q,
        fail_index_q,
        rule_q,
        index_q,
        tag_q,
        frame_q,
        bank_q,
        result_q,
        status_phase,
        pending[p],
        view
      };

      // route the slice requests
      assign p1_hit[p] = asg_p1_rd && (asg_p1_port == p);
      assign apb_hit[p] = apb_gnt && (tbl_port_q == p);
      assign scan_hit[p] = scan_req && scan_port_valid_q && (scan_port_q == p) &&
          cfg_gnt[p*LR_CFG_NREQ+LR_CFG_REQ_SCAN];
      assign copy_hit[p] = copy_req[p] && cfg_gnt[p*LR_CFG_NREQ+LR_CFG_REQ_COPY];
      assign cfg_req[p*LR_CFG_NREQ+LR_CFG_REQ_APB] = apb_req && (tbl_port_q == p);
      assign cfg_req[p*LR_CFG_NREQ+LR_CFG_REQ_SCAN] = scan_req && scan_port_valid_q &&
          (scan_port_q == p);
      assign cfg_req[p*LR_CFG_NREQ+LR_CFG_REQ_COPY] = copy_req[p];

      lr_csr_slice #(
          .NALLOC(NALLOC)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .init_active(init_active_q),
          .init_addr(init_addr_q),
          .p1_rd(p1_hit[p]),
          .p1_bank(asg_p1_bank),
          .p1_index(asg_p1_index[IDX_W-1:0]),
          .apb_gnt(apb_hit[p]),
          .apb_bank(apb_bank),
          .apb_col(tbl_col_q),
          .apb_we(tbl_write_q),
          .apb_index(tbl_index_q),
          .apb_wdata(apb_wdata),
          .scan_gnt(scan_hit[p]),
          .scan_bank(!bank_q),
          .scan_index(scan_index),
          .copy_start(copy_start),
          .copy_src_bank(bank_q),
          .copy_gnt(copy_hit[p]),
          .copy_req(copy_req[p]),
          .copy_done(copy_done),
          .slice_rdata(slice_rdata[p*LR_CFG_W+:LR_CFG_W])
      );

      // drive the port outputs
      assign csr_bank[p] = bank_q;
      assign pending_pad[p] = pending[p];
      assign copy_phase_pad[p] = copy_phase[p];
      assign bank_pad[p] = bank_q;
      assign csr_flip[p] = flip_q;
      assign csr_frame_num[p*LR_FNUM_W+:LR_FNUM_W] = frame_q;
      assign csr_dba_tag[p*LR_DTAG_W+:LR_DTAG_W] = tag_q;
      assign csr_dba_first[p] = first_q;
      assign csr_fbj_req[p] = fbj_q;
      assign csr_onu_en[p*NONU+:NONU] = onu_en_q;
      assign csr_room_grants[p*LR_GCNT_W+:LR_GCNT_W] = bank_q ? room1_q[0+:LR_GCNT_W] :
          room0_q[0+:LR_GCNT_W];
      assign csr_room_bursts[p*LR_GCNT_W+:LR_GCNT_W] = bank_q ? room1_q[LR_GCNT_W+:LR_GCNT_W] :
          room0_q[LR_GCNT_W+:LR_GCNT_W];
      assign csr_ev_valid[p] = ev_valid_q;
      // Form the event word in the cycle it is raised, from the frame, bank
      // and result registers that change at the same edge as the pulse.
      assign csr_ev_data[p*LR_EV_W+:LR_EV_W] = ev_reject_q ? event_word(
          LR_EV_COMMIT_REJECT, frame_q[LR_FTAG_W-1:0], fail_index_q, {10'd0, rule_q}
      ) : event_word(
          LR_EV_COMMIT_DONE, frame_q[LR_FTAG_W-1:0], {LR_ALLOC_W{1'b0}}, {13'd0, bank_q}
      );
      for (b = 0; b < 2; b = b + 1) begin : g_bank
        assign csr_pcfg[(p*2+b)*LR_PCFG_W+:LR_PCFG_W] = (b == 0) ? {cluster_expand(
            cluster0_q
        ), pcfg0_q} : {cluster_expand(
            cluster1_q
        ), pcfg1_q};
      end
    end
  endgenerate

  function [VIEW_W-1:0] shadow_place;
    input [23:0] value;
    input [5:0] word;
    begin
      shadow_place = {VIEW_W{1'b0}};
      case (word)
        W_CAPACITY: shadow_place[LR_PCFG_CAP_LSB+:16] = value[15:0];
        W_DBA_CYCLE: shadow_place[LR_PCFG_DBA_LSB+:4] = value[3:0];
        W_PROFILE0: shadow_place[LR_PCFG_PROF_LSB+:24] = value[23:0];
        W_PROFILE1: shadow_place[LR_PCFG_PROF_LSB+24+:24] = value[23:0];
        W_PROFILE2: shadow_place[LR_PCFG_PROF_LSB+48+:24] = value[23:0];
        W_PROFILE3: shadow_place[LR_PCFG_PROF_LSB+72+:24] = value[23:0];
        W_AGING: shadow_place[LR_PCFG_AGING_LSB+:16] = value[15:0];
        W_HOLDOVER: shadow_place[LR_PCFG_HOLD_LSB+:8] = value[7:0];
        W_ALARM: shadow_place[LR_PCFG_ALARM_LSB+:8] = value[7:0];
        W_EVENT_EN: shadow_place[LR_PCFG_EVEN_LSB+:16] = value[15:0];
        W_TM_PROBE: begin
          shadow_place[LR_PCFG_TMSIZE_LSB+:16] = value[15:0];
          shadow_place[LR_PCFG_TMPER_LSB+:4]   = value[19:16];
        end
        W_TM_HIGH: shadow_place[LR_PCFG_TMHIGH_LSB+:8] = value[7:0];
        default: ;
      endcase
    end
  endfunction

  // Select the slice data of one port. The reserved bits are zero in every
  // slice, and are tied here so that no stage behind the slices keeps them.
  function [LR_CFG_W-1:0] port_entry;
    input [NPORT*LR_CFG_W-1:0] entries;
    input [LR_PORT_W-1:0] port;
    integer i;
    begin
      port_entry = entries[0+:LR_CFG_W];
      for (i = 1; i < NPORT; i = i + 1) begin
        if (port == i[LR_PORT_W-1:0]) begin
          port_entry = entries[i*LR_CFG_W+:LR_CFG_W];
        end
      end
      port_entry[LR_CFG_W-1:LR_CFG_RSVD_LSB] = {(LR_CFG_W - LR_CFG_RSVD_LSB) {1'b0}};
    end
  endfunction

  // select the register view of one port

  function [VIEW_W-1:0] port_select_view;
    input [NPORT*VIEW_W-1:0] views;
    input [LR_PORT_W-1:0] port;
    integer i;
    begin
      port_select_view = views[0+:VIEW_W];
      for (i = 1; i < NPORT; i = i + 1) begin
        if (port == i[LR_PORT_W-1:0]) begin
          port_select_view = views[i*VIEW_W+:VIEW_W];
        end
      end
    end
  endfunction

  // pack and unpack the cluster lengths of a bank
  function [CLUSTERS_W-1:0] cluster_trim;
    input [8*LR_WORD_W-1:0] cluster;
    integer eighth;
    begin
      for (eighth = 0; eighth < 8; eighth = eighth + 1) begin
        cluster_trim[eighth*LR_CSR_CLUSTER_W+:LR_CSR_CLUSTER_W] =
            cluster[eighth*LR_WORD_W+:LR_CSR_CLUSTER_W];
      end
    end
  endfunction

  function [8*LR_WORD_W-1:0] cluster_expand;
    input [CLUSTERS_W-1:0] cluster;
    integer eighth;
    begin
      cluster_expand = {8 * LR_WORD_W{1'b0}};
      for (eighth = 0; eighth < 8; eighth = eighth + 1) begin
        cluster_expand[eighth*LR_WORD_W+:LR_CSR_CLUSTER_W] =
            cluster[eighth*LR_CSR_CLUSTER_W+:LR_CSR_CLUSTER_W];
      end
    end
  endfunction

  function [LR_UR_NTGT-1:0] unit_onehot;
    input qwn;
    input evq;
    input mon;
    begin
      unit_onehot = {LR_UR_NTGT{1'b0}};
      unit_onehot[LR_UR_QWN] = qwn;
      unit_onehot[LR_UR_EVQ] = evq;
      unit_onehot[LR_UR_MON] = mon;
    end
  endfunction

  function [2:0] commit_phase;
    input [2:0] state;
    begin
      commit_phase = (state == CS_COPY) ? LR_CSR_PHASE_COPY : state;
    end
  endfunction

  function [LR_EV_W-1:0] event_word;
    input [3:0] code;
    input [LR_FTAG_W-1:0] frame;
    input [LR_ALLOC_W-1:0] index;
    input [13:0] aux;
    begin
      event_word = {LR_EV_W{1'b0}};
      event_word[LR_EV_CODE_LSB+:4] = code;
      event_word[LR_EV_FTAG_LSB+:LR_FTAG_W] = frame;
      event_word[LR_EV_INDEX_LSB+:LR_ALLOC_W] = index;
      event_word[LR_EV_AUX_LSB+:14] = aux;
    end
  endfunction

endmodule

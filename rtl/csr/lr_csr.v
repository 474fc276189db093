// Register file, shadow banks and commit
module lr_csr #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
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
    job_start,
    job_port,
    job_bank,
    csr_job_cfg,
    csr_rpt_cfg,
    csr_tme_probe,
    csr_mon_alarm,
    csr_evq_en,
    csr_rp_cfg,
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
  output wire [NPORT*NONU-1:0] csr_onu_en;
  output wire [NPORT*LR_GCNT_W-1:0] csr_room_grants;
  output wire [NPORT*LR_GCNT_W-1:0] csr_room_bursts;

  // configuration of the job, the shared pipelines and the replay
  input wire job_start;
  input wire [LR_PORT_W-1:0] job_port;
  input wire job_bank;
  output wire [LR_JC_W-1:0] csr_job_cfg;
  output wire [NPORT*LR_RPTC_W-1:0] csr_rpt_cfg;
  output wire [NPORT*LR_TMP_W-1:0] csr_tme_probe;
  output wire [NPORT*8-1:0] csr_mon_alarm;
  output wire [NPORT*16-1:0] csr_evq_en;
  output wire [NPORT*2*LR_RPC_W-1:0] csr_rp_cfg;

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
  localparam integer ONU_A_W = LR_PORT_W + 3;
  localparam integer ONU_ROWS = 1 << ONU_A_W;
  localparam integer ROW_A_W = LR_PORT_W + 1;
  localparam integer ROW_W = LR_CSR_ROW_W;
  localparam integer CLUSTERS_W = 8 * LR_CSR_CLUSTER_W;

  // APB states
  localparam [2:0] AS_IDLE = 3'd0;
  localparam [2:0] AS_DONE = 3'd1;
  localparam [2:0] AS_WAIT = 3'd2;
  localparam [2:0] AS_READ = 3'd3;
  localparam [2:0] AS_UNIT = 3'd4;
  localparam [2:0] AS_REG = 3'd5;

  // per-port register words
  localparam [5:0] W_TM_HIGH = LR_P_TM_HIGH[7:2];
  localparam [5:0] W_COMMIT = LR_P_COMMIT[7:2];
  localparam [5:0] W_COMMIT_STATUS = LR_P_COMMIT_STATUS[7:2];
  localparam [5:0] W_BANK = LR_P_BANK[7:2];
  localparam [5:0] W_CLUSTER01 = LR_P_CLUSTER01[7:2];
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


  // initialization sweep
  reg init_active_q;
  reg [IDX_W-1:0] init_addr_q;
  reg init_done_q;
  wire store_init_done;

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
  reg [9:0] glob_word_q;
  reg [2:0] read_group_q;
  reg [31:0] reg_wdata_q;
  reg reg_err_q;
  reg [3:0] reg_strb_q;
  reg [LR_PORT_W-1:0] tbl_port_q;
  reg [NPORT-1:0] tbl_hot_q;
  reg [IDX_W-1:0] tbl_index_q;
  reg [1:0] tbl_col_q;
  reg tbl_active_q;
  reg tbl_write_q;
  reg [NPORT-1:0] apb_req_q;
  reg [31:0] scratch_q;
  reg [LR_UR_NTGT-1:0] ur_target_q;
  reg [LR_UR_NTGT-1:0] ur_req_q;
  reg ur_issue_q;
  reg [LR_PORT_W-1:0] ur_port_q;
  reg [LR_UR_ADDR_W-1:0] ur_addr_q;

  // admission scan
  reg scan_port_valid_q;
  reg [LR_PORT_W-1:0] scan_port_q;
  reg [NPORT-1:0] scan_hot_q;
  reg scan_fetch_q;
  reg scan_go_q;
  reg [4*8-1:0] scan_overhead_q;
  reg [LR_WORD_W-1:0] scan_capacity_q;
  wire scan_req_next;
  reg [NPORT-1:0] scan_req_q;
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
  reg [LR_PORT_W-1:0] scan_next_port;
  reg [LR_CFG_W-1:0] scan_rdata;
  wire fetch_done;

  // pass 1 read pipeline
  reg [NPORT-1:0] p1_hot_s1_q;
  reg [LR_CFG_W-1:0] p1_cfg_s2_q;
  reg [LR_CFG_W-1:0] p1_cfg_s3_q;

  // per-port state
  wire [NPORT-1:0] pending;
  wire [NPORT-1:0] copy_phase;
  wire [NPORT-1:0] queued;
  wire [NPORT-1:0] copy_start;
  wire [NPORT-1:0] row_copy_busy;
  wire [NPORT-1:0] admit_req;
  wire [NPORT-1:0] admit_done;
  wire [NPORT*LR_DBA_W-1:0] dba_length;
  wire [NPORT*6-1:0] status_words;
  wire [NPORT*32-1:0] detail_words;
  wire [NPORT*23-1:0] frame_words;
  wire [31:0] onu_word;
  wire [NPORT*LR_CFG_W-1:0] slice_rdata;
  wire [NPORT-1:0] p1_hit;
  wire [NPORT-1:0] apb_hit;
  wire [NPORT-1:0] scan_hit;
  wire [NPORT-1:0] copy_hit;
  wire [NPORT-1:0] copy_req;
  wire [LR_MAX_PORTS-1:0] pending_pad;
  wire [LR_MAX_PORTS-1:0] copy_phase_pad;
  wire [LR_MAX_PORTS-1:0] bank_pad;
  wire [ROW_W-1:0] row_rdata;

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
      end
    end else if (store_init_done) begin
      init_done_q <= 1'b1;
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

  // classify a global register access
  reg glob_read_ok;

  always @(*) begin
    case (glob_word)
      G_ID, G_VERSION, G_PARAMS, G_STATUS, G_SCRATCH: glob_read_ok = 1'b1;
      default: glob_read_ok = 1'b0;
    endcase
  end

  // classify a port register access and name its read group
  reg port_read_ok;
  reg port_write_ok;
  reg port_shadowed;
  reg [2:0] port_group;

  always @(*) begin
    port_read_ok  = 1'b1;
    port_write_ok = 1'b0;
    port_shadowed = 1'b0;
    port_group    = LR_CSR_RG_STATE;
    if (reg_word <= W_TM_HIGH) begin
      port_write_ok = 1'b1;
      port_shadowed = 1'b1;
      port_group    = LR_CSR_RG_ROW;
    end else if (reg_word == W_COMMIT) begin
      port_write_ok = 1'b1;
    end else if ((reg_word >= W_ONU_EN0) && (reg_word <= W_ONU_EN7)) begin
      port_write_ok = 1'b1;
      port_group    = LR_CSR_RG_ONU;
    end else if ((reg_word >= W_CLUSTER01) && (reg_word <= W_CLUSTER67)) begin
      port_group = LR_CSR_RG_ROW;
    end else if (!((reg_word >= W_COMMIT_STATUS) && (reg_word <= W_BANK))) begin
      port_read_ok = 1'b0;
    end
  end

  wire port_pending = pending_pad[reg_port];
  wire commit_set = (reg_word == W_COMMIT) && pwdata[0] && pstrb[0];
  wire port_write_err = !port_write_ok || (port_shadowed && port_pending) ||
      (commit_set && port_pending);
  wire tbl_write_err = tbl_is_active || (tbl_col == 2'd3) || (pstrb != 4'hF) || pending_pad[tbl_port];
  wire tbl_access = tbl_hit && (tbl_col != 2'd3) && !(pwrite && tbl_write_err);

  // classify the whole access
  reg setup_err;

  always @(*) begin
    setup_err = 1'b0;
    if (glob_hit) begin
      setup_err = pwrite ? (glob_word != G_SCRATCH) : !glob_read_ok;
    end else if (qwn_hit || evq_hit || cnt_hit) begin
      setup_err = 1'b0;
    end else if (port_hit) begin
      setup_err = pwrite ? port_write_err : !port_read_ok;
    end else if (tbl_hit) begin
      setup_err = pwrite && tbl_write_err;
    end else begin
      setup_err = 1'b1;
    end
  end

  // Read the configuration row in the setup cycle: the shadow row for a
  // shadowed register, the active row for the cluster lengths. Every access
  // to the port registers reads it, so that the error checks of the setup
  // cycle stay off the RAM enables.
  wire setup_bank = bank_pad[reg_port];
  wire setup_view = ((reg_word >= W_CLUSTER01) || copy_phase_pad[reg_port]) ? setup_bank : !setup_bank;
  wire reg_access = apb_setup && !setup_err && port_hit && (unit_hit == {LR_UR_NTGT{1'b0}});
  wire row_read = apb_setup && port_hit;
  wire [ROW_A_W-1:0] row_read_addr = {reg_port, setup_view};

  // The table request leaves a flop and is held until granted. The flop
  // takes the init and copy gate of the cycle before, so a change of the
  // gate reaches the request one cycle late.
  wire tbl_gate = init_done && (tbl_active_q || !copy_phase_pad[tbl_port_q]);
  wire setup_gate = init_done && (tbl_is_active || !copy_phase_pad[tbl_port]);
  wire apb_req = |apb_req_q;
  wire apb_gnt = |(apb_req_q & slice_gnt(cfg_gnt, LR_CFG_REQ_APB));
  wire apb_wait_next = (apb_state_q == AS_WAIT) && !apb_gnt;
  wire apb_req_next = apb_wait_next ? (apb_req || tbl_gate) :
      (apb_setup && (unit_hit == {LR_UR_NTGT{1'b0}}) && !setup_err && tbl_access && setup_gate);
  wire [LR_PORT_W-1:0] apb_port_next = apb_wait_next ? tbl_port_q : tbl_port;
  wire apb_bank = (tbl_active_q || copy_phase_pad[tbl_port_q]) ? bank_pad[tbl_port_q] :
      !bank_pad[tbl_port_q];
  wire [31:0] apb_wdata = init_active_q ? 32'd0 :
      ((tbl_col_q == 2'd2) ? {16'd0, pwdata[15:0]} : pwdata);
  wire [LR_CFG_W-1:0] apb_entry = port_entry(slice_rdata, tbl_hot_q);

  // answer of the unit being served
  wire ur_done = |(ur_target_q & unit_onehot(qwn_ur_done, evq_ur_done, mon_ur_done));
  wire ur_err = |(ur_target_q & unit_onehot(qwn_ur_err, evq_ur_err, mon_ur_err));
  wire [31:0] ur_rdata = ({32{ur_target_q[LR_UR_QWN]}} & qwn_ur_rdata) |
      ({32{ur_target_q[LR_UR_EVQ]}} & evq_ur_rdata) | ({32{ur_target_q[LR_UR_MON]}} & mon_ur_rdata);
  wire ur_gate = init_done || !ur_target_q[LR_UR_MON];

  // select the register value and merge a write's byte lanes
  wire [31:0] reg_value;
  wire [31:0] merged;

  lr_csr_read #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU)
  ) u_read (
      .read_group(read_group_q),
      .reg_port(reg_port_q),
      .reg_word(reg_word_q),
      .glob_word(glob_word_q),
      .reg_wdata(reg_wdata_q),
      .reg_strb(reg_strb_q),
      .init_done(init_done),
      .pending(pending),
      .bank(csr_bank),
      .scratch(scratch_q),
      .row_rdata(row_rdata),
      .status_words(status_words),
      .detail_words(detail_words),
      .frame_words(frame_words),
      .onu_word(onu_word),
      .reg_value(reg_value),
      .merged(merged)
  );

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
      glob_word_q <= 10'd0;
      read_group_q <= LR_CSR_RG_GLOBAL;
      reg_wdata_q <= 32'd0;
      reg_err_q <= 1'b0;
      reg_strb_q <= 4'd0;
      tbl_port_q <= {LR_PORT_W{1'b0}};
      tbl_hot_q <= {NPORT{1'b0}};
      tbl_index_q <= {IDX_W{1'b0}};
      tbl_col_q <= 2'd0;
      tbl_active_q <= 1'b0;
      tbl_write_q <= 1'b0;
      apb_req_q <= {NPORT{1'b0}};
      ur_target_q <= {LR_UR_NTGT{1'b0}};
      ur_req_q <= {LR_UR_NTGT{1'b0}};
      ur_issue_q <= 1'b0;
      ur_port_q <= {LR_PORT_W{1'b0}};
      ur_addr_q <= {LR_UR_ADDR_W{1'b0}};
    end else begin
      ur_req_q <= {LR_UR_NTGT{1'b0}};
      apb_req_q <= port_onehot(apb_port_next) & {NPORT{apb_req_next}};
      case (apb_state_q)
        AS_IDLE: begin
          if (apb_setup) begin
            reg_port_q <= reg_port;
            reg_word_q <= reg_word;
            glob_word_q <= glob_word;
            read_group_q <= glob_hit ? LR_CSR_RG_GLOBAL : port_group;
            reg_wdata_q <= pwdata;
            reg_strb_q <= pstrb;
            glob_write_q <= pwrite && !setup_err && glob_hit;
            reg_write_q <= pwrite && reg_access;
            commit_write_q <= pwrite && !setup_err && port_hit && commit_set;
            tbl_port_q <= tbl_port;
            tbl_hot_q <= port_onehot(tbl_port);
            tbl_index_q <= tbl_index[IDX_W-1:0];
            tbl_col_q <= tbl_col;
            tbl_active_q <= tbl_is_active;
            tbl_write_q <= pwrite;
            ur_target_q <= unit_hit;
            ur_issue_q <= (unit_hit != {LR_UR_NTGT{1'b0}});
            ur_port_q <= unit_hit[LR_UR_MON] ? paddr[14+:LR_PORT_W] : paddr[8+:LR_PORT_W];
            ur_addr_q <= paddr[LR_UR_ADDR_W-1:0];
            if (unit_hit != {LR_UR_NTGT{1'b0}}) begin
              apb_state_q <= AS_UNIT;
            end else if (!setup_err && tbl_access) begin
              apb_state_q <= AS_WAIT;
            end else if (!pwrite && (apb_window == 2'd0)) begin
              apb_state_q <= AS_REG;
              reg_err_q   <= setup_err;
            end else begin
              apb_state_q <= AS_DONE;
              pready_q <= 1'b1;
              pslverr_q <= setup_err;
            end
          end
        end
        AS_REG: begin
          apb_state_q <= AS_DONE;
          pready_q <= 1'b1;
          pslverr_q <= reg_err_q;
          prdata_q <= reg_err_q ? 32'd0 : reg_value;
        end
        AS_WAIT: begin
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

  wire write_slot = (apb_state_q == AS_DONE) && reg_write_q;
  wire shadow_slot = write_slot && (reg_word_q <= W_TM_HIGH);
  wire shadow_bad;
  wire value_err = write_slot && shadow_bad;
  wire write_fire = write_slot && !shadow_bad;

  assign pready = pready_q;
  assign pslverr = pslverr_q || value_err;
  assign prdata = prdata_q;

  // The unit register bus takes the access from the flops of the setup
  // phase, so that no APB input reaches another unit in the same cycle.
  assign csr_ur_req = ur_req_q;
  assign csr_ur_write = tbl_write_q;
  assign csr_ur_port = ur_port_q;
  assign csr_ur_addr = ur_addr_q;
  assign csr_ur_wdata = reg_wdata_q;
  assign csr_ur_strb = reg_strb_q;

  // write the scratch register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= 32'd0;
    end else if ((apb_state_q == AS_DONE) && glob_write_q) begin
      scratch_q <= merged;
    end
  end

  // Keep a copy of the ONU enable words in a RAM for register reads. It is
  // read in the setup cycle like the configuration row and written with the
  // enable flops, and a word that no write has reached reads as zero.
  wire onu_write = write_fire && (read_group_q == LR_CSR_RG_ONU);
  wire [ONU_A_W-1:0] onu_read_row = {reg_port, reg_word[2:0]};
  wire [ONU_A_W-1:0] onu_write_row = {reg_port_q, reg_word_q[2:0]};
  wire [ONU_A_W-1:0] onu_row = onu_write ? onu_write_row : onu_read_row;
  wire [31:0] onu_ram_rdata;
  reg [ONU_ROWS-1:0] onu_valid_q;
  reg onu_read_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_valid_q <= {ONU_ROWS{1'b0}};
      onu_read_valid_q <= 1'b0;
    end else begin
      if (onu_write) begin
        onu_valid_q[onu_write_row] <= 1'b1;
      end
      if (row_read) begin
        onu_read_valid_q <= onu_valid_q[onu_read_row];
      end
    end
  end

  lr_spram #(
      .DEPTH(ONU_ROWS),
      .WIDTH(32)
  ) u_onu (
      .clk(clk),
      .ram_ce(onu_write || (row_read && onu_valid_q[onu_read_row])),
      .ram_we(onu_write),
      .ram_addr(onu_row),
      .ram_wdata(merged & onu_word_mask(reg_word_q[2:0])),
      .ram_rdata(onu_ram_rdata)
  );

  assign onu_word = onu_read_valid_q ? onu_ram_rdata : 32'd0;

  // pick the lowest queued port and fetch its shadow row before the scan
  integer q;

  always @(*) begin
    scan_next_port = {LR_PORT_W{1'b0}};
    for (q = NPORT - 1; q >= 0; q = q - 1) begin
      if (queued[q]) begin
        scan_next_port = q[LR_PORT_W-1:0];
      end
    end
  end

  wire scan_take = (queued != {NPORT{1'b0}}) && !scan_busy && !scan_port_valid_q && init_done;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_port_valid_q <= 1'b0;
      scan_port_q <= {LR_PORT_W{1'b0}};
      scan_hot_q <= {NPORT{1'b0}};
      scan_fetch_q <= 1'b0;
      scan_go_q <= 1'b0;
      scan_overhead_q <= 32'd0;
      scan_capacity_q <= {LR_WORD_W{1'b0}};
    end else begin
      scan_go_q <= fetch_done && scan_fetch_q;
      if (scan_take) begin
        scan_port_valid_q <= 1'b1;
        scan_port_q <= scan_next_port;
        scan_hot_q <= port_onehot(scan_next_port);
        scan_fetch_q <= 1'b1;
      end else if (scan_done) begin
        scan_port_valid_q <= 1'b0;
      end
      if (fetch_done && scan_fetch_q) begin
        scan_fetch_q <= 1'b0;
        scan_capacity_q <= row_rdata[LR_CSR_ROW_CAP_LSB+:LR_WORD_W];
        for (s = 0; s < 4; s = s + 1) begin
          scan_overhead_q[s*8+:8] <= profile_overhead(
              row_rdata[LR_CSR_ROW_PROF_LSB+s*LR_PCFG_PROF_W+:LR_PCFG_PROF_W]);
        end
      end
    end
  end

  always @(*) begin
    scan_rdata = port_entry(slice_rdata, scan_hot_q);
  end

  // request the scanned slice from a flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_req_q <= {NPORT{1'b0}};
    end else begin
      scan_req_q <= scan_hot_q & {NPORT{scan_req_next}};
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
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .scan_start(scan_go_q),
      .scan_overhead(scan_overhead_q),
      .scan_capacity(scan_capacity_q),
      .scan_req_next(scan_req_next),
      .scan_gnt(|(scan_req_q & slice_gnt(cfg_gnt, LR_CFG_REQ_SCAN))),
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

  lr_csr_store #(
      .NPORT(NPORT)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .store_init_done(store_init_done),
      .bank(csr_bank),
      .apb_rd(row_read),
      .apb_rd_row(row_read_addr),
      .wr_slot(shadow_slot),
      .wr_port(reg_port_q),
      .wr_word(reg_word_q),
      .wr_data(reg_wdata_q[23:0]),
      .wr_strb(reg_strb_q[2:0]),
      .wr_bad(shadow_bad),
      .row_rdata(row_rdata),
      .admit_req(admit_req),
      .admit_cluster(cluster_trim(scan_cluster)),
      .admit_done(admit_done),
      .copy_start(copy_start),
      .copy_busy(row_copy_busy),
      .fetch_req(scan_take),
      .fetch_row({scan_next_port, !bank_pad[scan_next_port]}),
      .fetch_done(fetch_done),
      .job_start(job_start),
      .job_port(job_port),
      .job_bank(job_bank),
      .csr_job_cfg(csr_job_cfg),
      .csr_rpt_cfg(csr_rpt_cfg),
      .csr_tme_probe(csr_tme_probe),
      .csr_mon_alarm(csr_mon_alarm),
      .csr_evq_en(csr_evq_en),
      .csr_rp_cfg(csr_rp_cfg),
      .dba_length(dba_length)
  );

  // register pass 1 data twice after the RAM
  wire [LR_CFG_W-1:0] p1_entry = port_entry(slice_rdata, p1_hot_s1_q);

  always @(posedge clk) begin
    p1_hot_s1_q <= port_onehot(asg_p1_port);
    p1_cfg_s2_q  <= p1_entry;
    p1_cfg_s3_q  <= p1_cfg_s2_q;
  end

  assign csr_p1_cfg = p1_cfg_s3_q;

  genvar p;
  generate
    // pad the per-port flags to the port field of an address
    for (p = NPORT; p < LR_MAX_PORTS; p = p + 1) begin : g_pad
      assign pending_pad[p] = 1'b0;
      assign copy_phase_pad[p] = 1'b0;
      assign bank_pad[p] = 1'b0;
    end

    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      wire port_write = write_fire && (reg_port_q == p);
      wire scan_mine = scan_done && (scan_port_q == p);
      wire build_done = bpl_done && (bpl_done_port == p) && (bpl_done_kind == LR_JOB_FALLBACK);
      wire old_bank = !csr_bank[p];
      wire old_bank_busy = arb_bank_use[p*2+old_bank] || map_bank_busy[p*2+old_bank];
      wire [NONU-1:0] onu_en;
      wire [2*LR_GCNT_W-1:0] room;
      wire [LR_FNUM_W-1:0] frame;
      wire [2:0] dba_index;
      wire [LR_DTAG_W-1:0] dba_tag;
      wire [2:0] status_phase;
      wire [1:0] result;
      wire [3:0] rule;
      wire [LR_ALLOC_W-1:0] fail_index;
      wire [LR_WORD_W-1:0] total;
      wire copy_done;

      lr_csr_port #(
          .NONU  (NONU),
          .NGRANT(NGRANT),
          .NBURST(NBURST)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .fs(fs[p]),
          .dba_length(dba_length[p*LR_DBA_W+:LR_DBA_W]),
          .port_write(port_write),
          .commit_write(commit_write_q && port_write),
          .write_word(reg_word_q),
          .write_value(merged),
          .scan_take(scan_take && (scan_next_port == p)),
          .scan_done(scan_mine),
          .scan_ok(scan_ok),
          .scan_rule(scan_rule),
          .scan_fail_index(scan_fail_index),
          .scan_total(scan_total),
          .scan_room({scan_room_bursts, scan_room_grants}),
          .admit_req(admit_req[p]),
          .admit_done(admit_done[p]),
          .build_done(build_done),
          .build_ok(bpl_done_ok),
          .old_bank_busy(old_bank_busy),
          .copy_start(copy_start[p]),
          .copy_done(copy_done),
          .row_copy_busy(row_copy_busy[p]),
          .pending(pending[p]),
          .queued(queued[p]),
          .copy_phase(copy_phase[p]),
          .bank(csr_bank[p]),
          .flip(csr_flip[p]),
          .frame(frame),
          .dba_index(dba_index),
          .dba_tag(dba_tag),
          .dba_first(csr_dba_first[p]),
          .status_phase(status_phase),
          .result(result),
          .rule(rule),
          .fail_index(fail_index),
          .total(total),
          .fbj_req(csr_fbj_req[p]),
          .ev_valid(csr_ev_valid[p]),
          .ev_data(csr_ev_data[p*LR_EV_W+:LR_EV_W]),
          .onu_en(onu_en),
          .room(room)
      );

      // gather the commit state that the registers show
      assign status_words[p*6+:6] = {result, status_phase, pending[p]};
      assign detail_words[p*32+:32] = {total, 2'd0, fail_index, rule};
      assign frame_words[p*23+:23] = {dba_index, dba_tag, frame};

      // route the slice requests
      assign p1_hit[p] = asg_p1_rd && (asg_p1_port == p);
      assign apb_hit[p] = apb_gnt && (tbl_port_q == p);
      assign scan_hit[p] = scan_req_q[p] && cfg_gnt[p*LR_CFG_NREQ+LR_CFG_REQ_SCAN];
      assign copy_hit[p] = copy_req[p] && cfg_gnt[p*LR_CFG_NREQ+LR_CFG_REQ_COPY];
      assign cfg_req[p*LR_CFG_NREQ+LR_CFG_REQ_APB] = apb_req_q[p];
      assign cfg_req[p*LR_CFG_NREQ+LR_CFG_REQ_SCAN] = scan_req_q[p];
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
          .scan_bank(!csr_bank[p]),
          .scan_index(scan_index),
          .copy_start(copy_start[p]),
          .copy_src_bank(csr_bank[p]),
          .copy_gnt(copy_hit[p]),
          .copy_req(copy_req[p]),
          .copy_done(copy_done),
          .slice_rdata(slice_rdata[p*LR_CFG_W+:LR_CFG_W])
      );

      // drive the port outputs
      assign pending_pad[p] = pending[p];
      assign copy_phase_pad[p] = copy_phase[p];
      assign bank_pad[p] = csr_bank[p];
      assign csr_frame_num[p*LR_FNUM_W+:LR_FNUM_W] = frame;
      assign csr_dba_tag[p*LR_DTAG_W+:LR_DTAG_W] = dba_tag;
      assign csr_onu_en[p*NONU+:NONU] = onu_en;
      assign csr_room_grants[p*LR_GCNT_W+:LR_GCNT_W] = room[0+:LR_GCNT_W];
      assign csr_room_bursts[p*LR_GCNT_W+:LR_GCNT_W] = room[LR_GCNT_W+:LR_GCNT_W];
    end
  endgenerate

  // Select the slice data of one port with AND-OR gates on a one-hot port,
  // which takes half the cells of a multiplexer tree. The reserved bits are
  // zero in every slice, and are tied here so that no stage behind the
  // slices keeps them.
  function [LR_CFG_W-1:0] port_entry;
    input [NPORT*LR_CFG_W-1:0] entries;
    input [NPORT-1:0] hot;
    integer i;
    begin
      port_entry = {LR_CFG_W{1'b0}};
      for (i = 0; i < NPORT; i = i + 1) begin
        port_entry = port_entry | (entries[i*LR_CFG_W+:LR_CFG_W] & {LR_CFG_W{hot[i]}});
      end
      port_entry[LR_CFG_W-1:LR_CFG_RSVD_LSB] = {(LR_CFG_W - LR_CFG_RSVD_LSB) {1'b0}};
    end
  endfunction

  // trim the scan's cluster lengths to the stored width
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

  function [NPORT-1:0] port_onehot;
    input [LR_PORT_W-1:0] port;
    integer i;
    begin
      for (i = 0; i < NPORT; i = i + 1) begin
        port_onehot[i] = (port == i[LR_PORT_W-1:0]);
      end
    end
  endfunction

  // grants of one requester, one bit per slice
  function [NPORT-1:0] slice_gnt;
    input [NPORT*LR_CFG_NREQ-1:0] grants;
    input integer requester;
    integer i;
    begin
      for (i = 0; i < NPORT; i = i + 1) begin
        slice_gnt[i] = grants[i*LR_CFG_NREQ+requester];
      end
    end
  endfunction

  // enables of the ONUs that the build has in one register word
  function [31:0] onu_word_mask;
    input [2:0] word;
    integer i;
    begin
      for (i = 0; i < 32; i = i + 1) begin
        onu_word_mask[i] = ({24'd0, word, i[4:0]} < NONU);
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

endmodule

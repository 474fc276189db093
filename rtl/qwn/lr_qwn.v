// Quiet-window and PLOAM request unit
module lr_qwn #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    csr_ur_req,
    csr_ur_write,
    csr_ur_port,
    csr_ur_addr,
    csr_ur_wdata,
    csr_ur_strb,
    qwn_ur_done,
    qwn_ur_rdata,
    qwn_ur_err,
    fs,
    co,
    job_start,
    asg_job_round,
    job_port,
    job_kind,
    job_bank,
    job_frame,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_index,
    asg_gr_valid,
    asg_gr_data,
    map_co_valid,
    map_co_used,
    csr_job_cfg,
    csr_room_grants,
    csr_room_bursts,
    asg_ploam_drop_valid,
    asg_ploam_drop_port,
    asg_ploam_drop_alloc,
    asg_ploam_drop_reason,
    qwn_p1_flags,
    qwn_job_win_words,
    qwn_job_win_count,
    qwn_job_win_valid,
    qwn_win,
    qwn_ev_valid,
    qwn_ev_data
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_qwn_defs.vh"

  input wire clk;
  input wire rst_n;

  // unit register bus
  input wire [LR_UR_NTGT-1:0] csr_ur_req;
  input wire csr_ur_write;
  input wire [LR_PORT_W-1:0] csr_ur_port;
  input wire [LR_UR_ADDR_W-1:0] csr_ur_addr;
  input wire [31:0] csr_ur_wdata;
  input wire [3:0] csr_ur_strb;
  output wire qwn_ur_done;
  output wire [31:0] qwn_ur_rdata;
  output wire qwn_ur_err;

  // strobes and jobs
  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;
  input wire job_start;
  input wire asg_job_round;
  input wire [LR_PORT_W-1:0] job_port;
  input wire job_kind;
  input wire job_bank;
  input wire [LR_FNUM_W-1:0] job_frame;

  // pass 1 reads
  input wire asg_p1_rd;
  input wire [LR_PORT_W-1:0] asg_p1_port;
  input wire [LR_ALLOC_W-1:0] asg_p1_index;

  // grant records of the engine
  input wire asg_gr_valid;
  input wire [LR_GR_W-1:0] asg_gr_data;

  // cut-off decisions and configuration
  input wire [NPORT-1:0] map_co_valid;
  input wire [NPORT-1:0] map_co_used;
  input wire [LR_JC_W-1:0] csr_job_cfg;

  // descriptors and bursts the committed table leaves, per port
  input wire [NPORT*LR_GCNT_W-1:0] csr_room_grants;
  input wire [NPORT*LR_GCNT_W-1:0] csr_room_bursts;

  // PLOAM requests that pass 2 cannot grant
  input wire asg_ploam_drop_valid;
  input wire [LR_PORT_W-1:0] asg_ploam_drop_port;
  input wire [LR_ALLOC_W-1:0] asg_ploam_drop_alloc;
  input wire [1:0] asg_ploam_drop_reason;

  // to lr_asg and lr_bpl
  output wire [LR_QF_W-1:0] qwn_p1_flags;
  output wire [LR_WORD_W-1:0] qwn_job_win_words;
  output wire [1:0] qwn_job_win_count;
  output wire qwn_job_win_valid;
  output wire [NPORT*LR_QW_MAX*LR_QWE_W-1:0] qwn_win;

  // events
  output wire [NPORT-1:0] qwn_ev_valid;
  output wire [NPORT*LR_EV_W-1:0] qwn_ev_data;

  localparam integer DEPTH = LR_QWN_DEPTH;
  localparam integer LEVEL_W = LR_QWN_LEVEL_W;
  localparam integer ROW_W = LR_QWN_SLOT_W;
  localparam integer RAM_ADDR_W = $clog2(LR_QWN_RAM_ROWS);
  localparam integer WIN_W = LR_QW_MAX * LR_QWE_W;
  localparam integer FIELD_W = LR_QWE_W - 1;
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH[LEVEL_W-1:0];
  localparam [LR_QWN_POS_W-1:0] FRAME_END = LR_FRAME_WORDS[LR_QWN_POS_W-1:0];
  localparam [LR_WORD_W-1:0] MIN_LENGTH = LR_PLOAM_WORDS[LR_WORD_W-1:0];
  localparam [LR_ALLOC_W:0] ALLOC_LIMIT = NALLOC[LR_ALLOC_W:0];
  localparam [LR_PORT_W:0] PORT_LIMIT = NPORT[LR_PORT_W:0];

  // register words
  localparam [5:0] W_QW_START = LR_P_QW_START[7:2];
  localparam [5:0] W_QW_LENGTH = LR_P_QW_LENGTH[7:2];
  localparam [5:0] W_QW_PUSH = LR_P_QW_PUSH[7:2];
  localparam [5:0] W_PLOAM_PUSH = LR_P_PLOAM_PUSH[7:2];
  localparam [5:0] W_REQ_STATUS = LR_P_REQ_STATUS[7:2];

  // push kinds
  localparam [0:0] PUSH_QW = 1'b0;
  localparam [0:0] PUSH_PLOAM = 1'b1;

  // per-port queue views
  wire [NPORT*DEPTH-1:0] qw_valid;
  wire [NPORT*2*DEPTH-1:0] qw_state;
  wire [NPORT*DEPTH*ROW_W-1:0] qw_row;
  wire [NPORT*LEVEL_W-1:0] qw_level;
  wire [NPORT*LEVEL_W-1:0] qw_taken;
  wire [NPORT*DEPTH-1:0] pl_valid;
  wire [NPORT*2*DEPTH-1:0] pl_state;
  wire [NPORT*DEPTH*LR_ALLOC_W-1:0] pl_data;
  wire [NPORT*LEVEL_W-1:0] pl_level;
  wire [NPORT*LEVEL_W-1:0] pl_taken;

  // register bus
  reg ur_done_q;
  reg ur_err_q;
  reg [31:0] ur_rdata_q;
  reg [NPORT*LR_WORD_W-1:0] qw_start_q;
  reg [NPORT*LR_WORD_W-1:0] qw_length_q;

  // push in flight, one at a time
  reg [2:0] push_stage_q;
  reg push_kind_q;
  reg [LR_PORT_W-1:0] push_port_q;
  reg [ROW_W-1:0] push_row_q;
  reg [LR_ALLOC_W-1:0] push_alloc_q;

  // job of the check and the lookup
  reg job_map_q;
  reg [LR_PORT_W-1:0] job_port_q;
  reg check_start_q;
  reg [NPORT*LR_FTAG_W-1:0] ev_ftag_q;

  // accepted windows: valid bits, and fields kept past a clear
  reg [NPORT*LR_QW_MAX-1:0] win_valid_q;
  reg [NPORT*LR_QW_MAX*FIELD_W-1:0] win_field_q;
  reg [NPORT-1:0] win_swap_q;
  reg [LR_WORD_W-1:0] job_win_words_q;
  reg [1:0] job_win_count_q;
  reg job_win_valid_q;

  // PLOAM lookup pipeline
  reg look_rd_q;
  reg [LR_PORT_W-1:0] look_port_q;
  reg [LR_ALLOC_W-1:0] look_index_q;
  reg look_hit_q;
  reg look_flag_q;

  // check
  wire check_busy;
  wire check_done;
  wire [DEPTH-1:0] check_accept;
  wire [DEPTH-1:0] check_reject;
  wire [1:0] check_win_count;
  wire check_win_swap;
  wire [LR_WORD_W-1:0] check_win_words;
  wire [WIN_W-1:0] check_win_list;
  wire [DEPTH*LR_ALLOC_W-1:0] check_reject_alloc;
  wire check_ram_re;
  wire [ROW_W-1:0] check_ram_row;
  wire [LR_QWN_QW_W-1:0] win_ram_rdata;
  wire [2:0] check_eighth;

  // one-hot ports of the register access, the job start and the running job
  wire [NPORT-1:0] ur_port_hot;
  wire [NPORT-1:0] start_port_hot;
  wire [NPORT-1:0] job_port_hot;
  genvar hot;
  generate
    for (hot = 0; hot < NPORT; hot = hot + 1) begin : g_hot
      assign ur_port_hot[hot] = (csr_ur_port == hot);
      assign start_port_hot[hot] = (job_port == hot);
      assign job_port_hot[hot] = (job_port_q == hot);
    end
  endgenerate

  // a cut-off in the cycle after the job start must stop the check before it begins
  wire check_co = |(co & job_port_hot);
  wire check_abandon = (check_busy || check_start_q) && check_co;

  // decode the access
  wire ur_req = csr_ur_req[LR_UR_QWN];
  wire [5:0] ur_word = csr_ur_addr[7:2];
  wire ur_port_ok = ({1'b0, csr_ur_port} < PORT_LIMIT);
  wire [31:0] ur_mask = {
    {8{csr_ur_strb[3]}}, {8{csr_ur_strb[2]}}, {8{csr_ur_strb[1]}}, {8{csr_ur_strb[0]}}
  };
  wire [31:0] ur_value = csr_ur_wdata & ur_mask;
  wire [LR_ALLOC_W-1:0] ur_alloc = ur_value[LR_ALLOC_W-1:0];

  // registers and counts of the accessed port
  reg [LR_WORD_W-1:0] ur_qw_start;
  reg [LR_WORD_W-1:0] ur_qw_length;
  reg [LEVEL_W-1:0] ur_qw_held;
  reg [LEVEL_W-1:0] ur_qw_taken;
  reg [LEVEL_W-1:0] ur_pl_held;
  reg [LEVEL_W-1:0] ur_pl_taken;
  reg [DEPTH-1:0] ur_rows_used;
  integer ur_index;
  integer ur_slot;
  always @(*) begin
    ur_qw_start = {LR_WORD_W{1'b0}};
    ur_qw_length = {LR_WORD_W{1'b0}};
    ur_qw_held = {LEVEL_W{1'b0}};
    ur_qw_taken = {LEVEL_W{1'b0}};
    ur_pl_held = {LEVEL_W{1'b0}};
    ur_pl_taken = {LEVEL_W{1'b0}};
    ur_rows_used = {DEPTH{1'b0}};
    for (ur_index = 0; ur_index < NPORT; ur_index = ur_index + 1) begin
      if (ur_port_hot[ur_index]) begin
        ur_qw_start = ur_qw_start | qw_start_q[ur_index*LR_WORD_W+:LR_WORD_W];
        ur_qw_length = ur_qw_length | qw_length_q[ur_index*LR_WORD_W+:LR_WORD_W];
        ur_qw_held = ur_qw_held | qw_level[ur_index*LEVEL_W+:LEVEL_W];
        ur_qw_taken = ur_qw_taken | qw_taken[ur_index*LEVEL_W+:LEVEL_W];
        ur_pl_held = ur_pl_held | pl_level[ur_index*LEVEL_W+:LEVEL_W];
        ur_pl_taken = ur_pl_taken | pl_taken[ur_index*LEVEL_W+:LEVEL_W];
      end
      for (ur_slot = 0; ur_slot < DEPTH; ur_slot = ur_slot + 1) begin
        if (ur_port_hot[ur_index] && qw_valid[ur_index*DEPTH+ur_slot]) begin
          ur_rows_used[qw_row[(ur_index*DEPTH+ur_slot)*ROW_W+:ROW_W]] = 1'b1;
        end
      end
    end
  end
  wire [LR_WORD_W-1:0] ur_merge_start = (ur_qw_start & ~ur_mask[15:0]) | ur_value[15:0];
  wire [LR_WORD_W-1:0] ur_merge_length = (ur_qw_length & ~ur_mask[15:0]) | ur_value[15:0];

  // fields outside the register offsets, the frame tag and the job row
  wire ur_unused = |{csr_ur_addr[LR_UR_ADDR_W-1:8], csr_ur_addr[1:0], ur_value[31:LR_WORD_W],
                     job_frame[LR_FNUM_W-1:LR_FTAG_W], job_bank, csr_job_cfg[LR_JC_DBA_LSB+:LR_DBA_W]};

  // levels with the push in flight
  wire push_busy = |push_stage_q;
  wire push_here = push_busy && (push_port_q == csr_ur_port);
  wire [LEVEL_W-1:0] ur_qw_level = ur_qw_held +
      {{(LEVEL_W - 1) {1'b0}}, push_here && (push_kind_q == PUSH_QW)};
  wire [LEVEL_W-1:0] ur_pl_level = ur_pl_held +
      {{(LEVEL_W - 1) {1'b0}}, push_here && (push_kind_q == PUSH_PLOAM)};

  // push checks
  wire ur_alloc_ok = ({1'b0, ur_alloc} < ALLOC_LIMIT);
  wire [LR_WORD_W:0] ur_qw_end = {1'b0, ur_qw_start} + {1'b0, ur_qw_length};
  wire qw_push_ok = (ur_qw_level < FULL_LEVEL) && (ur_qw_length >= MIN_LENGTH) &&
      (ur_qw_end <= FRAME_END) && ur_alloc_ok;
  wire pl_push_ok = (ur_pl_level < FULL_LEVEL) && ur_alloc_ok;

  reg ur_err;
  reg [31:0] ur_rdata;
  reg ur_push_qw;
  reg ur_push_pl;
  always @(*) begin
    ur_err = 1'b0;
    ur_rdata = 32'd0;
    ur_push_qw = 1'b0;
    ur_push_pl = 1'b0;
    if (!ur_port_ok) begin
      ur_err = 1'b1;
    end else begin
      case (ur_word)
        W_QW_START: begin
          ur_rdata[LR_WORD_W-1:0] = ur_qw_start;
        end
        W_QW_LENGTH: begin
          ur_rdata[LR_WORD_W-1:0] = ur_qw_length;
        end
        W_QW_PUSH: begin
          ur_push_qw = csr_ur_write && qw_push_ok;
          ur_err = csr_ur_write && !qw_push_ok;
        end
        W_PLOAM_PUSH: begin
          ur_push_pl = csr_ur_write && pl_push_ok;
          ur_err = csr_ur_write && !pl_push_ok;
        end
        W_REQ_STATUS: begin
          ur_err = csr_ur_write;
          if (!csr_ur_write) begin
            ur_rdata[LR_QWN_RS_QW_LEVEL_LSB+:LEVEL_W] = ur_qw_level;
            ur_rdata[LR_QWN_RS_QW_TAKEN_LSB+:LEVEL_W] = ur_qw_taken;
            ur_rdata[LR_QWN_RS_PL_LEVEL_LSB+:LEVEL_W] = ur_pl_level;
            ur_rdata[LR_QWN_RS_PL_TAKEN_LSB+:LEVEL_W] = ur_pl_taken;
          end
        end
        default: begin
          ur_err = 1'b1;
        end
      endcase
    end
  end

  // answer the access and keep the window registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ur_done_q <= 1'b0;
      ur_err_q <= 1'b0;
      ur_rdata_q <= 32'd0;
      qw_start_q <= {NPORT * LR_WORD_W{1'b0}};
      qw_length_q <= {NPORT * LR_WORD_W{1'b0}};
    end else begin
      ur_done_q  <= ur_req;
      ur_err_q   <= ur_req && ur_err;
      ur_rdata_q <= (ur_req && !csr_ur_write && !ur_err) ? ur_rdata : 32'd0;
      if (ur_req && csr_ur_write && ur_port_ok && (ur_word == W_QW_START)) begin
        qw_start_q[csr_ur_port*LR_WORD_W+:LR_WORD_W] <= ur_merge_start;
      end
      if (ur_req && csr_ur_write && ur_port_ok && (ur_word == W_QW_LENGTH)) begin
        qw_length_q[csr_ur_port*LR_WORD_W+:LR_WORD_W] <= ur_merge_length;
      end
    end
  end

  // A window push is written to the lowest RAM row of its port that no held
  // request uses, in the access cycle. Its queue entry follows three cycles
  // later, after the APB access completes.
  wire ur_push = ur_req && (ur_push_qw || ur_push_pl);
  reg [ROW_W-1:0] ur_push_row;
  integer row_slot;
  always @(*) begin
    ur_push_row = {ROW_W{1'b0}};
    for (row_slot = DEPTH - 1; row_slot >= 0; row_slot = row_slot - 1) begin
      if (!ur_rows_used[row_slot]) begin
        ur_push_row = row_slot[ROW_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_stage_q <= 3'd0;
      push_kind_q  <= PUSH_QW;
      push_port_q  <= {LR_PORT_W{1'b0}};
      push_row_q   <= {ROW_W{1'b0}};
    end else begin
      push_stage_q <= {push_stage_q[1:0], ur_push};
      if (ur_push) begin
        push_kind_q <= ur_push_pl ? PUSH_PLOAM : PUSH_QW;
        push_port_q <= csr_ur_port;
        push_row_q  <= ur_push_row;
      end
    end
  end

  // allocation of a PLOAM push, data only
  always @(posedge clk) begin
    if (ur_push) begin
      push_alloc_q <= ur_alloc;
    end
  end

  // latch the job and start the window check of a map job
  wire map_start = job_start && (job_kind == LR_JOB_MAP);
  integer win_port;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_map_q <= 1'b0;
      job_port_q <= {LR_PORT_W{1'b0}};
      check_start_q <= 1'b0;
      ev_ftag_q <= {NPORT * LR_FTAG_W{1'b0}};
      win_valid_q <= {NPORT * LR_QW_MAX{1'b0}};
      win_swap_q <= {NPORT{1'b0}};
      job_win_words_q <= {LR_WORD_W{1'b0}};
      job_win_count_q <= 2'd0;
      job_win_valid_q <= 1'b0;
    end else begin
      check_start_q <= map_start;
      if (job_start) begin
        job_map_q <= (job_kind == LR_JOB_MAP);
        job_port_q <= job_port;
        job_win_words_q <= {LR_WORD_W{1'b0}};
        job_win_count_q <= 2'd0;
        job_win_valid_q <= 1'b0;
      end
      for (win_port = 0; win_port < NPORT; win_port = win_port + 1) begin
        if (job_start && start_port_hot[win_port]) begin
          win_valid_q[win_port*LR_QW_MAX+:LR_QW_MAX] <= {LR_QW_MAX{1'b0}};
        end
        if (map_start && start_port_hot[win_port]) begin
          ev_ftag_q[win_port*LR_FTAG_W+:LR_FTAG_W] <= job_frame[LR_FTAG_W-1:0] + 1'b1;
        end
        if (check_done && job_port_hot[win_port]) begin
          win_valid_q[win_port*LR_QW_MAX] <= check_win_list[LR_QWE_VALID];
          win_valid_q[win_port*LR_QW_MAX+1] <= check_win_list[LR_QWE_W+LR_QWE_VALID];
          win_swap_q[win_port] <= check_win_swap;
        end
      end
      if (check_done) begin
        job_win_words_q <= check_win_words;
        job_win_count_q <= check_win_count;
        job_win_valid_q <= 1'b1;
      end
    end
  end

  // window fields, data only
  integer field_port;
  always @(posedge clk) begin
    for (field_port = 0; field_port < NPORT; field_port = field_port + 1) begin
      if (check_done && job_port_hot[field_port]) begin
        win_field_q[(field_port*LR_QW_MAX)*FIELD_W+:FIELD_W] <= check_win_list[1+:FIELD_W];
        win_field_q[(field_port*LR_QW_MAX+1)*FIELD_W+:FIELD_W] <=
            check_win_list[LR_QWE_W+1+:FIELD_W];
      end
    end
  end

  // Take the job's configuration from the row that lr_csr holds for the
  // job, and the cluster length of the eighth the check places.
  wire [LR_NPROF*LR_JC_OH_W-1:0] cfg_oh = csr_job_cfg[LR_JC_OH_LSB+:LR_NPROF*LR_JC_OH_W];
  wire [LR_WORD_W-1:0] cfg_cap = csr_job_cfg[LR_JC_CAP_LSB+:LR_WORD_W];
  reg [LR_WORD_W-1:0] cfg_cluster;
  reg [LR_GCNT_W-1:0] job_room_grants;
  reg [LR_GCNT_W-1:0] job_room_bursts;
  reg [DEPTH-1:0] check_ready;
  reg [DEPTH*ROW_W-1:0] check_rows;
  integer cfg_index;
  integer cfg_eighth;
  integer ready_slot;
  always @(*) begin
    cfg_cluster = {LR_WORD_W{1'b0}};
    for (cfg_eighth = 0; cfg_eighth < 8; cfg_eighth = cfg_eighth + 1) begin
      if (check_eighth == cfg_eighth[2:0]) begin
        cfg_cluster[0+:LR_JC_CLUSTER_W] =
            csr_job_cfg[LR_JC_CLUSTER_LSB+cfg_eighth*LR_JC_CLUSTER_W+:LR_JC_CLUSTER_W];
      end
    end

    // room and READY window requests of the job's port
    job_room_grants = {LR_GCNT_W{1'b0}};
    job_room_bursts = {LR_GCNT_W{1'b0}};
    check_ready = {DEPTH{1'b0}};
    check_rows = {DEPTH * ROW_W{1'b0}};
    for (cfg_index = 0; cfg_index < NPORT; cfg_index = cfg_index + 1) begin
      if (job_port_hot[cfg_index]) begin
        job_room_grants = job_room_grants | csr_room_grants[cfg_index*LR_GCNT_W+:LR_GCNT_W];
        job_room_bursts = job_room_bursts | csr_room_bursts[cfg_index*LR_GCNT_W+:LR_GCNT_W];
        check_rows = check_rows | qw_row[cfg_index*DEPTH*ROW_W+:DEPTH*ROW_W];
      end
      for (ready_slot = 0; ready_slot < DEPTH; ready_slot = ready_slot + 1) begin
        check_ready[ready_slot] = check_ready[ready_slot] | (job_port_hot[cfg_index] &&
            qw_valid[cfg_index*DEPTH+ready_slot] &&
            (qw_state[(cfg_index*DEPTH+ready_slot)*2+:2] == LR_QWN_READY));
      end
    end
  end

  lr_qwn_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(check_start_q),
      .abandon(check_abandon),
      .cfg_oh(cfg_oh),
      .cfg_cap(cfg_cap),
      .cfg_cluster(cfg_cluster),
      .cfg_eighth(check_eighth),
      .room_grants(job_room_grants),
      .room_bursts(job_room_bursts),
      .cand_ready(check_ready & {DEPTH{asg_job_round}}),
      .cand_row(check_rows),
      .ram_re(check_ram_re),
      .ram_row(check_ram_row),
      .cand_entry(win_ram_rdata),
      .busy(check_busy),
      .done(check_done),
      .accept_mask(check_accept),
      .reject_mask(check_reject),
      .reject_alloc(check_reject_alloc),
      .win_count(check_win_count),
      .win_swap(check_win_swap),
      .win_words(check_win_words),
      .win_list(check_win_list)
  );

  // window requests of every port in one RAM, four rows per port
  wire win_push = ur_req && ur_push_qw;
  wire [LR_QWN_QW_W-1:0] win_wdata = {ur_qw_end[LR_WORD_W-1:0], ur_qw_length, ur_qw_start, ur_alloc};
  wire [RAM_ADDR_W-1:0] win_raddr = {{(RAM_ADDR_W - LR_PORT_W - ROW_W) {1'b0}}, job_port_q, check_ram_row};
  wire [RAM_ADDR_W-1:0] win_waddr = {{(RAM_ADDR_W - LR_PORT_W - ROW_W) {1'b0}}, csr_ur_port, ur_push_row};

  lr_tpram #(
      .DEPTH(LR_QWN_RAM_ROWS),
      .WIDTH(LR_QWN_QW_W)
  ) u_win_ram (
      .clk(clk),
      .ram_re(check_ram_re),
      .ram_raddr(win_raddr),
      .ram_rdata(win_ram_rdata),
      .ram_we(win_push),
      .ram_waddr(win_waddr),
      .ram_wdata(win_wdata)
  );

  // PLOAM requests of the running job's port. Pass 1 reads, grant records
  // and drops never come in a job start cycle, and each port takes its own
  // requests at its map start.
  reg [DEPTH-1:0] job_pl_valid;
  reg [2*DEPTH-1:0] job_pl_state;
  reg [DEPTH*LR_ALLOC_W-1:0] job_pl_data;
  integer pl_port;
  always @(*) begin
    job_pl_valid = {DEPTH{1'b0}};
    job_pl_state = {2 * DEPTH{1'b0}};
    job_pl_data = {DEPTH * LR_ALLOC_W{1'b0}};
    for (pl_port = 0; pl_port < NPORT; pl_port = pl_port + 1) begin
      if (job_port_hot[pl_port]) begin
        job_pl_valid = job_pl_valid | pl_valid[pl_port*DEPTH+:DEPTH];
        job_pl_state = job_pl_state | pl_state[pl_port*2*DEPTH+:2*DEPTH];
        job_pl_data = job_pl_data | pl_data[pl_port*DEPTH*LR_ALLOC_W+:DEPTH*LR_ALLOC_W];
      end
    end
  end

  wire [DEPTH-1:0] job_pl_taken;
  wire [DEPTH-1:0] job_plan_hit;
  wire [DEPTH-1:0] job_drop_hit;

  genvar pl_slot;
  generate
    for (pl_slot = 0; pl_slot < DEPTH; pl_slot = pl_slot + 1) begin : g_job_pl
      assign job_pl_taken[pl_slot] = job_pl_valid[pl_slot] &&
          (job_pl_state[pl_slot*2+:2] == LR_QWN_TAKEN);
      assign job_plan_hit[pl_slot] = job_pl_taken[pl_slot] && asg_gr_valid &&
          asg_gr_data[LR_GR_PLOAM] && job_map_q &&
          (asg_gr_data[LR_GR_ALLOC_LSB+:LR_ALLOC_W] == job_pl_data[pl_slot*LR_ALLOC_W+:LR_ALLOC_W]);
      assign job_drop_hit[pl_slot] = job_pl_taken[pl_slot] && asg_ploam_drop_valid && job_map_q &&
          (asg_ploam_drop_port == job_port_q) &&
          (asg_ploam_drop_alloc == job_pl_data[pl_slot*LR_ALLOC_W+:LR_ALLOC_W]);
    end
  endgenerate

  // Rejected windows of the last check, one port at a time. The allocations
  // stay in the check until its next result, long after the last event.
  reg [DEPTH-1:0] rej_mask_q;
  reg [LR_PORT_W-1:0] rej_port_q;
  wire [DEPTH-1:0] rej_first = rej_mask_q & (~rej_mask_q + 1'b1);
  reg [LR_ALLOC_W-1:0] rej_alloc;
  integer rej_slot;
  always @(*) begin
    rej_alloc = {LR_ALLOC_W{1'b0}};
    for (rej_slot = 0; rej_slot < DEPTH; rej_slot = rej_slot + 1) begin
      if (rej_first[rej_slot]) begin
        rej_alloc = rej_alloc | check_reject_alloc[rej_slot*LR_ALLOC_W+:LR_ALLOC_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_mask_q <= {DEPTH{1'b0}};
      rej_port_q <= {LR_PORT_W{1'b0}};
    end else if (check_done) begin
      rej_mask_q <= check_reject;
      rej_port_q <= job_port_q;
    end else begin
      rej_mask_q <= rej_mask_q & ~rej_first;
    end
  end

  // per-port queues and event buffers
  genvar port;
  generate
    for (port = 0; port < NPORT; port = port + 1) begin : g_port
      lr_qwn_port u_port (
          .clk(clk),
          .rst_n(rst_n),
          .fs(fs[port]),
          .job_here(job_port_hot[port]),
          .map_start_here(map_start && start_port_hot[port]),
          .check_done(check_done && job_port_hot[port]),
          .check_accept(check_accept),
          .check_reject(check_reject),
          .co_valid(map_co_valid[port]),
          .co_is_used(map_co_used[port]),
          .push_land(push_stage_q[2] && (push_port_q == port)),
          .push_kind(push_kind_q),
          .push_row(push_row_q),
          .push_alloc(push_alloc_q),
          .job_plan_hit(job_plan_hit),
          .job_drop_hit(job_drop_hit),
          .drop_reason(asg_ploam_drop_reason),
          .rej_here((rej_port_q == port) && (rej_mask_q != 0)),
          .rej_alloc(rej_alloc),
          .win_swap(win_swap_q[port]),
          .win_valid(win_valid_q[port*LR_QW_MAX+:LR_QW_MAX]),
          .win_field(win_field_q[port*LR_QW_MAX*FIELD_W+:LR_QW_MAX*FIELD_W]),
          .ev_ftag(ev_ftag_q[port*LR_FTAG_W+:LR_FTAG_W]),
          .qw_valid(qw_valid[port*DEPTH+:DEPTH]),
          .qw_state(qw_state[port*2*DEPTH+:2*DEPTH]),
          .qw_row(qw_row[port*DEPTH*ROW_W+:DEPTH*ROW_W]),
          .qw_level(qw_level[port*LEVEL_W+:LEVEL_W]),
          .qw_taken(qw_taken[port*LEVEL_W+:LEVEL_W]),
          .pl_valid(pl_valid[port*DEPTH+:DEPTH]),
          .pl_state(pl_state[port*2*DEPTH+:2*DEPTH]),
          .pl_data(pl_data[port*DEPTH*LR_ALLOC_W+:DEPTH*LR_ALLOC_W]),
          .pl_level(pl_level[port*LEVEL_W+:LEVEL_W]),
          .pl_taken(pl_taken[port*LEVEL_W+:LEVEL_W]),
          .win(qwn_win[port*LR_QW_MAX*LR_QWE_W+:LR_QW_MAX*LR_QWE_W]),
          .ev_valid(qwn_ev_valid[port]),
          .ev_data(qwn_ev_data[port*LR_EV_W+:LR_EV_W])
      );
    end
  endgenerate

  // look up the PLOAM requests taken by the running map job
  reg look_match;
  integer look_slot;
  always @(*) begin
    look_match = 1'b0;
    for (look_slot = 0; look_slot < DEPTH; look_slot = look_slot + 1) begin
      if (job_pl_taken[look_slot] &&
          (job_pl_data[look_slot*LR_ALLOC_W+:LR_ALLOC_W] == look_index_q)) begin
        look_match = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_rd_q <= 1'b0;
      look_port_q <= {LR_PORT_W{1'b0}};
      look_index_q <= {LR_ALLOC_W{1'b0}};
      look_hit_q <= 1'b0;
      look_flag_q <= 1'b0;
    end else begin
      look_rd_q <= asg_p1_rd;
      look_port_q <= asg_p1_port;
      look_index_q <= asg_p1_index;
      look_hit_q <= look_rd_q && job_map_q && (look_port_q == job_port_q) && look_match;
      look_flag_q <= look_hit_q;
    end
  end

  assign qwn_ur_done = ur_done_q;
  assign qwn_ur_rdata = ur_rdata_q;
  assign qwn_ur_err = ur_err_q;
  assign qwn_p1_flags = {{(LR_QF_W - 1) {1'b0}}, look_flag_q} << LR_QF_PLOAM;
  assign qwn_job_win_words = job_win_words_q;
  assign qwn_job_win_count = job_win_count_q;
  assign qwn_job_win_valid = job_win_valid_q;

endmodule

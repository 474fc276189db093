// Burst planner
module lr_bpl #(
    parameter integer NPORT  = 4,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    co,
    asg_plan_start,
    asg_plan_port,
    asg_plan_kind,
    asg_plan_bank,
    asg_plan_frame,
    asg_gr_valid,
    asg_gr_data,
    asg_plan_end,
    csr_job_cfg,
    qwn_win,
    bpl_busy,
    bpl_wr_en,
    bpl_wr_port,
    bpl_wr_kind,
    bpl_wr_addr,
    bpl_wr_data,
    bpl_done,
    bpl_done_port,
    bpl_done_kind,
    bpl_done_len,
    bpl_done_ok,
    bpl_done_bank
);

  `include "lr_defs.vh"
  `include "lr_bpl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NPORT-1:0] co;

  // plan from lr_asg
  input wire asg_plan_start;
  input wire [LR_PORT_W-1:0] asg_plan_port;
  input wire asg_plan_kind;
  input wire asg_plan_bank;
  input wire [LR_FNUM_W-1:0] asg_plan_frame;
  input wire asg_gr_valid;
  input wire [LR_GR_W-1:0] asg_gr_data;
  input wire asg_plan_end;
  input wire [LR_JC_W-1:0] csr_job_cfg;
  input wire [NPORT*LR_QW_MAX*LR_QWE_W-1:0] qwn_win;
  output wire bpl_busy;

  // descriptor writes into the region lr_map assigns to the kind
  output wire bpl_wr_en;
  output wire [LR_PORT_W-1:0] bpl_wr_port;
  output wire bpl_wr_kind;
  output wire [LR_GIDX_W-1:0] bpl_wr_addr;
  output wire [LR_ME_W-1:0] bpl_wr_data;
  output wire bpl_done;
  output wire [LR_PORT_W-1:0] bpl_done_port;
  output wire bpl_done_kind;
  output wire [LR_GCNT_W-1:0] bpl_done_len;
  output wire bpl_done_ok;
  output wire bpl_done_bank;

  localparam integer GL_DEPTH = 1 << $clog2(NGRANT + NONU);
  localparam integer LINK_W = $clog2(GL_DEPTH);
  localparam integer ORDER_W = $clog2(NONU + 1);
  localparam integer ONU_IDX_W = (NONU > 1) ? $clog2(NONU) : 1;
  localparam integer GL_W = LR_BPL_REC_W + 2 * LINK_W + LR_BPL_NLIST * (LINK_W + 1) + ONU_IDX_W;
  localparam integer OH_W = LR_BPL_OH_W;
  localparam integer LIST_BANK_DEPTH = (GL_DEPTH > 256) ? 256 : GL_DEPTH;
  localparam integer LIST_BANKS = GL_DEPTH / LIST_BANK_DEPTH;
  localparam integer BANK_SEL_W = (LIST_BANKS > 1) ? $clog2(LIST_BANKS) : 1;
  localparam integer LEN_W = LR_BPL_LEN_W;

  // plan states
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_INGEST = 2'd1;
  localparam [1:0] T_DRAIN = 2'd2;
  localparam [1:0] T_WALK = 2'd3;

  integer i;

  reg [1:0] st_q;
  reg [LR_PORT_W-1:0] plan_port_q;
  reg plan_kind_q;
  reg plan_bank_q;
  reg [LR_NPROF*OH_W-1:0] oh_table_q;
  reg [LR_QW_MAX*LR_QWE_W-1:0] plan_win_q;
  reg skip_q;
  reg done_q;
  reg [LR_GCNT_W-1:0] done_len_q;
  reg done_ok_q;

  wire ing_ram_we;
  wire [LINK_W-1:0] ing_ram_addr;
  wire [GL_W-1:0] ing_ram_wdata;
  wire ing_idle;
  wire [LINK_W:0] ing_free;
  wire [8*LEN_W-1:0] ing_len;
  wire [8*LR_GCNT_W-1:0] ing_cnt;
  wire [LR_BPL_NLIST*LINK_W-1:0] ing_anc_tail;
  wire [LR_BPL_NLIST-1:0] ing_anc_tail_valid;
  wire [ORDER_W-1:0] ing_order_cnt;
  wire walk_tail_rd;
  wire [LR_ONU_W-1:0] walk_onu;
  wire [LINK_W-1:0] ing_onu_tail;
  wire walk_ram_rd;
  wire [LINK_W-1:0] walk_ram_addr;
  wire [GL_W-1:0] ram_rdata;
  wire walk_wr_en;
  wire [LR_GIDX_W-1:0] walk_wr_addr;
  wire [LR_ME_W-1:0] walk_wr_data;
  wire walk_wr_first;
  wire [OH_W-1:0] walk_wr_oh;
  wire walk_done;
  wire [LR_GCNT_W-1:0] walk_len;
  wire lay_done;
  wire [3:0] lay_nobs;
  wire [3:0] walk_obs_index;
  wire walk_obs_next;
  wire [LEN_W-1:0] lay_obs_start;
  wire [LEN_W-1:0] lay_obs_end;
  wire [LEN_W-1:0] lay_obs_next_start;
  wire [2:0] lay_obs_eighth;
  wire lay_obs_window;
  wire [LR_ALLOC_W-1:0] lay_obs_alloc;

  // cut-off of the plan's port
  reg co_hit;
  always @(*) begin
    co_hit = 1'b0;
    for (i = 0; i < NPORT; i = i + 1) begin
      if (plan_port_q == i[LR_PORT_W-1:0]) begin
        co_hit = co[i];
      end
    end
  end

  wire plan_open = asg_plan_start && (st_q == T_IDLE);
  wire abort = (st_q != T_IDLE) && (plan_kind_q == LR_JOB_MAP) && co_hit;
  wire ing_valid = asg_gr_valid && ((st_q == T_INGEST) || plan_open);
  wire walk_start = (st_q == T_DRAIN) && ing_idle && !abort;

  // Select the windows of the plan's port as a one-hot AND-OR tree. The
  // profile overheads come with the job row that lr_csr holds for the job
  // of lr_asg, which is the job being planned.
  localparam integer WIN_ALL_W = LR_QW_MAX * LR_QWE_W;
  reg [ WIN_ALL_W-1:0] plan_win;
  always @(*) begin
    plan_win  = {WIN_ALL_W{1'b0}};
    for (i = 0; i < NPORT; i = i + 1) begin
      plan_win = plan_win | (qwn_win[i*WIN_ALL_W+:WIN_ALL_W] & {WIN_ALL_W{asg_plan_port == i[LR_PORT_W-1:0]}});
    end
  end

  // overheads of the plan's profiles
  reg [LR_NPROF*OH_W-1:0] plan_oh;
  always @(*) begin
    for (i = 0; i < LR_NPROF; i = i + 1) begin
      plan_oh[i*OH_W+:OH_W] = {{(OH_W - LR_JC_OH_W) {1'b0}},
          csr_job_cfg[LR_JC_OH_LSB+i*LR_JC_OH_W+:LR_JC_OH_W]};
    end
  end

  // Keep the windows as lr_qwn gives them. The layout takes the valid ones in
  // entry order, and a fallback-kind plan has none.
  reg [WIN_ALL_W-1:0] plan_win_live;
  always @(*) begin
    plan_win_live = plan_win;
    for (i = 0; i < LR_QW_MAX; i = i + 1) begin
      plan_win_live[i*LR_QWE_W+LR_QWE_VALID] = plan_win[i*LR_QWE_W+LR_QWE_VALID]
          && (asg_plan_kind == LR_JOB_MAP);
    end
  end

  // plan control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= T_IDLE;
      plan_port_q <= {LR_PORT_W{1'b0}};
      plan_kind_q <= LR_JOB_MAP;
      plan_bank_q <= 1'b0;
      skip_q <= 1'b0;
      done_q <= 1'b0;
      done_len_q <= {LR_GCNT_W{1'b0}};
      done_ok_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (asg_plan_end || asg_plan_start) begin
        skip_q <= 1'b0;
      end
      if (abort) begin
        st_q <= T_IDLE;
        skip_q <= (st_q == T_INGEST) && !asg_plan_end;
        done_q <= 1'b1;
        done_len_q <= {LR_GCNT_W{1'b0}};
        done_ok_q <= 1'b0;
      end else begin
        case (st_q)
          T_IDLE: begin
            if (plan_open) begin
              st_q <= asg_plan_end ? T_DRAIN : T_INGEST;
              plan_port_q <= asg_plan_port;
              plan_kind_q <= asg_plan_kind;
              plan_bank_q <= asg_plan_bank;
            end
          end
          T_INGEST: begin
            if (asg_plan_end) begin
              st_q <= T_DRAIN;
            end
          end
          T_DRAIN: begin
            if (walk_start) begin
              st_q <= T_WALK;
            end
          end
          default: begin
            if (walk_done) begin
              st_q <= T_IDLE;
              done_q <= 1'b1;
              done_len_q <= walk_len;
              done_ok_q <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // profile overheads and windows, held for the plan
  always @(posedge clk) begin
    if (plan_open) begin
      oh_table_q <= plan_oh;
      plan_win_q <= plan_win_live;
    end
  end

  // The grant list is written while records arrive and read by the walk.
  // Past one macro depth it is split into banks of that depth here, so that
  // the read select is a registered one-hot AND-OR rather than the row mux of
  // the RAM wrapper.
  wire list_ce = ing_ram_we || walk_ram_rd;
  wire [LINK_W-1:0] list_addr = ing_ram_we ? ing_ram_addr : walk_ram_addr;

  generate
    if (LIST_BANKS == 1) begin : g_list
      lr_spram #(
          .DEPTH(GL_DEPTH),
          .WIDTH(GL_W)
      ) u_list (
          .clk(clk),
          .ram_ce(list_ce),
          .ram_we(ing_ram_we),
          .ram_addr(list_addr),
          .ram_wdata(ing_ram_wdata),
          .ram_rdata(ram_rdata)
      );
    end else begin : g_banks
      localparam integer BANK_ADDR_W = LINK_W - BANK_SEL_W;
      wire [BANK_SEL_W-1:0] bank_sel = list_addr[LINK_W-1:BANK_ADDR_W];
      wire [LIST_BANKS*GL_W-1:0] bank_rdata;
      reg [LIST_BANKS-1:0] read_bank_q;
      reg [GL_W-1:0] list_rdata;
      genvar bank;

      for (bank = 0; bank < LIST_BANKS; bank = bank + 1) begin : g_bank
        lr_spram #(
            .DEPTH(LIST_BANK_DEPTH),
            .WIDTH(GL_W)
        ) u_list (
            .clk(clk),
            .ram_ce(list_ce && (bank_sel == bank)),
            .ram_we(ing_ram_we),
            .ram_addr(list_addr[BANK_ADDR_W-1:0]),
            .ram_wdata(ing_ram_wdata),
            .ram_rdata(bank_rdata[bank*GL_W+:GL_W])
        );
      end

      // remember the bank of the last read
      always @(posedge clk) begin
        if (walk_ram_rd && !ing_ram_we) begin
          for (i = 0; i < LIST_BANKS; i = i + 1) begin
            read_bank_q[i] <= bank_sel == i[BANK_SEL_W-1:0];
          end
        end
      end

      always @(*) begin
        list_rdata = {GL_W{1'b0}};
        for (i = 0; i < LIST_BANKS; i = i + 1) begin
          list_rdata = list_rdata | (bank_rdata[i*GL_W+:GL_W] & {GL_W{read_bank_q[i]}});
        end
      end
      assign ram_rdata = list_rdata;
    end
  endgenerate

  lr_bpl_ingest #(
      .NONU  (NONU),
      .LINK_W(LINK_W)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .ing_clear(plan_open),
      .ing_valid(ing_valid),
      .ing_data(asg_gr_data),
      .ing_oh_table(oh_table_q),
      .ing_ram_we(ing_ram_we),
      .ing_ram_addr(ing_ram_addr),
      .ing_ram_wdata(ing_ram_wdata),
      .ing_idle(ing_idle),
      .ing_free(ing_free),
      .ing_len(ing_len),
      .ing_cnt(ing_cnt),
      .ing_anc_tail(ing_anc_tail),
      .ing_anc_tail_valid(ing_anc_tail_valid),
      .ing_order_cnt(ing_order_cnt),
      .walk_tail_rd(walk_tail_rd),
      .walk_onu(walk_onu),
      .ing_onu_tail(ing_onu_tail)
  );

  lr_bpl_layout u_layout (
      .clk(clk),
      .rst_n(rst_n),
      .lay_clear(abort),
      .lay_start(walk_start),
      .ing_len(ing_len),
      .ing_cnt(ing_cnt),
      .lay_win(plan_win_q),
      .lay_done(lay_done),
      .lay_nobs(lay_nobs),
      .lay_index(walk_obs_index),
      .lay_advance(walk_obs_next),
      .lay_obs_start(lay_obs_start),
      .lay_obs_end(lay_obs_end),
      .lay_obs_next_start(lay_obs_next_start),
      .lay_obs_eighth(lay_obs_eighth),
      .lay_obs_window(lay_obs_window),
      .lay_obs_alloc(lay_obs_alloc)
  );

  lr_bpl_walk #(
      .NONU  (NONU),
      .LINK_W(LINK_W)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .walk_clear(abort),
      .walk_start(walk_start),
      .walk_oh_table(oh_table_q),
      .ing_cnt(ing_cnt),
      .ing_anc_tail(ing_anc_tail),
      .ing_order_cnt(ing_order_cnt),
      .walk_tail_rd(walk_tail_rd),
      .walk_onu(walk_onu),
      .ing_onu_tail(ing_onu_tail),
      .lay_done(lay_done),
      .lay_nobs(lay_nobs),
      .walk_obs_index(walk_obs_index),
      .walk_obs_next(walk_obs_next),
      .lay_obs_start(lay_obs_start),
      .lay_obs_end(lay_obs_end),
      .lay_obs_next_start(lay_obs_next_start),
      .lay_obs_eighth(lay_obs_eighth),
      .lay_obs_window(lay_obs_window),
      .lay_obs_alloc(lay_obs_alloc),
      .walk_ram_rd(walk_ram_rd),
      .walk_ram_addr(walk_ram_addr),
      .ram_rdata(ram_rdata),
      .walk_wr_en(walk_wr_en),
      .walk_wr_addr(walk_wr_addr),
      .walk_wr_data(walk_wr_data),
      .walk_wr_first(walk_wr_first),
      .walk_wr_oh(walk_wr_oh),
      .walk_done(walk_done),
      .walk_len(walk_len)
  );

  // Keep the checker-only signals and the frame number out of lint. NBURST
  // sizes only the bound checker.
  localparam integer BURST_LIMIT = NBURST;
  wire unused_bpl = ^{
    asg_plan_frame, ing_anc_tail_valid, walk_wr_first, walk_wr_oh, ing_free, skip_q, BURST_LIMIT[LR_GCNT_W-1:0]
  };

  assign bpl_busy = (st_q != T_IDLE) || done_q;
  assign bpl_wr_en = walk_wr_en;
  assign bpl_wr_port = plan_port_q;
  assign bpl_wr_kind = plan_kind_q;
  assign bpl_wr_addr = walk_wr_addr;
  assign bpl_wr_data = walk_wr_data;
  assign bpl_done = done_q;
  assign bpl_done_port = plan_port_q;
  assign bpl_done_kind = plan_kind_q;
  assign bpl_done_len = done_len_q;
  assign bpl_done_ok = done_ok_q;
  assign bpl_done_bank = plan_bank_q;

endmodule

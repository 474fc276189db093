// Job queue and slice arbiters
module lr_arb #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    init_done,
    fs,
    co,
    csr_bank,
    csr_frame_num,
    csr_dba_tag,
    csr_dba_first,
    csr_fbj_req,
    rpt_fs_ready,
    map_replay_busy,
    bpl_busy,
    map_standby_busy,
    asg_busy,
    asg_pass,
    asg_pass1_done,
    asg_job_done,
    job_start,
    job_port,
    job_kind,
    job_bank,
    job_frame,
    job_dba_tag,
    job_dba_first,
    job_abort,
    arb_fs_release,
    arb_bank_use,
    cfg_req,
    cfg_gnt,
    rpt_req,
    rpt_gnt
);

  `include "lr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // port strobes, registered at the top
  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;

  // frame state from lr_csr, valid from the cycle after fs
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;
  input wire [NPORT*LR_DTAG_W-1:0] csr_dba_tag;
  input wire [NPORT-1:0] csr_dba_first;
  input wire [NPORT-1:0] csr_fbj_req;

  // start conditions
  input wire [NPORT-1:0] rpt_fs_ready;
  input wire [NPORT-1:0] map_replay_busy;
  input wire bpl_busy;
  input wire [NPORT-1:0] map_standby_busy;

  // engine status
  input wire asg_busy;
  input wire [2:0] asg_pass;
  input wire asg_pass1_done;
  input wire asg_job_done;

  // job to the engine
  output wire job_start;
  output wire [LR_PORT_W-1:0] job_port;
  output wire job_kind;
  output wire job_bank;
  output wire [LR_FNUM_W-1:0] job_frame;
  output wire [LR_DTAG_W-1:0] job_dba_tag;
  output wire job_dba_first;
  output wire job_abort;

  // barrier release and bank use
  output wire [NPORT-1:0] arb_fs_release;
  output wire [2*NPORT-1:0] arb_bank_use;

  // slice arbitration
  input wire [NPORT*LR_CFG_NREQ-1:0] cfg_req;
  output wire [NPORT*LR_CFG_NREQ-1:0] cfg_gnt;
  input wire [NPORT*LR_RPT_NREQ-1:0] rpt_req;
  output wire [NPORT*LR_RPT_NREQ-1:0] rpt_gnt;

  localparam integer NSLOT = 2 * NPORT;
  localparam integer NREQ_MAX = (LR_CFG_NREQ > LR_RPT_NREQ) ? LR_CFG_NREQ : LR_RPT_NREQ;
  localparam integer COOL_W = 2;
  localparam [COOL_W-1:0] COOL_LOAD = NREQ_MAX[COOL_W-1:0] - 1'b1;
  localparam integer REL_W = 3;

  // job slots, map slots first, then fallback-build slots
  reg [NSLOT-1:0] arb_slot_valid_q;
  reg [NSLOT*NSLOT-1:0] arb_older_q;
  reg [NPORT-1:0] arb_map_bank_q;
  reg [NPORT*LR_FNUM_W-1:0] arb_map_frame_q;
  reg [NPORT*LR_DTAG_W-1:0] arb_map_dtag_q;
  reg [NPORT-1:0] arb_map_dfirst_q;
  reg [NPORT-1:0] arb_fs_d_q;

  // running job
  reg arb_running_q;
  reg [LR_PORT_W-1:0] arb_run_port_q;
  reg arb_run_kind_q;
  reg arb_run_bank_q;
  reg arb_run_p1done_q;
  reg arb_run_aborted_q;
  reg [NPORT-1:0] arb_run_hot_q;

  // per-port cool-down and release counters
  reg [NPORT*COOL_W-1:0] arb_cool_q;
  reg [NPORT*REL_W-1:0] arb_rel_cnt_q;

  reg [NPORT-1:0] arb_run_onehot;
  reg [NPORT-1:0] arb_in_p1;
  reg [NPORT-1:0] arb_cool_ok;
  reg [NSLOT-1:0] arb_slot_ready;
  reg [NSLOT-1:0] arb_slot_sel;
  reg [NSLOT-1:0] arb_slot_ins;
  reg [NSLOT-1:0] arb_slot_drop;
  reg [NSLOT-1:0] arb_slot_older;
  reg [NPORT*REL_W-1:0] arb_rel_events;
  wire arb_idle;
  wire arb_abort;
  reg [LR_PORT_W-1:0] arb_sel_port;
  reg arb_sel_kind;
  reg arb_sel_bank;
  reg [LR_FNUM_W-1:0] arb_sel_frame;
  reg [LR_DTAG_W-1:0] arb_sel_dtag;
  reg arb_sel_dfirst;
  reg [2*NPORT-1:0] arb_bank_use_c;
  integer port, p1_port, ready_port, event_port;
  integer slot, age_slot, latch_port, count_port;
  integer other, age_other, use_port;

  // pass 1 of each port and the cool-down after it
  always @(*) begin
    for (p1_port = 0; p1_port < NPORT; p1_port = p1_port + 1) begin
      arb_run_onehot[p1_port] = arb_run_hot_q[p1_port];
      arb_in_p1[p1_port] = arb_run_onehot[p1_port] && (asg_pass == LR_PASS_1);
      arb_cool_ok[p1_port] = (arb_cool_q[p1_port*COOL_W+:COOL_W] == {COOL_W{1'b0}});
    end
  end

  assign arb_idle = init_done && !arb_running_q && !asg_busy;

  // start conditions of each slot
  always @(*) begin
    for (ready_port = 0; ready_port < NPORT; ready_port = ready_port + 1) begin
      arb_slot_ready[ready_port] = arb_slot_valid_q[ready_port] && rpt_fs_ready[ready_port] &&
          !map_replay_busy[ready_port] && !co[ready_port] && arb_cool_ok[ready_port];
      arb_slot_ready[NPORT+ready_port] = arb_slot_valid_q[NPORT+ready_port] && !bpl_busy &&
          !map_standby_busy[ready_port] && arb_cool_ok[ready_port];
    end
  end

  // pick the oldest ready slot
  always @(*) begin
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin
      arb_slot_older[slot] = 1'b0;
      for (other = 0; other < NSLOT; other = other + 1) begin
        if (other != slot && arb_slot_ready[other] && arb_older_q[other*NSLOT+slot]) begin
          arb_slot_older[slot] = 1'b1;
        end
      end
      arb_slot_sel[slot] = arb_idle && arb_slot_ready[slot] && !arb_slot_older[slot];
    end
  end

  // fields of the selected job
  always @(*) begin
    arb_sel_port   = {LR_PORT_W{1'b0}};
    arb_sel_kind   = LR_JOB_MAP;
    arb_sel_bank   = 1'b0;
    arb_sel_frame  = {LR_FNUM_W{1'b0}};
    arb_sel_dtag   = {LR_DTAG_W{1'b0}};
    arb_sel_dfirst = 1'b0;
    for (port = 0; port < NPORT; port = port + 1) begin
      if (arb_slot_sel[port]) begin
        arb_sel_port   = port[LR_PORT_W-1:0];
        arb_sel_kind   = LR_JOB_MAP;
        arb_sel_bank   = arb_map_bank_q[port];
        arb_sel_frame  = arb_map_frame_q[port*LR_FNUM_W+:LR_FNUM_W];
        arb_sel_dtag   = arb_map_dtag_q[port*LR_DTAG_W+:LR_DTAG_W];
        arb_sel_dfirst = arb_map_dfirst_q[port];
      end
      if (arb_slot_sel[NPORT+port]) begin
        arb_sel_port   = port[LR_PORT_W-1:0];
        arb_sel_kind   = LR_JOB_FALLBACK;
        arb_sel_bank   = ~csr_bank[port];
        arb_sel_frame  = csr_frame_num[port*LR_FNUM_W+:LR_FNUM_W];
        arb_sel_dtag   = csr_dba_tag[port*LR_DTAG_W+:LR_DTAG_W];
        arb_sel_dfirst = csr_dba_first[port];
      end
    end
  end

  assign job_start = |arb_slot_sel;
  assign job_port = arb_sel_port;
  assign job_kind = arb_sel_kind;
  assign job_bank = arb_sel_bank;
  assign job_frame = arb_sel_frame;
  assign job_dba_tag = arb_sel_dtag;
  assign job_dba_first = arb_sel_dfirst;

  // abort a running map job at its cut-off in pass 1, 2 or 3
  assign arb_abort = arb_running_q && (arb_run_kind_q == LR_JOB_MAP) && |(co & arb_run_onehot) &&
      (asg_pass != LR_PASS_4) && (asg_pass != LR_PASS_IDLE) && !arb_run_aborted_q;
  assign job_abort = arb_abort;

  // queue, drop and barrier events
  always @(*) begin
    arb_rel_events = {NPORT * REL_W{1'b0}};
    for (event_port = 0; event_port < NPORT; event_port = event_port + 1) begin
      arb_slot_ins[event_port] = arb_fs_d_q[event_port] && !co[event_port];
      arb_slot_drop[event_port] = arb_slot_valid_q[event_port] && !arb_slot_sel[event_port] &&
          (co[event_port] || arb_fs_d_q[event_port]);
      arb_slot_ins[NPORT+event_port] = csr_fbj_req[event_port] && !arb_slot_valid_q[NPORT+event_port];
      arb_slot_drop[NPORT+event_port] = 1'b0;
      arb_rel_events[event_port*REL_W+:REL_W] = {2'b00, arb_slot_drop[event_port]} +
          {2'b00, arb_fs_d_q[event_port] && co[event_port]};
      if (arb_running_q && (arb_run_kind_q == LR_JOB_MAP) && (arb_run_port_q == event_port[LR_PORT_W-1:0]) &&
          !arb_run_p1done_q && !arb_run_aborted_q && (asg_pass1_done || arb_abort)) begin
        arb_rel_events[event_port*REL_W+:REL_W] = arb_rel_events[event_port*REL_W+:REL_W] + 1'b1;
      end
    end
  end

  // update the slots and their age order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_slot_valid_q <= {NSLOT{1'b0}};
      arb_older_q <= {NSLOT * NSLOT{1'b0}};
      arb_fs_d_q <= {NPORT{1'b0}};
    end else begin
      arb_fs_d_q <= fs;
      arb_slot_valid_q <= (arb_slot_valid_q & ~arb_slot_sel & ~arb_slot_drop) | arb_slot_ins;
      for (age_slot = 0; age_slot < NSLOT; age_slot = age_slot + 1) begin
        for (age_other = 0; age_other < NSLOT; age_other = age_other + 1) begin
          if (arb_slot_ins[age_slot] && arb_slot_ins[age_other]) begin
            arb_older_q[age_slot*NSLOT+age_other] <= (age_slot < age_other);
          end else if (arb_slot_ins[age_slot]) begin
            arb_older_q[age_slot*NSLOT+age_other] <= 1'b0;
          end else if (arb_slot_ins[age_other]) begin
            arb_older_q[age_slot*NSLOT+age_other] <= 1'b1;
          end
        end
      end
    end
  end

  // latch the frame state of a new map job
  always @(posedge clk) begin
    for (latch_port = 0; latch_port < NPORT; latch_port = latch_port + 1) begin
      if (arb_slot_ins[latch_port]) begin
        arb_map_bank_q[latch_port] <= csr_bank[latch_port];
        arb_map_frame_q[latch_port*LR_FNUM_W+:LR_FNUM_W] <= csr_frame_num[latch_port*LR_FNUM_W+:LR_FNUM_W];
        arb_map_dtag_q[latch_port*LR_DTAG_W+:LR_DTAG_W] <= csr_dba_tag[latch_port*LR_DTAG_W+:LR_DTAG_W];
        arb_map_dfirst_q[latch_port] <= csr_dba_first[latch_port];
      end
    end
  end

  // track the running job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_running_q <= 1'b0;
      arb_run_port_q <= {LR_PORT_W{1'b0}};
      arb_run_kind_q <= LR_JOB_MAP;
      arb_run_bank_q <= 1'b0;
      arb_run_p1done_q <= 1'b0;
      arb_run_aborted_q <= 1'b0;
      arb_run_hot_q <= {NPORT{1'b0}};
    end else if (job_start) begin
      arb_running_q <= 1'b1;
      arb_run_hot_q <= port_hot(arb_sel_port);
      arb_run_port_q <= arb_sel_port;
      arb_run_kind_q <= arb_sel_kind;
      arb_run_bank_q <= arb_sel_bank;
      arb_run_p1done_q <= 1'b0;
      arb_run_aborted_q <= 1'b0;
    end else if (arb_running_q) begin
      if (asg_job_done) begin
        arb_running_q <= 1'b0;
        arb_run_hot_q <= {NPORT{1'b0}};
      end
      if (asg_pass1_done) begin
        arb_run_p1done_q <= 1'b1;
      end
      if (arb_abort) begin
        arb_run_aborted_q <= 1'b1;
      end
    end
  end

  // count down after pass 1 and pulse the releases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_cool_q <= {NPORT * COOL_W{1'b0}};
      arb_rel_cnt_q <= {NPORT * REL_W{1'b0}};
    end else begin
      for (count_port = 0; count_port < NPORT; count_port = count_port + 1) begin
        if (arb_in_p1[count_port]) begin
          arb_cool_q[count_port*COOL_W+:COOL_W] <= COOL_LOAD;
        end else if (arb_cool_q[count_port*COOL_W+:COOL_W] != {COOL_W{1'b0}}) begin
          arb_cool_q[count_port*COOL_W+:COOL_W] <= arb_cool_q[count_port*COOL_W+:COOL_W] - 1'b1;
        end
        arb_rel_cnt_q[count_port*REL_W+:REL_W] <= arb_rel_cnt_q[count_port*REL_W+:REL_W] -
            {{(REL_W - 1) {1'b0}}, arb_fs_release[count_port]} + arb_rel_events[count_port*REL_W+:REL_W];
      end
    end
  end

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_port
      assign arb_fs_release[gport] = arb_rel_cnt_q[gport*REL_W+:REL_W] != {REL_W{1'b0}};

      lr_arb_rr #(
          .NREQ(LR_CFG_NREQ)
      ) u_cfg_rr (
          .clk(clk),
          .rst_n(rst_n),
          .rr_block(arb_in_p1[gport]),
          .rr_req(cfg_req[gport*LR_CFG_NREQ+:LR_CFG_NREQ]),
          .rr_gnt(cfg_gnt[gport*LR_CFG_NREQ+:LR_CFG_NREQ])
      );

      lr_arb_rr #(
          .NREQ(LR_RPT_NREQ)
      ) u_rpt_rr (
          .clk(clk),
          .rst_n(rst_n),
          .rr_block(arb_in_p1[gport]),
          .rr_req(rpt_req[gport*LR_RPT_NREQ+:LR_RPT_NREQ]),
          .rr_gnt(rpt_gnt[gport*LR_RPT_NREQ+:LR_RPT_NREQ])
      );
    end
  endgenerate

  // banks held by queued jobs and by running jobs before pass 1 ends
  always @(*) begin
    for (use_port = 0; use_port < NPORT; use_port = use_port + 1) begin
      arb_bank_use_c[use_port*2]   = 1'b0;
      arb_bank_use_c[use_port*2+1] = 1'b0;
      if (arb_slot_valid_q[use_port]) begin
        arb_bank_use_c[use_port*2+arb_map_bank_q[use_port]] = 1'b1;
      end
      if (arb_slot_valid_q[NPORT+use_port]) begin
        arb_bank_use_c[use_port*2+1-csr_bank[use_port]] = 1'b1;
      end
      if (arb_fs_d_q[use_port]) begin
        arb_bank_use_c[use_port*2+csr_bank[use_port]] = 1'b1;
      end
      if (arb_running_q && (arb_run_port_q == use_port[LR_PORT_W-1:0]) && !arb_run_p1done_q) begin
        arb_bank_use_c[use_port*2+arb_run_bank_q] = 1'b1;
      end
    end
  end

  assign arb_bank_use = arb_bank_use_c;

  function [NPORT-1:0] port_hot;
    input [LR_PORT_W-1:0] hot_port;
    integer i;
    begin
      for (i = 0; i < NPORT; i = i + 1) begin
        port_hot[i] = (hot_port == i[LR_PORT_W-1:0]);
      end
    end
  endfunction

endmodule

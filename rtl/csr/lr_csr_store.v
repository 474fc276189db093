// Port configuration storage
module lr_csr_store #(
    parameter integer NPORT = 4
) (
    clk,
    rst_n,
    store_init_done,
    bank,
    apb_rd,
    apb_rd_row,
    wr_slot,
    wr_port,
    wr_word,
    wr_data,
    wr_strb,
    wr_bad,
    row_rdata,
    admit_req,
    admit_cluster,
    admit_done,
    copy_start,
    copy_busy,
    fetch_req,
    fetch_row,
    fetch_done,
    job_start,
    job_port,
    job_bank,
    csr_job_cfg,
    csr_rpt_cfg,
    csr_tme_probe,
    csr_mon_alarm,
    csr_evq_en,
    csr_rp_cfg,
    dba_length
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_csr_defs.vh"

  localparam integer ROWS = 2 * NPORT;
  localparam integer ROW_A_W = LR_PORT_W + 1;
  localparam integer RAM_ROWS = 1 << ROW_A_W;
  localparam integer ROW_W = LR_CSR_ROW_W;
  localparam integer FF_W = LR_CSR_FF_W;
  localparam integer CLUSTERS_W = 8 * LR_CSR_CLUSTER_W;
  localparam [FF_W-1:0] FF_RESET = {{(FF_W - LR_CSR_FF_DBA_LSB - 4) {1'b0}}, 4'd1, {LR_CSR_FF_DBA_LSB{1'b0}}};
  localparam [ROW_W-1:0] ROW_RESET = {{(ROW_W - LR_CSR_ROW_DBA_LSB - 4) {1'b0}}, 4'd1, {LR_CSR_ROW_DBA_LSB{1'b0}}};

  // register words held in the RAM row or in flops
  localparam [5:0] W_CAPACITY = LR_P_CAPACITY[7:2];
  localparam [5:0] W_DBA_CYCLE = LR_P_DBA_CYCLE[7:2];
  localparam [5:0] W_PROFILE0 = LR_P_PROFILE0[7:2];
  localparam [5:0] W_AGING = LR_P_AGING[7:2];
  localparam [5:0] W_HOLDOVER = LR_P_HOLDOVER[7:2];
  localparam [5:0] W_ALARM = LR_P_ALARM[7:2];
  localparam [5:0] W_EVENT_EN = LR_P_EVENT_EN[7:2];
  localparam [5:0] W_TM_PROBE = LR_P_TM_PROBE[7:2];
  localparam [5:0] W_TM_HIGH = LR_P_TM_HIGH[7:2];

  // sequencer steps
  localparam [1:0] SQ_IDLE = 2'd0;
  localparam [1:0] SQ_READ = 2'd1;
  localparam [1:0] SQ_USE = 2'd2;

  // sequencer jobs
  localparam [1:0] SJ_FETCH = 2'd0;
  localparam [1:0] SJ_ADMIT = 2'd1;
  localparam [1:0] SJ_COPY = 2'd2;

  input wire clk;
  input wire rst_n;
  output wire store_init_done;
  input wire [NPORT-1:0] bank;

  // APB row read in the setup cycle, shadowed write in the access cycle
  input wire apb_rd;
  input wire [ROW_A_W-1:0] apb_rd_row;
  input wire wr_slot;
  input wire [LR_PORT_W-1:0] wr_port;
  input wire [5:0] wr_word;
  input wire [23:0] wr_data;
  input wire [2:0] wr_strb;
  output wire wr_bad;
  output wire [ROW_W-1:0] row_rdata;

  // admission write, post-commit copy and scan fetch
  input wire [NPORT-1:0] admit_req;
  input wire [CLUSTERS_W-1:0] admit_cluster;
  output wire [NPORT-1:0] admit_done;
  input wire [NPORT-1:0] copy_start;
  output wire [NPORT-1:0] copy_busy;
  input wire fetch_req;
  input wire [ROW_A_W-1:0] fetch_row;
  output wire fetch_done;

  // job row
  input wire job_start;
  input wire [LR_PORT_W-1:0] job_port;
  input wire job_bank;
  output wire [LR_JC_W-1:0] csr_job_cfg;

  // fields of the shared pipelines
  output wire [NPORT*LR_RPTC_W-1:0] csr_rpt_cfg;
  output wire [NPORT*LR_TMP_W-1:0] csr_tme_probe;
  output wire [NPORT*8-1:0] csr_mon_alarm;
  output wire [NPORT*16-1:0] csr_evq_en;
  output wire [ROWS*LR_RPC_W-1:0] csr_rp_cfg;
  output wire [NPORT*LR_DBA_W-1:0] dba_length;

  reg [RAM_ROWS-1:0] row_valid_q;
  reg read_valid_q;
  reg [ROW_A_W:0] init_row_q;
  reg [NPORT-1:0] admit_wait_q;
  reg [NPORT-1:0] copy_wait_q;
  reg [NPORT-1:0] admit_done_q;
  reg fetch_wait_q;
  reg [ROW_A_W-1:0] fetch_row_q;
  reg [1:0] seq_state_q;
  reg [1:0] seq_job_q;
  reg [LR_PORT_W-1:0] seq_port_q;
  reg [ROWS*FF_W-1:0] field_off_r;

  wire init_busy = init_row_q < ROWS[ROW_A_W:0];
  wire [ROW_W-1:0] ram_rdata;

  // place a shadowed write in its row field, byte lanes as the mask
  wire [ROW_A_W-1:0] wr_row = {wr_port, !bank_bit(bank, wr_port)};
  wire [23:0] lane_mask = {{8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  reg [ROW_W-1:0] apb_bits;
  reg [ROW_W-1:0] apb_mask;
  integer pr;

  always @(*) begin
    apb_bits = {ROW_W{1'b0}};
    apb_bits[LR_CSR_ROW_CAP_LSB+:16] = wr_data[15:0];
    apb_bits[LR_CSR_ROW_DBA_LSB+:4] = wr_data[3:0];
    apb_bits[LR_CSR_ROW_AGING_LSB+:16] = wr_data[15:0];
    apb_bits[LR_CSR_ROW_HOLD_LSB+:8] = wr_data[7:0];
    apb_bits[LR_CSR_ROW_ALARM_LSB+:8] = wr_data[7:0];
    apb_bits[LR_CSR_ROW_EVEN_LSB+:16] = wr_data[15:0];
    apb_bits[LR_CSR_ROW_TMPROBE_LSB+:20] = wr_data[19:0];
    apb_bits[LR_CSR_ROW_TMHIGH_LSB+:8] = wr_data[7:0];
    apb_mask = {ROW_W{1'b0}};
    case (wr_word)
      W_CAPACITY: apb_mask[LR_CSR_ROW_CAP_LSB+:16] = lane_mask[15:0];
      W_DBA_CYCLE: apb_mask[LR_CSR_ROW_DBA_LSB+:4] = lane_mask[3:0];
      W_AGING: apb_mask[LR_CSR_ROW_AGING_LSB+:16] = lane_mask[15:0];
      W_HOLDOVER: apb_mask[LR_CSR_ROW_HOLD_LSB+:8] = lane_mask[7:0];
      W_ALARM: apb_mask[LR_CSR_ROW_ALARM_LSB+:8] = lane_mask[7:0];
      W_EVENT_EN: apb_mask[LR_CSR_ROW_EVEN_LSB+:16] = lane_mask[15:0];
      W_TM_PROBE: apb_mask[LR_CSR_ROW_TMPROBE_LSB+:20] = lane_mask[19:0];
      W_TM_HIGH: apb_mask[LR_CSR_ROW_TMHIGH_LSB+:8] = lane_mask[7:0];
      default: ;
    endcase
    for (pr = 0; pr < LR_NPROF; pr = pr + 1) begin
      apb_bits[LR_CSR_ROW_PROF_LSB+pr*LR_PCFG_PROF_W+:LR_PCFG_PROF_W] = wr_data[LR_PCFG_PROF_W-1:0];
      if (wr_word == W_PROFILE0 + pr[5:0]) begin
        apb_mask[LR_CSR_ROW_PROF_LSB+pr*LR_PCFG_PROF_W+:LR_PCFG_PROF_W] = lane_mask[LR_PCFG_PROF_W-1:0];
      end
    end
  end

  // Check the range of a write on the field merged with the row. The row
  // before the sweep is the reset row, whose check needs no RAM data, so the
  // valid flag of the read picks between the two checks at the end.
  reg [LR_PCFG_PROF_W-1:0] check_profile;
  integer cp;

  always @(*) begin
    check_profile = ram_rdata[LR_CSR_ROW_PROF_LSB+:LR_PCFG_PROF_W];
    for (cp = 1; cp < LR_NPROF; cp = cp + 1) begin
      if (wr_word[1:0] == (W_PROFILE0[1:0] + cp[1:0])) begin
        check_profile = ram_rdata[LR_CSR_ROW_PROF_LSB+cp*LR_PCFG_PROF_W+:LR_PCFG_PROF_W];
      end
    end
  end

  wire bad_read = value_check(wr_word, (ram_rdata[LR_CSR_ROW_CAP_LSB+:16] & ~lane_mask[15:0]) |
      (wr_data[15:0] & lane_mask[15:0]), (ram_rdata[LR_CSR_ROW_DBA_LSB+:4] & ~lane_mask[3:0]) |
      (wr_data[3:0] & lane_mask[3:0]), (check_profile & ~lane_mask[23:0]) | (wr_data[23:0] & lane_mask[23:0]));
  wire bad_reset = value_check(wr_word, wr_data[15:0] & lane_mask[15:0],
      (ROW_RESET[LR_CSR_ROW_DBA_LSB+:4] & ~lane_mask[3:0]) | (wr_data[3:0] & lane_mask[3:0]),
      wr_data[23:0] & lane_mask[23:0]);
  assign wr_bad = read_valid_q ? bad_read : bad_reset;

  // sequencer turn: the APB has the RAM in the setup and write cycles
  wire apb_ram = apb_rd || wr_slot;
  wire seq_free = !apb_ram && !init_busy;
  wire [ROW_A_W-1:0] seq_src_row = (seq_job_q == SJ_FETCH) ? fetch_row_q :
      {seq_port_q, (seq_job_q == SJ_COPY) ? bank_bit(bank, seq_port_q) : !bank_bit(bank, seq_port_q)};
  wire [ROW_A_W-1:0] seq_dst_row = {seq_port_q, !bank_bit(bank, seq_port_q)};
  wire seq_read = (seq_state_q == SQ_READ) && seq_free;
  wire seq_write = (seq_state_q == SQ_USE) && (seq_job_q != SJ_FETCH) && seq_free;

  // Form the write data from flops and the row alone, so that the APB
  // decode of the setup cycle reaches only the enables and the address.
  localparam [ROW_W-1:0] CLUSTER_MASK = {{(ROW_W - LR_CSR_ROW_AGING_LSB) {1'b0}}, {CLUSTERS_W{1'b1}},
                                        {LR_CSR_ROW_CLUSTER_LSB{1'b0}}};
  wire [ROW_W-1:0] admit_bits = {{(ROW_W - LR_CSR_ROW_AGING_LSB) {1'b0}}, admit_cluster,
                                 {LR_CSR_ROW_CLUSTER_LSB{1'b0}}};
  wire admit_job = (seq_job_q == SJ_ADMIT);
  wire [ROW_W-1:0] new_bits = wr_slot ? apb_bits : (init_busy ? ROW_RESET : admit_bits);
  wire [ROW_W-1:0] new_mask = wr_slot ? apb_mask :
      (init_busy ? {ROW_W{1'b1}} : (CLUSTER_MASK & {ROW_W{admit_job}}));
  wire [ROW_W-1:0] ram_wdata = (new_bits & new_mask) | (row_rdata & ~new_mask);

  // pick the RAM access of the cycle
  reg ram_ce;
  reg ram_we;
  reg [ROW_A_W-1:0] ram_addr;

  always @(*) begin
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = apb_rd_row;
    if (wr_slot) begin
      ram_ce = !wr_bad;
      ram_we = 1'b1;
      ram_addr = wr_row;
    end else if (apb_rd) begin
      ram_ce = row_valid_q[apb_rd_row];
    end else if (init_busy) begin
      ram_ce = !row_valid_q[init_row_q[ROW_A_W-1:0]];
      ram_we = 1'b1;
      ram_addr = init_row_q[ROW_A_W-1:0];
    end else if (seq_read) begin
      ram_ce = 1'b1;
      ram_addr = seq_src_row;
    end else if (seq_write) begin
      ram_ce = 1'b1;
      ram_we = 1'b1;
      ram_addr = seq_dst_row;
    end
  end

  lr_spram #(
      .DEPTH(RAM_ROWS),
      .WIDTH(ROW_W)
  ) u_rows (
      .clk(clk),
      .ram_ce(ram_ce),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // A row that no write has reached since reset reads as the reset row, so
  // that APB accesses in the first cycles after reset need no sweep.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= {RAM_ROWS{1'b0}};
      read_valid_q <= 1'b0;
      init_row_q <= {(ROW_A_W + 1) {1'b0}};
    end else begin
      if (ram_ce && ram_we) begin
        row_valid_q[ram_addr] <= 1'b1;
      end
      if (ram_ce && !ram_we) begin
        read_valid_q <= 1'b1;
      end else if (apb_rd) begin
        read_valid_q <= 1'b0;
      end
      if (init_busy && !apb_ram) begin
        init_row_q <= init_row_q + 1'b1;
      end
    end
  end

  assign row_rdata = read_valid_q ? ram_rdata : ROW_RESET;
  assign store_init_done = !init_busy;

  // Write the job copy with every row write. Its read port serves only the
  // job start, so its output holds the job row until the next job.
  wire [ROW_A_W-1:0] job_row = {job_port, job_bank};
  wire [LR_JC_W-1:0] job_wdata = job_fields(ram_wdata);

  lr_tpram #(
      .DEPTH(RAM_ROWS),
      .WIDTH(LR_JC_W)
  ) u_job (
      .clk(clk),
      .ram_re(job_start),
      .ram_raddr(job_row),
      .ram_rdata(csr_job_cfg),
      .ram_we(ram_ce && ram_we),
      .ram_waddr(ram_addr),
      .ram_wdata(job_wdata)
  );

  // decode the port being served
  reg [NPORT-1:0] seq_port_hot;
  integer hp;

  always @(*) begin
    for (hp = 0; hp < NPORT; hp = hp + 1) begin
      seq_port_hot[hp] = (seq_port_q == hp[LR_PORT_W-1:0]);
    end
  end

  // pick the lowest port with an admission write, else with a copy
  integer sp;
  reg [LR_PORT_W-1:0] pick_port;
  reg pick_admit;
  reg pick_copy;

  always @(*) begin
    pick_port  = {LR_PORT_W{1'b0}};
    pick_admit = admit_wait_q != {NPORT{1'b0}};
    pick_copy  = copy_wait_q != {NPORT{1'b0}};
    for (sp = NPORT - 1; sp >= 0; sp = sp - 1) begin
      if (pick_admit ? admit_wait_q[sp] : copy_wait_q[sp]) begin
        pick_port = sp[LR_PORT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SQ_IDLE;
      seq_job_q <= SJ_FETCH;
      seq_port_q <= {LR_PORT_W{1'b0}};
      admit_wait_q <= {NPORT{1'b0}};
      copy_wait_q <= {NPORT{1'b0}};
      admit_done_q <= {NPORT{1'b0}};
      fetch_wait_q <= 1'b0;
      fetch_row_q <= {ROW_A_W{1'b0}};
    end else begin
      admit_done_q <= {NPORT{1'b0}};
      admit_wait_q <= admit_wait_q | admit_req;
      copy_wait_q <= copy_wait_q | copy_start;
      if (fetch_req) begin
        fetch_wait_q <= 1'b1;
        fetch_row_q  <= fetch_row;
      end
      case (seq_state_q)
        SQ_IDLE: begin
          // Serve an admission write ahead of the next scan's fetch, because
          // it writes the cluster lengths that the scan holds until then.
          if (pick_admit) begin
            seq_state_q <= SQ_READ;
            seq_job_q   <= SJ_ADMIT;
            seq_port_q  <= pick_port;
          end else if (fetch_wait_q) begin
            seq_state_q <= SQ_READ;
            seq_job_q <= SJ_FETCH;
            fetch_wait_q <= 1'b0;
          end else if (pick_copy) begin
            seq_state_q <= SQ_READ;
            seq_job_q   <= SJ_COPY;
            seq_port_q  <= pick_port;
          end
        end
        SQ_READ: begin
          if (seq_read) begin
            seq_state_q <= SQ_USE;
          end
        end
        default: begin
          // A fetch takes the row in this cycle whatever the RAM does. A
          // write that loses the RAM to the APB reads its row again.
          if (seq_job_q == SJ_FETCH) begin
            seq_state_q <= SQ_IDLE;
          end else if (seq_write) begin
            seq_state_q <= SQ_IDLE;
            if (seq_job_q == SJ_ADMIT) begin
              admit_wait_q <= (admit_wait_q & ~seq_port_hot) | admit_req;
              admit_done_q <= seq_port_hot;
            end else begin
              copy_wait_q <= (copy_wait_q & ~seq_port_hot) | copy_start;
            end
          end else begin
            seq_state_q <= SQ_READ;
          end
        end
      endcase
    end
  end

  assign admit_done = admit_done_q;
  assign copy_busy = copy_wait_q;
  assign fetch_done = (seq_state_q == SQ_USE) && (seq_job_q == SJ_FETCH);

  // Keep the fields of the shared pipelines and the replay in flops for
  // both banks, because they switch at the flip and a replay can still read
  // the old bank. Each row of flops takes every write of its RAM row, so the
  // copy after a flip reaches them with the row copy. The flops hold the
  // fields inverted, because the library's flops with an asynchronous reset
  // give only the inverted output, which then drives the fields directly.
  wire ram_write = ram_ce && ram_we;
  wire [FF_W-1:0] write_fields = row_fields(ram_wdata);
  genvar p;
  genvar b;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      for (b = 0; b < 2; b = b + 1) begin : g_bank
        localparam integer ROW = p * 2 + b;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            field_off_r[ROW*FF_W+:FF_W] <= ~FF_RESET;
          end else if (ram_write && (ram_addr == ROW[ROW_A_W-1:0])) begin
            field_off_r[ROW*FF_W+:FF_W] <= ~write_fields;
          end
        end

        assign csr_rp_cfg[ROW*LR_RPC_W+:LR_RPC_W] = ~{
          field_off_r[ROW*FF_W+LR_CSR_FF_TMHIGH_LSB+:8],
          field_off_r[ROW*FF_W+LR_CSR_FF_LEAD_LSB+:4*LR_RPC_PROF_W]
        };
      end

      // drive the active bank's fields
      wire [FF_W-1:0] active = ~(bank[p] ? field_off_r[(p*2+1)*FF_W+:FF_W] : field_off_r[p*2*FF_W+:FF_W]);
      wire active_unused = ^active[LR_CSR_FF_TMHIGH_LSB+:LR_CSR_FF_DBA_LSB-LR_CSR_FF_TMHIGH_LSB];
      assign csr_rpt_cfg[p*LR_RPTC_W+:LR_RPTC_W] = {
        active[LR_CSR_FF_HOLD_LSB+:8], active[LR_CSR_FF_AGING_LSB+:16]
      };
      assign csr_tme_probe[p*LR_TMP_W+:LR_TMP_W] = {
        active[LR_CSR_FF_TMPER_LSB+:4], active[LR_CSR_FF_TMSIZE_LSB+:16]
      };
      assign csr_mon_alarm[p*8+:8] = active[LR_CSR_FF_ALARM_LSB+:8];
      assign csr_evq_en[p*16+:16] = active[LR_CSR_FF_EVEN_LSB+:16];
      assign dba_length[p*LR_DBA_W+:LR_DBA_W] = active[LR_CSR_FF_DBA_LSB+:LR_DBA_W];
    end
  endgenerate

  function bank_bit;
    input [NPORT-1:0] banks;
    input [LR_PORT_W-1:0] port;
    integer i;
    begin
      bank_bit = banks[0];
      for (i = 1; i < NPORT; i = i + 1) begin
        if (port == i[LR_PORT_W-1:0]) begin
          bank_bit = banks[i];
        end
      end
    end
  endfunction

  // lead and overhead of a profile, both below 256 because a profile write
  // with a larger sum is refused
  function [LR_RPC_PROF_W-1:0] profile_pair;
    input [LR_PCFG_PROF_W-1:0] profile;
    reg [7:0] lead;
    begin
      lead = profile[LR_PROF_PRE_LSB+:8] + profile[LR_PROF_DELIM_LSB+:8];
      profile_pair = {lead + profile[LR_PROF_GUARD_LSB+:8], lead};
    end
  endfunction

  // range rules of the checked words
  function value_check;
    input [5:0] word;
    input [15:0] capacity;
    input [3:0] dba;
    input [LR_PCFG_PROF_W-1:0] profile;
    reg [9:0] sum;
    begin
      sum = {2'd0, profile[7:0]} + {2'd0, profile[15:8]} + {2'd0, profile[23:16]};
      case (word)
        W_CAPACITY: value_check = capacity > LR_CSR_MAX_CAPACITY;
        W_DBA_CYCLE: value_check = (dba == 4'd0) || (dba > LR_CSR_MAX_DBA);
        W_PROFILE0, W_PROFILE0 + 6'd1, W_PROFILE0 + 6'd2, W_PROFILE0 + 6'd3: value_check = sum > 10'd255;
        default: value_check = 1'b0;
      endcase
    end
  endfunction

  function [FF_W-1:0] row_fields;
    input [ROW_W-1:0] row;
    integer i;
    begin
      row_fields = {FF_W{1'b0}};
      row_fields[LR_CSR_FF_AGING_LSB+:16] = row[LR_CSR_ROW_AGING_LSB+:16];
      row_fields[LR_CSR_FF_HOLD_LSB+:8] = row[LR_CSR_ROW_HOLD_LSB+:8];
      row_fields[LR_CSR_FF_ALARM_LSB+:8] = row[LR_CSR_ROW_ALARM_LSB+:8];
      row_fields[LR_CSR_FF_EVEN_LSB+:16] = row[LR_CSR_ROW_EVEN_LSB+:16];
      row_fields[LR_CSR_FF_TMSIZE_LSB+:20] = row[LR_CSR_ROW_TMPROBE_LSB+:20];
      row_fields[LR_CSR_FF_TMHIGH_LSB+:8] = row[LR_CSR_ROW_TMHIGH_LSB+:8];
      for (i = 0; i < LR_NPROF; i = i + 1) begin
        row_fields[LR_CSR_FF_LEAD_LSB+i*LR_RPC_PROF_W+:LR_RPC_PROF_W] =
            profile_pair(row[LR_CSR_ROW_PROF_LSB+i*LR_PCFG_PROF_W+:LR_PCFG_PROF_W]);
      end
      row_fields[LR_CSR_FF_DBA_LSB+:4] = row[LR_CSR_ROW_DBA_LSB+:4];
    end
  endfunction

  function [LR_JC_W-1:0] job_fields;
    input [ROW_W-1:0] row;
    integer i;
    reg [LR_RPC_PROF_W-1:0] pair;
    reg pair_unused;
    begin
      job_fields = {LR_JC_W{1'b0}};
      job_fields[LR_JC_CAP_LSB+:16] = row[LR_CSR_ROW_CAP_LSB+:16];
      job_fields[LR_JC_DBA_LSB+:4] = row[LR_CSR_ROW_DBA_LSB+:4];
      for (i = 0; i < LR_NPROF; i = i + 1) begin
        pair = profile_pair(row[LR_CSR_ROW_PROF_LSB+i*LR_PCFG_PROF_W+:LR_PCFG_PROF_W]);
        job_fields[LR_JC_OH_LSB+i*LR_JC_OH_W+:LR_JC_OH_W] = pair[LR_RPC_OH_LSB+:8];
        pair_unused = ^pair[LR_RPC_LEAD_LSB+:8];
      end
      job_fields[LR_JC_CLUSTER_LSB+:8*LR_JC_CLUSTER_W] = row[LR_CSR_ROW_CLUSTER_LSB+:CLUSTERS_W];
    end
  endfunction

endmodule

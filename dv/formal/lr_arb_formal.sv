// Grant latency proof harness for lr_arb
module lr_arb_formal #(
    parameter integer NPORT  = 2,
    parameter integer NALLOC = 8,
    parameter integer FILL   = 9
) (
    input wire clk,
    input wire init_done,
    input wire [NPORT-1:0] fs,
    input wire [NPORT-1:0] co,
    input wire [NPORT-1:0] csr_bank,
    input wire [NPORT*16-1:0] csr_frame_num,
    input wire [NPORT*4-1:0] csr_dba_tag,
    input wire [NPORT-1:0] csr_dba_first,
    input wire [NPORT-1:0] csr_fbj_req,
    input wire [NPORT-1:0] rpt_fs_ready,
    input wire [NPORT-1:0] map_replay_busy,
    input wire [NPORT-1:0] map_standby_busy,
    input wire bpl_busy,
    input wire [NPORT*3-1:0] cfg_req,
    input wire [NPORT*3-1:0] rpt_req,
    input wire engine_step,
    input wire engine_end
);

  localparam integer NREQ = 3;
  localparam integer P1 = NALLOC + FILL;
  localparam integer BOUND = P1 + NREQ - 1;
  localparam integer NSRC = 2 * NPORT * NREQ;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire job_start;
  wire [1:0] job_port;
  wire job_kind;
  wire job_bank;
  wire [15:0] job_frame;
  wire [3:0] job_dba_tag;
  wire job_dba_first;
  wire job_abort;
  wire [NPORT-1:0] arb_fs_release;
  wire [2*NPORT-1:0] arb_bank_use;
  wire [NPORT*3-1:0] cfg_gnt;
  wire [NPORT*3-1:0] rpt_gnt;

  // abstract engine: pass 1 ends at will within P1 cycles, later passes at will
  reg asg_busy = 1'b0;
  reg [2:0] asg_pass = 3'd0;
  reg asg_kind = 1'b0;
  reg [7:0] asg_count = 8'd0;
  reg asg_pass1_done = 1'b0;
  reg asg_job_done = 1'b0;

  always @(posedge clk) begin
    asg_pass1_done <= 1'b0;
    asg_job_done   <= 1'b0;
    if (!rst_n) begin
      asg_busy  <= 1'b0;
      asg_pass  <= 3'd0;
      asg_count <= 8'd0;
    end else if (job_start) begin
      asg_busy  <= 1'b1;
      asg_pass  <= 3'd1;
      asg_kind  <= job_kind;
      asg_count <= 8'd1;
    end else if (asg_busy) begin
      if (job_abort) begin
        asg_pass <= 3'd0;
      end else if (asg_pass == 3'd0) begin
        if (engine_end) begin
          asg_busy <= 1'b0;
          asg_job_done <= 1'b1;
        end
      end else if (asg_pass == 3'd1) begin
        if (engine_step || asg_count == P1) begin
          asg_pass1_done <= 1'b1;
          if (asg_kind == 1'b1) begin
            asg_pass <= 3'd0;
            asg_busy <= 1'b0;
            asg_job_done <= 1'b1;
          end else begin
            asg_pass <= 3'd2;
          end
        end else begin
          asg_count <= asg_count + 8'd1;
        end
      end else if (engine_step) begin
        if (asg_pass == 3'd4) begin
          asg_pass <= 3'd0;
          asg_busy <= 1'b0;
          asg_job_done <= 1'b1;
        end else begin
          asg_pass <= asg_pass + 3'd1;
        end
      end
    end
  end

  lr_arb #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .fs(fs),
      .co(co),
      .csr_bank(csr_bank),
      .csr_frame_num(csr_frame_num),
      .csr_dba_tag(csr_dba_tag),
      .csr_dba_first(csr_dba_first),
      .csr_fbj_req(csr_fbj_req),
      .rpt_fs_ready(rpt_fs_ready),
      .map_replay_busy(map_replay_busy),
      .bpl_busy(bpl_busy),
      .map_standby_busy(map_standby_busy),
      .asg_busy(asg_busy),
      .asg_pass(asg_pass),
      .asg_pass1_done(asg_pass1_done),
      .asg_job_done(asg_job_done),
      .job_start(job_start),
      .job_port(job_port),
      .job_kind(job_kind),
      .job_bank(job_bank),
      .job_frame(job_frame),
      .job_dba_tag(job_dba_tag),
      .job_dba_first(job_dba_first),
      .job_abort(job_abort),
      .arb_fs_release(arb_fs_release),
      .arb_bank_use(arb_bank_use),
      .cfg_req(cfg_req),
      .cfg_gnt(cfg_gnt),
      .rpt_req(rpt_req),
      .rpt_gnt(rpt_gnt)
  );

  wire [NSRC-1:0] req_all = {rpt_req, cfg_req};
  wire [NSRC-1:0] gnt_all = {rpt_gnt, cfg_gnt};
  reg  [NSRC-1:0] hold_q = {NSRC{1'b0}};

  // remember open requests
  always @(posedge clk) begin
    hold_q <= req_all & ~gnt_all;
  end

  // requesters hold their request until granted
  always @(*) begin
    if (rst_n) begin
      assume ((hold_q & ~req_all) == {NSRC{1'b0}});
    end
  end

  // port of the job in the engine
  reg [1:0] run_port_q = 2'd0;
  always @(posedge clk) begin
    if (job_start) begin
      run_port_q <= job_port;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NPORT; g = g + 1) begin : g_slice
      wire [NREQ-1:0] cfg_slice_gnt = cfg_gnt[g*NREQ+:NREQ];
      wire [NREQ-1:0] rpt_slice_gnt = rpt_gnt[g*NREQ+:NREQ];
      wire engine_owns = asg_busy && (asg_pass == 3'd1) && (run_port_q == g);

      // one owner per slice and cycle, the pass 1 reads of the job included
      always @(*) begin
        if (rst_n) begin
          assert ((cfg_slice_gnt & (cfg_slice_gnt - 1'b1)) == {NREQ{1'b0}});
          assert ((rpt_slice_gnt & (rpt_slice_gnt - 1'b1)) == {NREQ{1'b0}});
          assert ((cfg_slice_gnt & ~cfg_req[g*NREQ+:NREQ]) == {NREQ{1'b0}});
          assert ((rpt_slice_gnt & ~rpt_req[g*NREQ+:NREQ]) == {NREQ{1'b0}});
          assert (!engine_owns || (cfg_slice_gnt == {NREQ{1'b0}} && rpt_slice_gnt == {NREQ{1'b0}}));
        end
      end
    end

    for (g = 0; g < NSRC; g = g + 1) begin : g_src
      reg [7:0] wait_q = 8'd0;

      // count waiting cycles
      always @(posedge clk) begin
        wait_q <= (rst_n && req_all[g] && !gnt_all[g]) ? wait_q + 8'd1 : 8'd0;
      end

      // bounded grant latency
      always @(*) begin
        if (rst_n) begin
          assert (!(req_all[g] && !gnt_all[g]) || wait_q < BOUND);
        end
      end
    end
  endgenerate

endmodule

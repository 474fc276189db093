// Assignment engine per-ONU job RAMs
module lr_asg_onu #(
    parameter integer NONU = 256
) (
    clk,
    rst_n,
    onu_init,
    flag_re,
    flag_read_onu,
    flag_use_onu,
    flag_data,
    flag_we,
    flag_set,
    want_re,
    want_read_onu,
    want_use_onu,
    want_data,
    want_we,
    want_wdata
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer OW = $clog2(NONU);
  localparam integer FL_ONUS = 8;
  localparam integer FL_SEL_W = 3;
  localparam integer FL_W = LR_AF_W * FL_ONUS;
  localparam integer FL_IW = OW - FL_SEL_W;
  localparam integer FL_WORDS = NONU / FL_ONUS;

  input wire clk;
  input wire rst_n;
  input wire onu_init;
  input wire flag_re;
  input wire [OW-1:0] flag_read_onu;
  input wire [OW-1:0] flag_use_onu;
  output wire [LR_AF_W-1:0] flag_data;
  input wire flag_we;
  input wire [LR_AF_W-1:0] flag_set;
  input wire want_re;
  input wire [OW-1:0] want_read_onu;
  input wire [OW-1:0] want_use_onu;
  output wire [LR_WR_W-1:0] want_data;
  input wire want_we;
  input wire [LR_WR_W-1:0] want_wdata;

  reg [FL_WORDS-1:0] fl_written_q;
  reg fl_read_written_q;
  reg fl_fwd_valid_q;
  reg [FL_IW-1:0] fl_fwd_word_q;
  reg [FL_W-1:0] fl_fwd_data_q;
  wire [FL_W-1:0] fl_rdata;

  // Each flag word holds eight ONUs. A word not yet written in the job reads
  // as zero, because the RAM is not cleared at the job start.
  wire [FL_IW-1:0] fl_read_word = flag_read_onu[OW-1:FL_SEL_W];
  wire [FL_IW-1:0] fl_use_word = flag_use_onu[OW-1:FL_SEL_W];
  wire [FL_W-1:0] fl_read_data = fl_read_written_q ? fl_rdata : {FL_W{1'b0}};
  wire fl_forward = fl_fwd_valid_q && (fl_fwd_word_q == fl_use_word);
  wire [FL_W-1:0] fl_word = fl_forward ? fl_fwd_data_q : fl_read_data;
  assign flag_data = fl_word[flag_use_onu[FL_SEL_W-1:0]*LR_AF_W+:LR_AF_W];

  // set flags of the ONU in use
  reg [FL_W-1:0] fl_word_new;
  always @(*) begin
    fl_word_new = fl_word;
    fl_word_new[flag_use_onu[FL_SEL_W-1:0]*LR_AF_W+:LR_AF_W] = flag_data | flag_set;
  end

  lr_tpram #(
      .DEPTH(FL_WORDS),
      .WIDTH(FL_W)
  ) u_flags (
      .clk(clk),
      .ram_re(flag_re),
      .ram_raddr(fl_read_word),
      .ram_rdata(fl_rdata),
      .ram_we(flag_we),
      .ram_waddr(fl_use_word),
      .ram_wdata(fl_word_new)
  );

  // mark the words written in the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_written_q <= {FL_WORDS{1'b0}};
      fl_read_written_q <= 1'b0;
      fl_fwd_valid_q <= 1'b0;
    end else if (onu_init) begin
      fl_written_q <= {FL_WORDS{1'b0}};
      fl_read_written_q <= 1'b0;
      fl_fwd_valid_q <= 1'b0;
    end else begin
      if (flag_we) fl_written_q[fl_use_word] <= 1'b1;
      if (flag_re) fl_read_written_q <= fl_written_q[fl_read_word];
      fl_fwd_valid_q <= flag_we;
    end
  end

  // Forward the write of the cycle before the use only. Every use follows its
  // read by one cycle, and the RAM already returns any older write.
  always @(posedge clk) begin
    fl_fwd_word_q <= fl_use_word;
    fl_fwd_data_q <= fl_word_new;
  end

  // A want row counts only while the want flag of its ONU is set in this job.
  reg wt_fwd_valid_q;
  reg [OW-1:0] wt_fwd_onu_q;
  reg [LR_WR_W-1:0] wt_fwd_data_q;
  wire [LR_WR_W-1:0] wt_rdata;
  wire wt_forward = wt_fwd_valid_q && (wt_fwd_onu_q == want_use_onu);
  wire [LR_WR_W-1:0] wt_row = wt_forward ? wt_fwd_data_q : wt_rdata;
  assign want_data = flag_data[LR_AF_WANT] ? wt_row : {LR_WR_W{1'b0}};

  lr_tpram #(
      .DEPTH(NONU),
      .WIDTH(LR_WR_W)
  ) u_want (
      .clk(clk),
      .ram_re(want_re),
      .ram_raddr(want_read_onu),
      .ram_rdata(wt_rdata),
      .ram_we(want_we),
      .ram_waddr(want_use_onu),
      .ram_wdata(want_wdata)
  );

  // forward a want write to the read made in its cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_fwd_valid_q <= 1'b0;
    end else begin
      wt_fwd_valid_q <= want_we && !onu_init;
    end
  end

  always @(posedge clk) begin
    wt_fwd_onu_q  <= want_use_onu;
    wt_fwd_data_q <= want_wdata;
  end

  // The ONU bits within a flag word are needed only where the word is used.
  wire onu_unused = ^{flag_read_onu[FL_SEL_W-1:0]};

endmodule

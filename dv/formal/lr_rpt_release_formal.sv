// FS barrier release proof harness
module lr_rpt_release_formal (
    input wire clk,
    input wire [1:0] fs,
    input wire [1:0] co,
    input wire [1:0] st_valid,
    input wire [113:0] st_data,
    input wire [1:0] arb_fs_release,
    input wire [1:0] map_rp_valid,
    input wire [119:0] map_rp_data,
    input wire asg_p1_rd,
    input wire [1:0] asg_p1_port,
    input wire [9:0] asg_p1_index,
    input wire [5:0] gnt_mask,
    input wire [47:0] csr_rpt_cfg,
    input wire [1:0] csr_bank,
    input wire [31:0] csr_frame_num,
    input wire [1:0] burst_ready,
    input wire [1:0] used_ready,
    input wire [1:0] tme_busy
);

  localparam integer NPORT = 2;
  localparam integer BOUND = 1;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire rpt_init_done;
  wire [1:0] st_ready;
  wire [1:0] rpt_fs_ready;
  wire [1:0] rpt_rp_ready;
  wire [23:0] rpt_p1_demand;
  wire [5:0] rpt_req;
  wire [1:0] rpt_burst_valid;
  wire [113:0] rpt_burst_data;
  wire [1:0] rpt_used_valid;
  wire [51:0] rpt_used_data;
  wire [1:0] rpt_fs_mark;
  wire [1:0] rpt_ev_valid;
  wire [63:0] rpt_ev_data;

  // The slice arbiter may refuse any request; it grants only requesters.
  lr_rpt #(
      .NPORT(NPORT),
      .NALLOC(8),
      .FIFO_DEPTH(16),
      .FIFO_SPARE(4)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(rpt_init_done),
      .rpt_init_done(rpt_init_done),
      .fs(fs),
      .co(co),
      .st_valid(st_valid),
      .st_ready(st_ready),
      .st_data(st_data),
      .rpt_fs_ready(rpt_fs_ready),
      .arb_fs_release(arb_fs_release),
      .map_rp_valid(map_rp_valid),
      .rpt_rp_ready(rpt_rp_ready),
      .map_rp_data(map_rp_data),
      .asg_p1_rd(asg_p1_rd),
      .asg_p1_port(asg_p1_port),
      .asg_p1_index(asg_p1_index),
      .rpt_p1_demand(rpt_p1_demand),
      .rpt_req(rpt_req),
      .rpt_gnt(rpt_req & gnt_mask),
      .csr_rpt_cfg(csr_rpt_cfg),
      .csr_bank(csr_bank),
      .csr_frame_num(csr_frame_num),
      .rpt_burst_valid(rpt_burst_valid),
      .burst_ready(burst_ready),
      .rpt_burst_data(rpt_burst_data),
      .rpt_used_valid(rpt_used_valid),
      .used_ready(used_ready),
      .rpt_used_data(rpt_used_data),
      .tme_busy(tme_busy),
      .rpt_fs_mark(rpt_fs_mark),
      .rpt_ev_valid(rpt_ev_valid),
      .rpt_ev_data(rpt_ev_data)
  );

  // A released FS barrier at the head, with its mark given and tme_busy low,
  // is owed a removal. Count the cycles in a row that it stays owed.
  wire [1:0] owed;
  wire [1:0] removed;
  reg [2:0] wait_q[0:1];

  assign owed[0] = dut.g_port[0].u_port.fs_go && (dut.g_port[0].u_port.release_count_q != 4'd0);
  assign owed[1] = dut.g_port[1].u_port.fs_go && (dut.g_port[1].u_port.release_count_q != 4'd0);
  assign removed[0] = dut.g_port[0].u_port.fs_pop;
  assign removed[1] = dut.g_port[1].u_port.fs_pop;

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < NPORT; i = i + 1) begin
      if (!rst_n) begin
        wait_q[i] <= 3'd0;
      end else begin
        wait_q[i] <= (owed[i] && !removed[i]) ? wait_q[i] + 3'd1 : 3'd0;
      end
    end
  end

  // the barrier leaves in the cycle in which it becomes owed
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < NPORT; i = i + 1) begin
        assert (wait_q[i] < BOUND);
        assert (!removed[i] || owed[i]);
      end
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (removed[1] && dut.g_port[1].u_port.fs_marked_q);
      cover (removed[0] && dut.g_port[0].u_port.head_data[57]);
      cover (arb_fs_release[0] && !dut.g_port[0].u_port.fs_head && removed[0] == 1'b0 &&
             dut.head_valid[0]);
    end
  end
`endif

endmodule

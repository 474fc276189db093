// Event queues and interrupts
module lr_evq #(
    parameter integer NPORT = 4
) (
    clk,
    rst_n,
    csr_evq_en,
    csr_bank,
    ev_valid,
    ev_data,
    csr_ur_req,
    csr_ur_write,
    csr_ur_port,
    csr_ur_addr,
    csr_ur_wdata,
    csr_ur_strb,
    evq_ur_done,
    evq_ur_rdata,
    evq_ur_err,
    irq
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_evq_defs.vh"

  localparam integer NSRC = LR_EVS_N;

  input wire clk;
  input wire rst_n;

  // port configuration
  input wire [NPORT*16-1:0] csr_evq_en;
  input wire [NPORT-1:0] csr_bank;

  // event records, element p*NSRC+s
  input wire [NPORT*NSRC-1:0] ev_valid;
  input wire [NPORT*NSRC*LR_EV_W-1:0] ev_data;

  // unit register bus
  input wire [LR_UR_NTGT-1:0] csr_ur_req;
  input wire csr_ur_write;
  input wire [LR_PORT_W-1:0] csr_ur_port;
  input wire [LR_UR_ADDR_W-1:0] csr_ur_addr;
  input wire [31:0] csr_ur_wdata;
  input wire [3:0] csr_ur_strb;
  output reg evq_ur_done;
  output wire [31:0] evq_ur_rdata;
  output reg evq_ur_err;

  output wire [NPORT-1:0] irq;

  wire [NPORT*LR_EV_W-1:0] pop_data;
  wire [NPORT*LR_EVQ_LEVEL_W-1:0] level;
  wire [NPORT-1:0] overflow;
  wire [NPORT-1:0] irq_en;

  wire req;
  wire [7:0] offset;
  wire is_data;
  wire is_status;
  wire is_ctrl;
  wire ctrl_write;
  reg [LR_EVQ_LEVEL_W-1:0] sel_level;
  reg sel_overflow;
  reg sel_irq_en;
  reg sel_irq;
  reg [31:0] read_word;
  reg read_err;
  reg read_pop;
  reg [LR_EV_W-1:0] popped;

  // answer of the request of the previous cycle
  reg answer_pop_q;
  reg [LR_PORT_W-1:0] answer_port_q;
  reg [31:0] answer_word_q;
  integer q;
  genvar p;

  // Only the port register offset, byte lane 0, the control bits and the
  // EVENT_EN fields are used.
  wire unused_inputs = ^{csr_ur_addr[LR_UR_ADDR_W-1:8], csr_ur_strb[3:1], csr_ur_wdata[31:2], csr_bank};

  // decode the request
  assign req = csr_ur_req[LR_UR_EVQ];
  assign offset = csr_ur_addr[7:0];
  assign is_data = offset == LR_P_EVQ_DATA;
  assign is_status = offset == LR_P_EVQ_STATUS;
  assign is_ctrl = offset == LR_P_EVQ_CTRL;
  assign ctrl_write = req && csr_ur_write && is_ctrl && csr_ur_strb[0];

  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      wire port_sel = csr_ur_port == p;
      wire [15:0] enable = csr_evq_en[p*16+:16];

      lr_evq_port u_port (
          .clk(clk),
          .rst_n(rst_n),
          .ev_valid(ev_valid[p*NSRC+:NSRC]),
          .ev_data(ev_data[p*NSRC*LR_EV_W+:NSRC*LR_EV_W]),
          .ev_enable(enable),
          .pop(req && !csr_ur_write && is_data && port_sel),
          .ovf_clear(ctrl_write && port_sel && csr_ur_wdata[LR_EVQ_CTRL_OVF_CLR]),
          .irq_en_write(ctrl_write && port_sel),
          .irq_en_value(csr_ur_wdata[LR_EVQ_CTRL_IRQ_EN]),
          .pop_data(pop_data[p*LR_EV_W+:LR_EV_W]),
          .level(level[p*LR_EVQ_LEVEL_W+:LR_EVQ_LEVEL_W]),
          .overflow(overflow[p]),
          .irq_en(irq_en[p]),
          .irq(irq[p])
      );
    end
  endgenerate

  // select the addressed port
  always @(*) begin
    sel_level = level[LR_EVQ_LEVEL_W-1:0];
    sel_overflow = overflow[0];
    sel_irq_en = irq_en[0];
    sel_irq = irq[0];
    for (q = 1; q < NPORT; q = q + 1) begin
      if (csr_ur_port == q[LR_PORT_W-1:0]) begin
        sel_level = level[q*LR_EVQ_LEVEL_W+:LR_EVQ_LEVEL_W];
        sel_overflow = overflow[q];
        sel_irq_en = irq_en[q];
        sel_irq = irq[q];
      end
    end
  end

  // form the answer from the state of the request cycle
  always @(*) begin
    read_word = 32'd0;
    read_err  = 1'b0;
    read_pop  = 1'b0;
    if (is_data) begin
      if (sel_level == {LR_EVQ_LEVEL_W{1'b0}}) begin
        read_err = !csr_ur_write;
      end else begin
        read_pop = !csr_ur_write;
      end
    end else if (is_status) begin
      read_word[LR_EVQ_ST_LEVEL_LSB+:LR_EVQ_LEVEL_W] = sel_level;
      read_word[LR_EVQ_ST_OVF] = sel_overflow;
      read_word[LR_EVQ_ST_PEND] = sel_overflow || (sel_level != {LR_EVQ_LEVEL_W{1'b0}});
      read_word[LR_EVQ_ST_IRQ] = sel_irq;
    end else if (is_ctrl) begin
      read_word[LR_EVQ_CTRL_IRQ_EN] = sel_irq_en;
    end else begin
      read_err = 1'b1;
    end
    if (csr_ur_write) begin
      read_word = 32'd0;
    end
  end

  // take the record of the port that popped
  always @(*) begin
    popped = pop_data[LR_EV_W-1:0];
    for (q = 1; q < NPORT; q = q + 1) begin
      if (answer_port_q == q[LR_PORT_W-1:0]) begin
        popped = pop_data[q*LR_EV_W+:LR_EV_W];
      end
    end
  end

  // A popped record comes straight from the RAM read of the request
  // cycle, so its answer data is not registered here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_ur_done <= 1'b0;
      evq_ur_err <= 1'b0;
      answer_pop_q <= 1'b0;
      answer_port_q <= {LR_PORT_W{1'b0}};
      answer_word_q <= 32'd0;
    end else begin
      evq_ur_done <= req;
      evq_ur_err <= req && read_err;
      answer_pop_q <= req && read_pop;
      answer_port_q <= csr_ur_port;
      answer_word_q <= req ? read_word : 32'd0;
    end
  end

  assign evq_ur_rdata = answer_pop_q ? popped : answer_word_q;

endmodule

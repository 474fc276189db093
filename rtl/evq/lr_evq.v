// Event queues and interrupts
module lr_evq #(
    parameter integer NPORT = 4
) (
    clk,
    rst_n,
    csr_pcfg,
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
  localparam integer NSLOT = NPORT * NSRC;
  localparam integer PSEL_W = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer RAM_DEPTH = NPORT * LR_EVQ_DEPTH;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam integer WAIT_W = 3;

  input wire clk;
  input wire rst_n;

  // port configuration
  input wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;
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

  output reg [NPORT-1:0] irq;

  // waiting records, one slot per port and source
  reg [NSLOT-1:0] slot_valid_q;
  reg [LR_EV_W-1:0] slot_data_q[0:NSLOT-1];
  reg [NSLOT-1:0] turn_mask_q;

  // queue state per port
  reg [NPORT*LR_EVQ_PTR_W-1:0] head_q;
  reg [NPORT*LR_EVQ_PTR_W-1:0] tail_q;
  reg [NPORT*LR_EVQ_LEVEL_W-1:0] level_q;
  reg [NPORT-1:0] overflow_q;
  reg [NPORT-1:0] irq_en_q;

  // register answer
  reg [31:0] rdata_q;
  reg data_read_q;

  wire req;
  wire [7:0] offset;
  wire is_data;
  wire is_status;
  wire is_ctrl;
  wire ctrl_write;

  reg [NSLOT-1:0] offer;
  reg [NSLOT-1:0] accept;
  reg [NPORT-1:0] drop;
  wire [NSLOT-1:0] collide;
  wire [NSLOT-1:0] later;
  wire [NSLOT-1:0] candidate;
  wire [NSLOT-1:0] serve;
  wire serve_any;
  reg [NPORT-1:0] serve_port;
  reg [PSEL_W-1:0] serve_index;
  reg [LR_EV_W-1:0] serve_data;
  reg [NPORT-1:0] pop;

  reg [LR_EVQ_LEVEL_W-1:0] sel_level;
  reg [LR_EVQ_PTR_W-1:0] sel_head;
  reg sel_overflow;
  reg sel_irq_en;
  reg sel_irq;
  reg [31:0] read_data;
  reg read_err;
  wire data_read;

  wire ram_re;
  wire [RAM_ADDR_W-1:0] ram_raddr;
  wire [LR_EV_W-1:0] ram_rdata;
  wire [RAM_ADDR_W-1:0] ram_waddr;

  // Only the port register offset, byte lane 0, the control bits and the
  // EVENT_EN fields are used.
  wire unused_inputs = ^{csr_ur_addr[LR_UR_ADDR_W-1:8], csr_ur_strb[3:1], csr_ur_wdata[31:2], csr_pcfg};

  // decode the request
  assign req = csr_ur_req[LR_UR_EVQ];
  assign offset = csr_ur_addr[7:0];
  assign is_data = offset == LR_P_EVQ_DATA;
  assign is_status = offset == LR_P_EVQ_STATUS;
  assign is_ctrl = offset == LR_P_EVQ_CTRL;
  assign ctrl_write = req && csr_ur_write && is_ctrl && csr_ur_strb[0];

  // filter the offers by the enables of the active bank
  always @(*) begin : filter_offers
    integer port;
    integer slot;
    reg [15:0] enable;
    for (port = 0; port < NPORT; port = port + 1) begin
      enable = csr_bank[port] ? csr_pcfg[(port*2+1)*LR_PCFG_W+LR_PCFG_EVEN_LSB+:16] :
          csr_pcfg[port*2*LR_PCFG_W+LR_PCFG_EVEN_LSB+:16];
      for (slot = port * NSRC; slot < (port + 1) * NSRC; slot = slot + 1) begin
        offer[slot] = ev_valid[slot] && enable[ev_data[slot*LR_EV_W+LR_EV_CODE_LSB+:4]];
      end
    end
  end

  // Pick the slot to write. A slot whose source offers again in this cycle
  // goes first, so that its new record can take the slot; otherwise the
  // slots take turns from the one after the last written.
  assign collide = slot_valid_q & offer;
  assign later = slot_valid_q & turn_mask_q;
  assign candidate = (|collide) ? collide : ((|later) ? later : slot_valid_q);
  assign serve = candidate & (~candidate + 1'b1);
  assign serve_any = |slot_valid_q;

  always @(*) begin : pick_record
    integer i;
    integer p;
    serve_port  = {NPORT{1'b0}};
    serve_index = {PSEL_W{1'b0}};
    serve_data  = {LR_EV_W{1'b0}};
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (serve[i]) begin
        serve_data = serve_data | slot_data_q[i];
      end
    end
    for (p = 0; p < NPORT; p = p + 1) begin
      serve_port[p] = |serve[p*NSRC+:NSRC];
      if (serve_port[p]) begin
        serve_index = serve_index | p[PSEL_W-1:0];
      end
    end
  end

  // Take the offers of each port in source order into the room left by the
  // queue and the waiting slots. The written slot moves a record from a
  // slot into the queue, so it leaves the room unchanged.
  always @(*) begin : take_offers
    reg [LR_EVQ_LEVEL_W-1:0] room;
    reg [LR_EVQ_LEVEL_W-1:0] taken;
    reg [WAIT_W-1:0] waiting;
    integer port;
    integer slot;
    accept = {NSLOT{1'b0}};
    drop   = {NPORT{1'b0}};
    for (port = 0; port < NPORT; port = port + 1) begin
      waiting = {WAIT_W{1'b0}};
      for (slot = port * NSRC; slot < (port + 1) * NSRC; slot = slot + 1) begin
        waiting = waiting + {{(WAIT_W - 1) {1'b0}}, slot_valid_q[slot]};
      end
      room  = LR_EVQ_DEPTH[LR_EVQ_LEVEL_W-1:0] - level_q[port*LR_EVQ_LEVEL_W+:LR_EVQ_LEVEL_W] - {{(LR_EVQ_LEVEL_W - WAIT_W) {1'b0}}, waiting};
      taken = {LR_EVQ_LEVEL_W{1'b0}};
      for (slot = port * NSRC; slot < (port + 1) * NSRC; slot = slot + 1) begin
        if (offer[slot]) begin
          if ((taken < room) && (!slot_valid_q[slot] || serve[slot])) begin
            accept[slot] = 1'b1;
            taken = taken + 1'b1;
          end else begin
            drop[port] = 1'b1;
          end
        end
      end
    end
  end

  // fill and empty the slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {NSLOT{1'b0}};
      turn_mask_q  <= {NSLOT{1'b0}};
    end else begin
      slot_valid_q <= (slot_valid_q & ~serve) | accept;
      if (serve_any) begin
        turn_mask_q <= ~(serve | (serve - 1'b1));
      end
    end
  end

  always @(posedge clk) begin : hold_records
    integer i;
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (accept[i]) begin
        slot_data_q[i] <= ev_data[i*LR_EV_W+:LR_EV_W];
      end
    end
  end

  // select the addressed port
  always @(*) begin : select_port
    integer p;
    sel_level = level_q[LR_EVQ_LEVEL_W-1:0];
    sel_head = head_q[LR_EVQ_PTR_W-1:0];
    sel_overflow = overflow_q[0];
    sel_irq_en = irq_en_q[0];
    sel_irq = irq[0];
    for (p = 1; p < NPORT; p = p + 1) begin
      if (csr_ur_port == p[LR_PORT_W-1:0]) begin
        sel_level = level_q[p*LR_EVQ_LEVEL_W+:LR_EVQ_LEVEL_W];
        sel_head = head_q[p*LR_EVQ_PTR_W+:LR_EVQ_PTR_W];
        sel_overflow = overflow_q[p];
        sel_irq_en = irq_en_q[p];
        sel_irq = irq[p];
      end
    end
  end

  // pop the addressed queue on a data read
  assign data_read = req && !csr_ur_write && is_data && (sel_level != {LR_EVQ_LEVEL_W{1'b0}});

  always @(*) begin : decode_pop
    integer p;
    for (p = 0; p < NPORT; p = p + 1) begin
      pop[p] = data_read && (csr_ur_port == p[LR_PORT_W-1:0]);
    end
  end

  // queue pointers, flags and the interrupt
  always @(posedge clk or negedge rst_n) begin : step_ports
    reg [LR_EVQ_LEVEL_W-1:0] level_next;
    reg overflow_next;
    reg irq_en_next;
    integer p;
    if (!rst_n) begin
      for (p = 0; p < NPORT; p = p + 1) begin
        head_q[p*LR_EVQ_PTR_W+:LR_EVQ_PTR_W] <= {LR_EVQ_PTR_W{1'b0}};
        tail_q[p*LR_EVQ_PTR_W+:LR_EVQ_PTR_W] <= {LR_EVQ_PTR_W{1'b0}};
        level_q[p*LR_EVQ_LEVEL_W+:LR_EVQ_LEVEL_W] <= {LR_EVQ_LEVEL_W{1'b0}};
      end
      overflow_q <= {NPORT{1'b0}};
      irq_en_q <= {NPORT{1'b1}};
      irq <= {NPORT{1'b0}};
    end else begin
      for (p = 0; p < NPORT; p = p + 1) begin
        level_next = level_q[p*LR_EVQ_LEVEL_W+:LR_EVQ_LEVEL_W] + {{(LR_EVQ_LEVEL_W - 1) {1'b0}}, serve_port[p]} -
            {{(LR_EVQ_LEVEL_W - 1) {1'b0}}, pop[p]};
        overflow_next = drop[p] || (overflow_q[p] && !(ctrl_write && (csr_ur_port == p[LR_PORT_W-1:0]) &&
            csr_ur_wdata[LR_EVQ_CTRL_OVF_CLR]));
        irq_en_next = (ctrl_write && (csr_ur_port == p[LR_PORT_W-1:0])) ?
            csr_ur_wdata[LR_EVQ_CTRL_IRQ_EN] : irq_en_q[p];
        if (pop[p]) begin
          head_q[p*LR_EVQ_PTR_W+:LR_EVQ_PTR_W] <= head_q[p*LR_EVQ_PTR_W+:LR_EVQ_PTR_W] + 1'b1;
        end
        if (serve_port[p]) begin
          tail_q[p*LR_EVQ_PTR_W+:LR_EVQ_PTR_W] <= tail_q[p*LR_EVQ_PTR_W+:LR_EVQ_PTR_W] + 1'b1;
        end
        level_q[p*LR_EVQ_LEVEL_W+:LR_EVQ_LEVEL_W] <= level_next;
        overflow_q[p] <= overflow_next;
        irq_en_q[p] <= irq_en_next;
        irq[p] <= irq_en_next && ((level_next != {LR_EVQ_LEVEL_W{1'b0}}) || overflow_next);
      end
    end
  end

  // queue RAM, one region of LR_EVQ_DEPTH records per port
  generate
    if (NPORT > 1) begin : g_addr
      assign ram_raddr = {csr_ur_port[PSEL_W-1:0], sel_head};
      assign ram_waddr = {serve_index, tail_q[serve_index*LR_EVQ_PTR_W+:LR_EVQ_PTR_W]};
    end else begin : g_addr_one
      assign ram_raddr = sel_head;
      assign ram_waddr = tail_q[LR_EVQ_PTR_W-1:0];
      wire unused_index = ^{serve_index, csr_ur_port};
    end
  endgenerate
  assign ram_re = data_read;

  lr_tpram #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(LR_EV_W)
  ) u_ram (
      .clk(clk),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_we(serve_any),
      .ram_waddr(ram_waddr),
      .ram_wdata(serve_data)
  );

  // form the answer from the state of the request cycle
  always @(*) begin
    read_data = 32'd0;
    read_err  = 1'b0;
    if (is_data) begin
      read_err = !csr_ur_write && (sel_level == {LR_EVQ_LEVEL_W{1'b0}});
    end else if (is_status) begin
      read_data[LR_EVQ_ST_LEVEL_LSB+:LR_EVQ_LEVEL_W] = sel_level;
      read_data[LR_EVQ_ST_OVF] = sel_overflow;
      read_data[LR_EVQ_ST_PEND] = sel_overflow || (sel_level != {LR_EVQ_LEVEL_W{1'b0}});
      read_data[LR_EVQ_ST_IRQ] = sel_irq;
    end else if (is_ctrl) begin
      read_data[LR_EVQ_CTRL_IRQ_EN] = sel_irq_en;
    end else begin
      read_err = 1'b1;
    end
    if (csr_ur_write) begin
      read_data = 32'd0;
    end
  end

  // Answer in the next cycle. A popped record comes from the RAM read made
  // in the request cycle, which never meets the write of a waiting record
  // because a region that holds a record has its write position elsewhere.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_ur_done <= 1'b0;
      rdata_q <= 32'd0;
      data_read_q <= 1'b0;
      evq_ur_err <= 1'b0;
    end else begin
      evq_ur_done <= req;
      rdata_q <= req ? read_data : 32'd0;
      data_read_q <= data_read;
      evq_ur_err <= req && read_err;
    end
  end

  assign evq_ur_rdata = data_read_q ? ram_rdata : rdata_q;

endmodule

// Port timing tests

function automatic bit ports_test_known(input string name);
  ports_test_known = (name == "ports_apb_waits" || name == "ports_status_accept" || name == "ports_reset_init" ||
                      name == "ports_irq");
endfunction

// access kinds of the wait-state tally
localparam integer PK_REG_READ = 0;
localparam integer PK_REG_WRITE = 1;
localparam integer PK_REG_READ_ERR = 2;
localparam integer PK_REG_WRITE_ERR = 3;
localparam integer PK_PENDING_WRITE = 4;
localparam integer PK_COMMIT = 5;
localparam integer PK_UNIT = 6;
localparam integer PK_COUNTER = 7;
localparam integer PK_TABLE_READ = 8;
localparam integer PK_TABLE_WRITE = 9;
localparam integer PK_WINDOW_ERR = 10;
localparam integer PK_COLUMN3_READ = 11;
localparam integer PK_INIT_TABLE = 12;
localparam integer PK_KINDS = 13;
localparam integer PK_UNDECIDED = -1;

// error expectation of one access
localparam integer PE_CLEAR = 0;
localparam integer PE_SET = 1;
localparam integer PE_FREE = 2;

// A unit answers at least one cycle after a request made in the first access cycle, and PREADY
// follows one cycle after the answer, so two wait states is the least a unit access can take.
localparam integer PT_UNIT_WAIT_MIN = 2;
localparam integer PT_UNIT_WAIT_MAX = 3;
localparam integer PT_COUNTER_WAIT_MAX = 7;
localparam integer PT_TABLE_WAIT_MAX = 1098;
localparam integer PT_INIT_CYCLES = 1100;
localparam integer PT_HISTORY = 131072;
localparam integer PT_SLOTS = 64;

// rising edges counted from time zero, with the pins sampled at each
integer pt_edge = 0;
reg [NPORT-1:0] pt_irq_at[0:PT_HISTORY-1];
integer pt_last_fs[0:NPORT-1];
integer pt_prev_fs[0:NPORT-1];
integer pt_last_co[0:NPORT-1];
integer pt_fs_seen[0:NPORT-1];

// edges of the accesses of the running bus sequence, by slot
integer ps_setup_edge[0:PT_SLOTS-1];
integer ps_done_edge[0:PT_SLOTS-1];

// STATUS reads seen at the pins, by the first access cycle
integer pt_status_zero_last = -1;
integer pt_status_one_first = -1;
integer pt_setup_edge = -1;

// reset edges
reg pt_reset_check = 1'b0;
integer pt_reset_rise_edge = -1;
integer pt_reset_faults = 0;
integer pt_reset_samples = 0;
integer pt_ready_first = -1;
integer pt_fs_base[0:NPORT-1];

initial begin : pt_init
  integer p;
  for (p = 0; p < NPORT; p = p + 1) begin
    pt_last_fs[p] = -1;
    pt_prev_fs[p] = -1;
    pt_last_co[p] = -1;
    pt_fs_seen[p] = 0;
  end
end

// outputs low and no transfer in reset, every control output known after it
task automatic pt_reset_watch;
  reg in_reset;
  begin
    in_reset = !rst_n || (pt_reset_rise_edge >= 0 && pt_edge - pt_reset_rise_edge <= 2);
    if (pt_reset_check && in_reset) begin
      pt_reset_samples = pt_reset_samples + 1;
      if (grant_valid !== 0 || timeline_valid !== 0 || status_ready !== 0 || irq !== 0 || pready !== 1'b0) begin
        pt_reset_faults = pt_reset_faults + 1;
        tb_error($sformatf("cycle %0d: outputs not low in reset: grant_valid %b timeline_valid %b status_ready %b irq %b pready %b",
                           tb_cycle, grant_valid, timeline_valid, status_ready, irq, pready));
      end
      if (|(grant_valid & grant_ready) || |(status_valid & status_ready) || |(timeline_valid & timeline_ready))
        tb_error($sformatf("cycle %0d: a stream transfer while the block is in reset", tb_cycle));
    end else if (pt_reset_check && (^{pready, pslverr, status_ready, grant_valid, timeline_valid, irq}) === 1'bx) begin
      pt_reset_faults = pt_reset_faults + 1;
      tb_error($sformatf("cycle %0d: a control output is unknown: pready %b pslverr %b status_ready %b grant_valid %b timeline_valid %b irq %b",
                         tb_cycle, pready, pslverr, status_ready, grant_valid, timeline_valid, irq));
    end
  end
endtask

// status records of the flooded ports, counted while valid is high
reg pt_flood_on[0:NPORT-1];
integer pt_flood_cycles[0:NPORT-1];
integer pt_flood_taken[0:NPORT-1];
integer pt_flood_stall[0:NPORT-1];
integer pt_flood_stall_fs[0:NPORT-1];
integer pt_flood_stall_co[0:NPORT-1];

initial begin : pt_flood_init
  integer p;
  for (p = 0; p < NPORT; p = p + 1) pt_flood_on[p] = 1'b0;
end

task automatic pt_flood_watch;
  integer p;
  begin
    for (p = 0; p < NPORT; p = p + 1) begin
      if (pt_flood_on[p] && rst_n && status_valid[p]) begin
        pt_flood_cycles[p] = pt_flood_cycles[p] + 1;
        if (status_ready[p]) pt_flood_taken[p] = pt_flood_taken[p] + 1;
        else if (pt_flood_stall[p] < 0) begin
          pt_flood_stall[p] = pt_edge;
          pt_flood_stall_fs[p] = pt_last_fs[p];
          pt_flood_stall_co[p] = pt_last_co[p];
        end
      end
    end
  end
endtask

always @(posedge clk) begin : pt_sample
  integer p;
  pt_edge = pt_edge + 1;
  pt_irq_at[pt_edge%PT_HISTORY] = irq;
  for (p = 0; p < NPORT; p = p + 1) begin
    if (frame_start[p]) begin
      pt_prev_fs[p] = pt_last_fs[p];
      pt_last_fs[p] = pt_edge;
      pt_fs_seen[p] = pt_fs_seen[p] + 1;
    end
    if (cutoff[p]) pt_last_co[p] = pt_edge;
  end

  // sequence slots and STATUS reads
  if (psel && !penable) pt_setup_edge = pt_edge;
  if (u_apb.seq_running && psel && !penable) ps_setup_edge[u_apb.seq_index] = pt_edge;
  if (u_apb.seq_running && psel && penable && pready) ps_done_edge[u_apb.seq_index] = pt_edge;
  if (psel && penable && pready && !pwrite && paddr == LR_REG_STATUS && !pslverr) begin
    if (prdata[0] && pt_status_one_first < 0) pt_status_one_first = pt_setup_edge + 1;
    if (!prdata[0]) pt_status_zero_last = pt_setup_edge + 1;
  end
  if (rst_n && pt_ready_first < 0 && (|status_ready)) pt_ready_first = pt_edge;
  pt_reset_watch;
  pt_flood_watch;
end

// cycles of reset, counted from the rise of rst_n
always @(posedge rst_n) begin : pt_reset_rise
  integer p;
  pt_reset_rise_edge = pt_edge;
  pt_ready_first = -1;
  pt_status_zero_last = -1;
  pt_status_one_first = -1;
  for (p = 0; p < NPORT; p = p + 1) pt_fs_base[p] = pt_fs_seen[p];
end

// Every control output must be low from the assertion of rst_n to the second rising edge after
// its release, and known in every cycle after that.
always @(negedge rst_n) begin
  #0.1;
  if (pt_reset_check) begin
    pt_reset_samples = pt_reset_samples + 1;
    if (grant_valid !== 0 || timeline_valid !== 0 || status_ready !== 0 || irq !== 0 || pready !== 1'b0) begin
      pt_reset_faults = pt_reset_faults + 1;
      tb_error($sformatf("cycle %0d: outputs not low right after rst_n fell: grant_valid %b timeline_valid %b status_ready %b irq %b pready %b",
                         tb_cycle, grant_valid, timeline_valid, status_ready, irq, pready));
    end
  end
end

// The stream outputs and irq must not follow a stream input or strobe of the same cycle. Every
// few cycles the bus models invert their stream outputs and strobes for a moment between two
// rising edges, which the block never samples, and the outputs of the block must hold still.
// The registers of the bus models are written directly, because a released force on a port
// net keeps its forced value in Verilator.
reg pt_input_check = 1'b0;
integer pt_input_period = 3;
integer pt_input_probes = 0;
integer pt_input_faults = 0;
reg pt_probe_cycle = 1'b0;

generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_pt_probe
    always @(negedge clk) begin : invert
      reg valid_now;
      reg [LR_ST_W-1:0] data_now;
      reg grant_ready_now;
      reg timeline_ready_now;
      #0.1;
      if (pt_probe_cycle) begin
        valid_now = g_port[gi].u_up.status_valid;
        data_now = g_port[gi].u_up.status_data;
        grant_ready_now = g_port[gi].u_dn.grant_ready;
        timeline_ready_now = g_rx[gi].u_rx.timeline_ready;
        g_port[gi].u_up.status_valid = ~valid_now;
        g_port[gi].u_up.status_data = ~data_now;
        g_port[gi].u_dn.grant_ready = ~grant_ready_now;
        g_rx[gi].u_rx.timeline_ready = ~timeline_ready_now;
        #0.25;
        g_port[gi].u_up.status_valid = valid_now;
        g_port[gi].u_up.status_data = data_now;
        g_port[gi].u_dn.grant_ready = grant_ready_now;
        g_rx[gi].u_rx.timeline_ready = timeline_ready_now;
      end
    end
  end
endgenerate

initial begin : pt_input_probe
  reg [NPORT-1:0] fs_now;
  reg [NPORT-1:0] co_now;
  reg [NPORT-1:0] valid_now;
  reg [NPORT-1:0] grant_ready_now;
  reg [NPORT-1:0] timeline_ready_now;
  reg [NPORT-1:0] grant_valid_was;
  reg [NPORT*LR_GD_W-1:0] grant_data_was;
  reg [NPORT-1:0] status_ready_was;
  reg [NPORT-1:0] timeline_valid_was;
  reg [NPORT*LR_TL_W-1:0] timeline_data_was;
  reg [NPORT-1:0] irq_was;
  reg moved;
  void'($value$plusargs("input_probe=%d", pt_input_period));
  forever begin
    @(negedge clk);
    pt_probe_cycle = pt_input_check && rst_n && pt_input_period > 0 && pt_edge % pt_input_period == 0;
    if (pt_probe_cycle) begin
      #0.05;
      fs_now = u_strobe.frame_start;
      co_now = u_strobe.cutoff;
      valid_now = status_valid;
      grant_ready_now = grant_ready;
      timeline_ready_now = timeline_ready;
      grant_valid_was = grant_valid;
      grant_data_was = grant_data;
      status_ready_was = status_ready;
      timeline_valid_was = timeline_valid;
      timeline_data_was = timeline_data;
      irq_was = irq;
      #0.05;
      u_strobe.frame_start = ~fs_now;
      u_strobe.cutoff = ~co_now;
      #0.15;
      moved = grant_valid !== grant_valid_was || grant_data !== grant_data_was || status_ready !== status_ready_was ||
          timeline_valid !== timeline_valid_was || timeline_data !== timeline_data_was || irq !== irq_was;
      if (status_valid !== ~valid_now || grant_ready !== ~grant_ready_now || timeline_ready !== ~timeline_ready_now ||
          frame_start !== ~fs_now)
        tb_error($sformatf("cycle %0d: the probe did not invert the inputs", tb_cycle));
      #0.05;
      u_strobe.frame_start = fs_now;
      u_strobe.cutoff = co_now;
      #0.1;
      pt_input_probes = pt_input_probes + 1;
      if (moved) begin
        pt_input_faults = pt_input_faults + 1;
        if (pt_input_faults <= 8)
          tb_error($sformatf("cycle %0d: an output followed the inputs of its own cycle: grant_valid %b->%b status_ready %b->%b timeline_valid %b->%b irq %b->%b",
                             tb_cycle, grant_valid_was, grant_valid, status_ready_was, status_ready, timeline_valid_was,
                             timeline_valid, irq_was, irq));
      end
      if (status_valid !== valid_now || grant_ready !== grant_ready_now || timeline_ready !== timeline_ready_now ||
          frame_start !== fs_now || cutoff !== co_now)
        tb_error($sformatf("cycle %0d: the inputs did not return to their drivers after the probe", tb_cycle));
    end
  end
end

// expectation of each access of a sequence
integer pa_kind[0:PT_SLOTS-1];
integer pa_error[0:PT_SLOTS-1];
reg [31:0] pa_mask[0:PT_SLOTS-1];
reg [31:0] pa_value[0:PT_SLOTS-1];
integer pa_depends[0:PT_SLOTS-1];

// tally of the wait states by kind
integer pt_tally_count[0:PK_KINDS-1];
integer pt_tally_least[0:PK_KINDS-1];
integer pt_tally_most[0:PK_KINDS-1];
integer pt_tally_errors[0:PK_KINDS-1];
integer pt_undecided;

localparam integer PD_NONE = 0;
localparam integer PD_SHADOW_REG = 1;
localparam integer PD_SHADOW_TABLE = 2;
localparam integer PD_COMMIT = 3;

function automatic string pk_name(input integer kind);
  case (kind)
    PK_REG_READ: pk_name = "register read";
    PK_REG_WRITE: pk_name = "register write";
    PK_REG_READ_ERR: pk_name = "register read with PSLVERR";
    PK_REG_WRITE_ERR: pk_name = "register write with PSLVERR";
    PK_PENDING_WRITE: pk_name = "shadow or COMMIT write while pending";
    PK_COMMIT: pk_name = "COMMIT write accepted";
    PK_UNIT: pk_name = "quiet-window or event-queue register";
    PK_COUNTER: pk_name = "counter window";
    PK_TABLE_READ: pk_name = "table read";
    PK_TABLE_WRITE: pk_name = "shadow table write";
    PK_WINDOW_ERR: pk_name = "active or column 3 write";
    PK_COLUMN3_READ: pk_name = "column 3 read";
    default: pk_name = "table read during initialization";
  endcase
endfunction

// wait states allowed for each kind
function automatic integer pk_least(input integer kind);
  case (kind)
    PK_REG_READ, PK_REG_READ_ERR, PK_TABLE_READ, PK_INIT_TABLE: pk_least = 1;
    PK_UNIT, PK_COUNTER: pk_least = PT_UNIT_WAIT_MIN;
    default: pk_least = 0;
  endcase
endfunction

function automatic integer pk_most(input integer kind);
  case (kind)
    PK_REG_READ, PK_REG_READ_ERR: pk_most = 1;
    PK_UNIT: pk_most = PT_UNIT_WAIT_MAX;
    PK_COUNTER: pk_most = PT_COUNTER_WAIT_MAX;
    PK_TABLE_READ, PK_TABLE_WRITE: pk_most = PT_TABLE_WAIT_MAX;
    PK_INIT_TABLE: pk_most = PT_INIT_CYCLES + PT_TABLE_WAIT_MAX;
    default: pk_most = 0;
  endcase
endfunction

task automatic pt_tally_clear;
  integer k;
  begin
    for (k = 0; k < PK_KINDS; k = k + 1) begin
      pt_tally_count[k] = 0;
      pt_tally_least[k] = -1;
      pt_tally_most[k] = -1;
      pt_tally_errors[k] = 0;
    end
    pt_undecided = 0;
  end
endtask

// add one access with its expectation
task automatic pa_add(input bit write, input [LR_PADDR_W-1:0] address, input [31:0] data, input integer gap,
                      input integer kind, input integer error, input [31:0] mask, input [31:0] value,
                      input integer depends);
  begin
    pa_kind[as_count] = kind;
    pa_error[as_count] = error;
    pa_mask[as_count] = mask;
    pa_value[as_count] = value;
    pa_depends[as_count] = depends;
    as_add(write, address, data, gap, AG_NONE, AX_MODEL, 0);
  end
endtask

// check one completed access against its kind
task automatic pa_judge(input string label, input integer k, input integer kind, input integer error);
  integer waits;
  reg [31:0] data;
  begin
    waits = u_apb.seq_waits[k];
    data = u_apb.seq_read_data[k];
    pt_tally_count[kind] = pt_tally_count[kind] + 1;
    if (pt_tally_least[kind] < 0 || waits < pt_tally_least[kind]) pt_tally_least[kind] = waits;
    if (waits > pt_tally_most[kind]) pt_tally_most[kind] = waits;
    if (u_apb.seq_error[k]) pt_tally_errors[kind] = pt_tally_errors[kind] + 1;
    tb_check(waits >= pk_least(kind) && waits <= pk_most(kind),
             $sformatf("%s: %s of %h (%s) completed at cycle %0d after %0d wait states, allowed %0d to %0d", label,
                       u_apb.seq_write[k] ? "write" : "read", u_apb.seq_address[k], pk_name(kind), ps_done_edge[k],
                       waits, pk_least(kind), pk_most(kind)));
    if (error != PE_FREE)
      tb_check(u_apb.seq_error[k] == error[0],
               $sformatf("%s: %s of %h (%s) completed at cycle %0d with PSLVERR %0d, expected %0d", label,
                         u_apb.seq_write[k] ? "write" : "read", u_apb.seq_address[k], pk_name(kind), ps_done_edge[k],
                         u_apb.seq_error[k], error));
    if (!u_apb.seq_write[k] && u_apb.seq_error[k])
      tb_check(data == 32'd0, $sformatf("%s: read of %h ended with PSLVERR and data %h, zero expected", label,
                                        u_apb.seq_address[k], data));
    else if (!u_apb.seq_write[k] && pa_mask[k] != 32'd0)
      tb_check((data & pa_mask[k]) == pa_value[k],
               $sformatf("%s: read of %h returned %h, expected %h under mask %h", label, u_apb.seq_address[k], data,
                         pa_value[k], pa_mask[k]));
  end
endtask

// ports whose commit the test drives, and ports that never commit
function automatic bit pt_commit_port(input integer p);
  pt_commit_port = (NPORT > 2) ? (p == 1 || p == 2) : (p == 1);
endfunction

function automatic integer pt_steady_port;
  integer p;
  begin
    p = draw(nports);
    while (pt_commit_port(p)) p = draw(nports);
    pt_steady_port = p;
  end
endfunction

// an unmapped offset of a port register block
function automatic [7:0] pt_unmapped_offset;
  integer k;
  begin
    k = draw(23);
    if (k < 4) pt_unmapped_offset = 8'h30 + k * 4;
    else if (k == 4) pt_unmapped_offset = 8'h64;
    else if (k < 9) pt_unmapped_offset = 8'h90 + (k - 5) * 4;
    else pt_unmapped_offset = 8'hC0 + (k - 9) * 4;
  end
endfunction

// an address that no register answers: a global offset, a port offset or a port the build lacks
function automatic [LR_PADDR_W-1:0] pt_unmapped_address;
  integer k;
  begin
    k = draw(3);
    if (k == 0) pt_unmapped_address = 18'h00014 + draw(1019) * 4;
    else if (k == 1) pt_unmapped_address = port_reg(draw(nports), pt_unmapped_offset());
    else pt_unmapped_address = port_reg(NPORT + draw(4), draw(64) * 4);
  end
endfunction

// one random access, with the port c whose commit the sequence follows
task automatic pa_random(input integer c, input integer gap);
  integer p;
  integer k;
  integer i;
  integer column;
  reg [31:0] value;
  reg [LR_PADDR_W-1:0] address;
  begin
    p = draw(nports);
    case (draw(18))
      0: begin
        k = draw(3);
        value = (k == 0) ? LR_ID_VALUE : (k == 1) ? LR_VERSION_VALUE : (NPORT | (NALLOC << 4) | (NONU << 16));
        pa_add(1'b0, LR_REG_ID + k * 4, 0, gap, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, value, PD_NONE);
      end
      1: begin
        value = apb_word();
        pa_add(1'b1, LR_REG_SCRATCH, value, gap, PK_REG_WRITE, PE_CLEAR, 0, 0, PD_NONE);
        pa_add(1'b0, LR_REG_SCRATCH, 0, draw(2), PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, value, PD_NONE);
      end
      2: pa_add(1'b0, LR_REG_STATUS, 0, gap, PK_REG_READ, PE_CLEAR, 32'h1, 32'h1, PD_NONE);
      3: begin
        k = draw(28);
        if (k < 12) address = port_reg(p, k * 4);
        else if (k < 16 || (k < 20 && !pt_commit_port(p))) address = port_reg(p, LR_P_COMMIT + (k - 12) * 4);
        else if (k < 20) address = port_reg(p, LR_P_COMMIT + (k - 16) * 4);
        else address = port_reg(p, LR_P_ONU_EN0 + (k - 20) * 4);
        pa_add(1'b0, address, 0, gap, PK_REG_READ, PE_CLEAR, 0, 0, PD_NONE);
      end
      4: begin
        k = draw(8);
        pa_add(1'b1, port_reg(p, LR_P_ONU_EN0 + k * 4), u_model.onu_now[p][k*32+:32], gap, PK_REG_WRITE, PE_CLEAR, 0,
               0, PD_NONE);
      end
      5: begin

        // the shadowed registers keep their values, so the commits change nothing
        p = draw(2) ? c : pt_steady_port();
        k = draw(12);
        pa_add(1'b1, port_reg(p, k * 4), u_model.reg_shadow[p*12+k], gap, PK_REG_WRITE, PE_CLEAR, 0, 0,
               (p == c) ? PD_SHADOW_REG : PD_NONE);
      end
      6: begin
        k = draw(3);
        if (k == 0) begin
          address = port_reg(p, LR_P_CAPACITY);
          value = 38881 + draw(26655);
        end else if (k == 1) begin
          address = port_reg(p, LR_P_DBA_CYCLE);
          value = draw(2) ? 0 : 9 + draw(7);
        end else begin
          address = port_reg(p, LR_P_PROFILE0 + draw(4) * 4);
          value = ((56 + draw(100)) << 16) | ((100 + draw(100)) << 8) | (100 + draw(100));
        end
        pa_add(1'b1, address, value, gap, PK_REG_WRITE_ERR, PE_SET, 0, 0, PD_NONE);
        pa_add(1'b0, address, 0, draw(2), PK_REG_READ, PE_CLEAR, 0, 0, PD_NONE);
      end
      7: begin
        k = draw(13);
        if (k < 4) address = LR_REG_ID + k * 4;
        else address = port_reg(p, LR_P_COMMIT_STATUS + (k - 4) * 4);
        pa_add(1'b1, address, apb_word(), gap, PK_REG_WRITE_ERR, PE_SET, 0, 0, PD_NONE);
      end
      8: pa_add(1'b0, pt_unmapped_address(), 0, gap, PK_REG_READ_ERR, PE_SET, 0, 0, PD_NONE);
      9: pa_add(1'b1, pt_unmapped_address(), apb_word(), gap, PK_REG_WRITE_ERR, PE_SET, 0, 0, PD_NONE);
      10: pa_add(1'b0, port_reg(p, LR_P_COMMIT), 0, gap, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
      11: begin
        k = draw(7);
        case (k)
          0: pa_add(1'b0, port_reg(p, LR_P_QW_START + draw(2) * 4), 0, gap, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
          1: pa_add(1'b0, port_reg(p, LR_P_REQ_STATUS), 0, gap, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
          2: pa_add(1'b1, port_reg(p, LR_P_QW_START), u_model.qw_start[p], gap, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
          3: pa_add(draw(2), port_reg(p, 8'h7C), apb_word(), gap, PK_UNIT, PE_SET, 0, 0, PD_NONE);
          4: pa_add(1'b1, port_reg(p, LR_P_REQ_STATUS), apb_word(), gap, PK_UNIT, PE_SET, 0, 0, PD_NONE);
          5: begin

            // a window shorter than a PLOAM grant is refused and queues nothing
            pa_add(1'b1, port_reg(p, LR_P_QW_LENGTH), draw(12), gap, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
            pa_add(1'b1, port_reg(p, LR_P_QW_PUSH), draw(NALLOC), draw(2), PK_UNIT, PE_SET, 0, 0, PD_NONE);
          end
          default: pa_add(1'b0, port_reg(p, LR_P_PLOAM_PUSH), 0, gap, PK_UNIT, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
        endcase
      end
      12: begin

        // the event queue of a committing port is read between rounds
        p = pt_steady_port();
        k = draw(6);
        case (k)
          0: pa_add(1'b0, port_reg(p, LR_P_EVQ_STATUS), 0, gap, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
          1: pa_add(1'b0, port_reg(p, LR_P_EVQ_CTRL), 0, gap, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
          2: pa_add(1'b1, port_reg(p, LR_P_EVQ_CTRL), {31'd0, u_model.evq_irq_en[p]}, gap, PK_UNIT, PE_CLEAR, 0, 0,
                    PD_NONE);
          3: pa_add(1'b0, port_reg(p, LR_P_EVQ_DATA), 0, gap, PK_UNIT, PE_FREE, 0, 0, PD_NONE);
          4: pa_add(1'b1, port_reg(p, LR_P_EVQ_STATUS), apb_word(), gap, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
          default: pa_add(draw(2), port_reg(p, 8'h8C), apb_word(), gap, PK_UNIT, PE_SET, 0, 0, PD_NONE);
        endcase
      end
      13: begin
        address = entry_address(LR_WIN_COUNTERS, p, draw(NALLOC), draw(4) * 4);
        if (draw(4) == 0) pa_add(1'b1, address, apb_word(), gap, PK_COUNTER, PE_SET, 0, 0, PD_NONE);
        else pa_add(1'b0, address, 0, gap, PK_COUNTER, PE_CLEAR, 0, 0, PD_NONE);
      end
      14: begin
        p = pt_steady_port();
        address = entry_address(draw(2) ? LR_WIN_CFG_SHADOW : LR_WIN_CFG_ACTIVE, p, draw(NALLOC), draw(3) * 4);
        pa_add(1'b0, address, 0, gap, PK_TABLE_READ, PE_CLEAR, 0, 0, PD_NONE);
      end
      15: begin
        p = draw(2) ? c : pt_steady_port();
        i = draw(NALLOC);
        column = draw(3);
        pa_add(1'b1, entry_address(LR_WIN_CFG_SHADOW, p, i, column * 4), u_model.cfg_shadow[p*NALLOC+i][column*32+:32], gap,
               PK_TABLE_WRITE, PE_CLEAR, 0, 0, (p == c) ? PD_SHADOW_TABLE : PD_NONE);
      end
      16: begin
        if (draw(2)) address = entry_address(LR_WIN_CFG_ACTIVE, p, draw(NALLOC), draw(4) * 4);
        else address = entry_address(LR_WIN_CFG_SHADOW, p, draw(NALLOC), 4'hC);
        pa_add(1'b1, address, apb_word(), gap, PK_WINDOW_ERR, PE_SET, 0, 0, PD_NONE);
      end
      default: begin

        // Column 3 of a port in its copy phase is left out, because the shadow window then
        // waits while column 3 reads without waiting.
        p = pt_steady_port();
        address = entry_address(draw(2) ? LR_WIN_CFG_SHADOW : LR_WIN_CFG_ACTIVE, p, draw(NALLOC), 4'hC);
        pa_add(1'b0, address, 0, gap, PK_COLUMN3_READ, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
      end
    endcase
  end
endtask

// print the tally and require every kind
task automatic pt_tally_report(input integer kinds);
  integer k;
  begin
    for (k = 0; k < kinds; k = k + 1) begin
      $display("  %s: %0d accesses, %0d with PSLVERR, wait states %0d to %0d, allowed %0d to %0d", pk_name(k),
               pt_tally_count[k], pt_tally_errors[k], pt_tally_least[k], pt_tally_most[k], pk_least(k), pk_most(k));
      tb_check(pt_tally_count[k] > 0, $sformatf("no access of kind %s", pk_name(k)));
    end
    $display("  %0d accesses whose commit state could not be told apart were left unjudged", pt_undecided);
  end
endtask

// Read the event queues of the committing ports between rounds, away from their frame starts.
// The model learns whether a port flipped from a STATUS read of the testbench, which a round can
// keep off the bus for a thousand cycles, and until then it would judge a COMMIT_DONE record or
// the queue level against the old bank. The background reader is off for these ports, because
// a read that it queues before a frame start can wait behind a round and complete after it.
task automatic pt_drain_committing(input string label);
  integer p;
  integer count;
  bit overflow;
  begin
    for (p = 0; p < nports; p = p + 1) begin
      if (pt_commit_port(p)) begin
        while (u_model.flip_query[p] || pt_edge - pt_last_fs[p] < 200 ||
               (u_strobe.next_fs[p] >= 0 && u_strobe.next_fs[p] - u_strobe.cycle < 200))
          @(posedge clk);
        events_drain(p, 1'b1, count, overflow);
        tb_check(!overflow, $sformatf("%s: port %0d: event queue overflow", label, p));
      end
    end
  end
endtask

// check that the probes ran
task automatic pt_probes_report;
  begin
    $display("output probes: %0d, faults %0d", pt_input_probes, pt_input_faults);
    tb_check(pt_input_probes >= 1000, $sformatf("only %0d output probes ran", pt_input_probes));
  end
endtask

// Register, unit, counter and table accesses of every kind, and the cases that end with PSLVERR,
// while loaded ports run their jobs and two ports commit again and again. Each access must take
// exactly the wait states of its kind.
task automatic test_ports_apb_waits;
  integer p;
  integer c;
  integer k;
  integer round;
  integer first;
  integer last;
  integer target;
  integer kind;
  integer pending;
  integer commits;
  integer phases[0:7];
  integer start_frames[0:NPORT-1];
  integer round_start;
  integer round_longest;
  integer straddled;
  reg reader_was[0:NPORT-1];
  reg [31:0] s0;
  reg [31:0] s1;
  reg [31:0] s2;
  string label;
  begin
    if (frames == 0) frames = 6;
    pt_tally_clear;
    for (k = 0; k < 8; k = k + 1) phases[k] = 0;
    commits = 0;
    round_longest = 0;
    straddled = 0;
    pt_input_check = 1'b1;
    pt_reset_check = 1'b1;
    bring_up(1'b0, 300);
    for (p = 0; p < nports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, 0);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit_admitted(0);
      if (NPORT > 1) commit_admitted(1);
      if (NPORT > 2) commit_admitted(2);
      if (NPORT > 3) commit_admitted(3);
    join
    run_frames(0, 2);
    u_model.clear_statistics;
    for (p = 0; p < nports; p = p + 1) start_frames[p] = u_strobe.fs_count[p];
    for (p = 0; p < nports; p = p + 1) begin
      reader_was[p] = evq_reader_on[p];
      if (pt_commit_port(p)) evq_reader_on[p] = 1'b0;
    end
    $display("cycle %0d: four loaded ports committed, access rounds start", tb_cycle);

    // rounds of accesses, each framed by COMMIT_STATUS reads of one committing port
    target = u_strobe.fs_count[0] + frames;
    round = 0;
    while (u_strobe.fs_count[0] < target) begin
      c = (NPORT > 2 && round % 2 == 1) ? 2 : 1;
      label = $sformatf("round %0d", round);
      repeat (draw(600)) @(posedge clk);
      wait_bus;
      round_start = pt_edge;
      as_clear;
      pa_add(1'b0, port_reg(c, LR_P_COMMIT_STATUS), 0, 1, PK_REG_READ, PE_CLEAR, 0, 0, PD_NONE);
      first = as_count;
      while (as_count < SEQ_SLOTS - 6) pa_random(c, (draw(3) == 0) ? 1 + draw(3) : 0);
      last = as_count;
      pa_add(1'b0, port_reg(c, LR_P_COMMIT_STATUS), 0, 0, PK_REG_READ, PE_CLEAR, 0, 0, PD_NONE);
      pa_add(1'b1, port_reg(c, LR_P_COMMIT), 32'd1, 0, PK_COMMIT, PE_CLEAR, 0, 0, PD_COMMIT);
      pa_add(1'b0, port_reg(c, LR_P_COMMIT_STATUS), 0, 0, PK_REG_READ, PE_CLEAR, 0, 0, PD_NONE);
      as_run(label, ACCESS_LIMIT);
      if (pt_edge - round_start > round_longest) round_longest = pt_edge - round_start;
      for (p = 0; p < nports; p = p + 1) begin
        if (pt_commit_port(p) && pt_last_fs[p] > round_start) begin
          straddled = straddled + 1;
          if (straddled <= 3)
            $display("cycle %0d: %s ran from cycle %0d across the frame start of port %0d at cycle %0d", tb_cycle, label,
                     round_start, p, pt_last_fs[p]);
        end
      end
      s0 = u_apb.seq_read_data[0];
      s1 = u_apb.seq_read_data[last];
      s2 = u_apb.seq_read_data[last+2];
      phases[s0[3:1]] = phases[s0[3:1]] + 1;

      // A commit stays pending until it ends, and only a COMMIT write starts one.
      if (!s0[0]) tb_check(!s1[0], $sformatf("%s: port %0d pending with no COMMIT write, COMMIT_STATUS %h then %h", label, c, s0, s1));
      pending = (s0[0] && s1[0]) ? 1 : (!s0[0] ? 0 : -1);

      // judge every access, with the commit state that decides it
      for (k = 0; k < as_count; k = k + 1) begin
        kind = pa_kind[k];
        if (pa_depends[k] == PD_SHADOW_REG || pa_depends[k] == PD_SHADOW_TABLE) begin
          if (pending == 1) kind = PK_PENDING_WRITE;
          else if (pending < 0) kind = PK_UNDECIDED;
        end else if (pa_depends[k] == PD_COMMIT) begin
          if (!s1[0]) kind = PK_COMMIT;
          else if (s1[3:1] < PHASE_COPY || (s2[0] && s2[3:1] == PHASE_COPY)) kind = PK_PENDING_WRITE;
          else kind = PK_UNDECIDED;
        end
        if (kind == PK_UNDECIDED) pt_undecided = pt_undecided + 1;
        else if (kind == PK_PENDING_WRITE) pa_judge(label, k, kind, PE_SET);
        else pa_judge(label, k, kind, pa_error[k]);
      end
      if (!s1[0]) begin
        commits = commits + 1;
        tb_check(s2[0], $sformatf("%s: port %0d not pending after an accepted COMMIT write, COMMIT_STATUS %h", label, c, s2));
      end
      pt_drain_committing(label);
      if (round % 8 == 7)
        $display("cycle %0d: %0d rounds of %0d accesses, %0d commits started", tb_cycle, round + 1, as_count, commits);
      round = round + 1;
    end
    $display("wait states of every access kind in %0d rounds:", round);
    pt_tally_report(PK_INIT_TABLE);
    $display("rounds by the phase of the committing port: idle %0d, queued %0d, scan %0d, build %0d, flip %0d, copy %0d",
             phases[0], phases[1], phases[2], phases[3], phases[4], phases[5]);
    $display("longest round %0d cycles, %0d rounds ran across a frame start of a committing port", round_longest,
             straddled);
    tb_check(commits >= 2, $sformatf("only %0d commits started under the rounds", commits));
    tb_check(phases[PHASE_FLIP] > 0 && phases[PHASE_COPY] > 0 && phases[2] + phases[3] > 0,
             "the rounds did not meet the scan or build, the flip and the copy phase");
    pt_probes_report;

    // the maps of every port under the accesses
    for (p = 0; p < nports; p = p + 1) evq_reader_on[p] = reader_was[p];
    run_frames(0, 2);
    for (p = 0; p < nports; p = p + 1) check_port(p, u_strobe.fs_count[p] - start_frames[p] - 2, 0);
  end
endtask

// offer a status record in every cycle on the ports of a mask, and count what is taken
task automatic pt_flood_start(input integer mask);
  integer p;
  begin
    for (p = 0; p < nports; p = p + 1) begin
      pt_flood_cycles[p] = 0;
      pt_flood_taken[p] = 0;
      pt_flood_stall[p] = -1;
      if (mask & (1 << p)) begin
        cl_flood_one[p] = 1'b1;
        pt_flood_on[p] = 1'b1;
      end
    end
  end
endtask

task automatic pt_flood_stop;
  integer p;
  begin
    for (p = 0; p < nports; p = p + 1) begin
      cl_flood_one[p] = 1'b0;
      pt_flood_on[p] = 1'b0;
    end
  end
endtask

// wait until a number of cycles before the next frame start or cut-off of port 0
task automatic pt_before_fs(input integer lead);
  begin
    while (u_strobe.next_fs[0] - u_strobe.cycle != lead) @(negedge clk);
  end
endtask

task automatic pt_before_co(input integer lead);
  begin
    while (u_strobe.next_co[0] < 0 || u_strobe.next_co[0] - u_strobe.cycle != lead) @(negedge clk);
  end
endtask

// A window of 1,500 cycles cannot fill an ingest queue of 2,040 entries that starts near empty,
// whatever the barriers hold, so every port of the mask is held to its rate in the whole window.
task automatic pt_flood_window(input string label, input integer mask, input bit lone);
  integer p;
  begin
    pt_flood_start(mask);
    repeat (1500) @(posedge clk);
    pt_flood_stop;
    for (p = 0; p < nports; p = p + 1) begin
      if (mask & (1 << p)) begin
        $display("cycle %0d: %s, port %0d: %0d records taken in %0d cycles with status_valid high", tb_cycle, label, p,
                 pt_flood_taken[p], pt_flood_cycles[p]);
        tb_check(pt_flood_cycles[p] >= 1400, $sformatf("%s, port %0d: valid high in only %0d cycles", label, p,
                                                        pt_flood_cycles[p]));
        if (lone)
          tb_check(pt_flood_taken[p] == pt_flood_cycles[p],
                   $sformatf("%s, port %0d alone: status_ready low at cycle %0d (%0d after frame start at %0d, %0d after cut-off at %0d), %0d of %0d records taken",
                             label, p, pt_flood_stall[p], pt_flood_stall[p] - pt_flood_stall_fs[p], pt_flood_stall_fs[p],
                             pt_flood_stall[p] - pt_flood_stall_co[p], pt_flood_stall_co[p], pt_flood_taken[p],
                             pt_flood_cycles[p]));
        else
          tb_check(4 * pt_flood_taken[p] >= pt_flood_cycles[p],
                   $sformatf("%s, port %0d of four: %0d records in %0d cycles, below one in four", label, p,
                             pt_flood_taken[p], pt_flood_cycles[p]));
      end
    end
  end
endtask

// Status records offered in every cycle across frame starts and cut-offs, where the barriers
// hold the records back, first on four aligned ports and then on port 0 alone. A lone port must
// take one record in every cycle, each of four ports at least one in four. A long flood of the
// lone port must then be taken at one in two cycles once its queue is full.
task automatic test_ports_status_accept;
  integer p;
  integer k;
  integer all;
  integer taken;
  integer cycles;
  integer start_maps[0:NPORT-1];
  begin
    if (frames == 0) frames = 2;
    pt_input_check = 1'b1;
    pt_reset_check = 1'b1;
    all = (1 << NPORT) - 1;
    bring_up(1'b1, 0);
    for (p = 0; p < nports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, 0);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit_admitted(0);
      if (NPORT > 1) commit_admitted(1);
      if (NPORT > 2) commit_admitted(2);
      if (NPORT > 3) commit_admitted(3);
    join
    run_frames(0, 2);
    u_model.clear_statistics;

    // four aligned ports, across their frame starts and cut-offs
    for (k = 0; k < frames; k = k + 1) begin
      pt_before_fs(300);
      pt_flood_window($sformatf("four ports, frame start %0d", k), all, 1'b0);
      pt_before_co(300);
      pt_flood_window($sformatf("four ports, cut-off %0d", k), all, 1'b0);
    end
    run_frames(0, 1);
    for (p = 0; p < nports; p = p + 1) check_port(p, frames, 0);

    // port 0 alone once the other ports have sent their last records
    for (p = 1; p < nports; p = p + 1) begin
      u_strobe.stop_port(p);
      ready_percent[p] = 100;
    end
    run_frames(0, 2);
    for (p = 0; p < nports; p = p + 1) start_maps[p] = u_model.compared_maps[p];
    for (k = 0; k < frames; k = k + 1) begin
      pt_before_fs(300);
      pt_flood_window($sformatf("port 0 alone, frame start %0d", k), 1, 1'b1);

      // a flood longer than the queue, from the middle of the frame
      wait_in_frame(0, 15000);
      pt_flood_start(1);
      repeat (2000) @(posedge clk);
      $display("cycle %0d: long flood, %0d records taken in the first %0d cycles", tb_cycle, pt_flood_taken[0],
               pt_flood_cycles[0]);
      tb_check(pt_flood_taken[0] == pt_flood_cycles[0],
               $sformatf("long flood of port 0 alone: status_ready low at cycle %0d, %0d cycles after the frame start, before the queue could fill",
                         pt_flood_stall[0], pt_flood_stall[0] - pt_flood_stall_fs[0]));
      repeat (4000) @(posedge clk);
      taken = pt_flood_taken[0];
      cycles = pt_flood_cycles[0];
      repeat (6000) @(posedge clk);
      taken = pt_flood_taken[0] - taken;
      cycles = pt_flood_cycles[0] - cycles;
      pt_flood_stop;
      $display("cycle %0d: long flood, %0d records taken in the last %0d cycles", tb_cycle, taken, cycles);
      tb_check(cycles >= 5900 && 2 * taken + 4 >= cycles,
               $sformatf("long flood of port 0 alone: %0d records in %0d cycles, below one in two", taken, cycles));

      // the cut-off of the same frame, once the long flood has drained
      pt_before_co(300);
      pt_flood_window($sformatf("port 0 alone, cut-off %0d", k), 1, 1'b1);
      run_frames(0, 1);
    end
    run_frames(0, 1);
    check_port(0, u_model.compared_maps[0] - start_maps[0], 0);
    tb_check(u_model.compared_maps[0] - start_maps[0] >= 2 * frames, "port 0 compared too few maps while alone");
    pt_probes_report;
  end
endtask

// judge every access of the last sequence by its own kind
task automatic pa_judge_all(input string label);
  integer k;
  begin
    for (k = 0; k < as_count; k = k + 1) pa_judge(label, k, pa_kind[k], pa_error[k]);
  end
endtask

// reads of every register of the global block and of one port block, each against its reset value
task automatic pa_reset_values(input integer p);
  integer k;
  reg [31:0] value;
  begin
    pa_add(1'b0, LR_REG_STATUS, 0, 0, PK_REG_READ, PE_CLEAR, 32'h0000_0FF1, 0, PD_NONE);
    pa_add(1'b0, LR_REG_ID, 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, LR_ID_VALUE, PD_NONE);
    pa_add(1'b0, LR_REG_VERSION, 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, LR_VERSION_VALUE, PD_NONE);
    pa_add(1'b0, LR_REG_PARAMS, 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, NPORT | (NALLOC << 4) | (NONU << 16), PD_NONE);
    pa_add(1'b0, LR_REG_SCRATCH, 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
    value = apb_word();
    pa_add(1'b1, LR_REG_SCRATCH, value, 0, PK_REG_WRITE, PE_CLEAR, 0, 0, PD_NONE);
    pa_add(1'b0, LR_REG_SCRATCH, 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, value, PD_NONE);
    for (k = 0; k < 12; k = k + 1)
      pa_add(1'b0, port_reg(p, k * 4), 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, (k == 1) ? 1 : 0, PD_NONE);
    for (k = 0; k < 9; k = k + 1)
      pa_add(1'b0, port_reg(p, LR_P_COMMIT + k * 4), 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
    for (k = 0; k < 8; k = k + 1)
      pa_add(1'b0, port_reg(p, LR_P_ONU_EN0 + k * 4), 0, 0, PK_REG_READ, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
    pa_add(1'b0, port_reg(p, LR_P_QW_START), 0, 0, PK_UNIT, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
    pa_add(1'b0, port_reg(p, LR_P_QW_LENGTH), 0, 0, PK_UNIT, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
    pa_add(1'b0, port_reg(p, LR_P_REQ_STATUS), 0, 0, PK_UNIT, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
    pa_add(1'b0, port_reg(p, LR_P_EVQ_STATUS), 0, 0, PK_UNIT, PE_CLEAR, 32'hFFFF_FFFF, 0, PD_NONE);
    pa_add(1'b0, port_reg(p, LR_P_EVQ_CTRL), 0, 0, PK_UNIT, PE_CLEAR, 32'hFFFF_FFFF, 1, PD_NONE);
  end
endtask

// release rst_n at a falling edge and wait for the second rising edge, where the block leaves reset
task automatic pt_release;
  begin
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
  end
endtask

// The bus model drives the setup phase in the cycle after the one in which the test starts it, so
// the first access of a sequence started at the second edge after rst_n rose has its setup phase
// in the first cycle after the block leaves reset.
task automatic pt_first_access(input string label);
  begin
    tb_check(ps_setup_edge[0] - pt_reset_rise_edge == 3,
             $sformatf("%s: the first access had its setup phase in cycle %0d after rst_n rose, 3 intended", label,
                       ps_setup_edge[0] - pt_reset_rise_edge));
  end
endtask

// STATUS read back to back until INIT_DONE, then the bound on the sweep and on status_ready
task automatic pt_init_poll(input string label);
  integer rounds;
  integer k;
  begin
    rounds = 0;
    while (pt_status_one_first < 0 && rounds < 40) begin
      as_clear;
      for (k = 0; k < 40; k = k + 1) pa_add(1'b0, LR_REG_STATUS, 0, 0, PK_REG_READ, PE_CLEAR, 0, 0, PD_NONE);
      as_run(label, ACCESS_LIMIT);
      pa_judge_all(label);
      rounds = rounds + 1;
    end
    $display("cycle %0d: %s: INIT_DONE read 0 up to cycle %0d and 1 from cycle %0d after rst_n rose, status_ready first high at cycle %0d",
             tb_cycle, label, pt_status_zero_last - pt_reset_rise_edge, pt_status_one_first - pt_reset_rise_edge,
             pt_ready_first - pt_reset_rise_edge);
    tb_check(pt_status_one_first >= 0, $sformatf("%s: INIT_DONE never read 1", label));
    tb_check(pt_status_zero_last - pt_reset_rise_edge <= PT_INIT_CYCLES,
             $sformatf("%s: INIT_DONE still 0 in cycle %0d after rst_n rose, limit %0d", label,
                       pt_status_zero_last - pt_reset_rise_edge, PT_INIT_CYCLES));
    tb_check(pt_ready_first < 0 || pt_ready_first > pt_status_zero_last,
             $sformatf("%s: status_ready high at cycle %0d after rst_n rose, while INIT_DONE read 0 at cycle %0d", label,
                       pt_ready_first - pt_reset_rise_edge, pt_status_zero_last - pt_reset_rise_edge));
  end
endtask

// tables and counters read as zero after the sweep, every port
task automatic pt_tables_clear(input string label);
  integer p;
  integer k;
  begin
    as_clear;
    for (p = 0; p < nports; p = p + 1) begin
      for (k = 0; k < 4; k = k + 1)
        pa_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, p, draw(NALLOC), draw(3) * 4), 0, draw(2), PK_TABLE_READ, PE_CLEAR,
               32'hFFFF_FFFF, 0, PD_NONE);
      for (k = 0; k < 4; k = k + 1)
        pa_add(1'b0, entry_address(LR_WIN_CFG_ACTIVE, p, draw(NALLOC), draw(3) * 4), 0, draw(2), PK_TABLE_READ, PE_CLEAR,
               32'hFFFF_FFFF, 0, PD_NONE);
      for (k = 0; k < 4; k = k + 1)
        pa_add(1'b0, entry_address(LR_WIN_COUNTERS, p, draw(NALLOC), draw(4) * 4), 0, draw(2), PK_COUNTER, PE_CLEAR,
               32'hFFFF_FFFF, 0, PD_NONE);
    end
    as_run(label, ACCESS_LIMIT);
    pa_judge_all(label);
  end
endtask

// FRAME of port 0 read back to back across frame starts. A read whose first access cycle starts
// at the edge after the one that samples frame_start returns the new frame, an earlier one the old.
task automatic pt_frame_edges(input integer count);
  integer f;
  integer k;
  integer frame;
  integer old_reads;
  integer new_reads;
  reg [31:0] value;
  reg [31:0] expected;
  begin
    old_reads = 0;
    new_reads = 0;
    for (f = 0; f < count; f = f + 1) begin
      pt_before_fs(9 + f % 3);
      as_clear;
      for (k = 0; k < 8; k = k + 1) pa_add(1'b0, port_reg(0, LR_P_FRAME), 0, 0, PK_REG_READ, PE_CLEAR, 0, 0, PD_NONE);
      as_run("frame edges", ACCESS_LIMIT);
      pa_judge_all("frame edges");
      for (k = 0; k < 8; k = k + 1) begin
        value = u_apb.seq_read_data[k];
        frame = pt_fs_seen[0] - pt_fs_base[0];
        if (ps_setup_edge[k] <= pt_last_fs[0]) frame = frame - 1;
        if (ps_setup_edge[k] <= pt_last_fs[0]) old_reads = old_reads + 1;
        else new_reads = new_reads + 1;
        expected = (frame % 65536) | ((frame % 16) << 16);
        tb_check(value == expected,
                 $sformatf("FRAME read with its first access cycle at cycle %0d, %0d from the edge that sampled frame_start at %0d, returned %h, expected %h",
                           ps_setup_edge[k], ps_setup_edge[k] - pt_last_fs[0], pt_last_fs[0], value, expected));
      end
    end
    $display("cycle %0d: FRAME read %0d times in the old frame and %0d times in the new one around %0d frame starts",
             tb_cycle, old_reads, new_reads, count);
    tb_check(old_reads > 0 && new_reads > 0, "the FRAME reads did not meet both sides of a frame start");
  end
endtask

// Reset at power-up and twice in mid-traffic. In every cycle of reset the outputs are low and no
// transfer is made, register accesses take their usual wait states from the first cycle after
// reset and read their reset values, INIT_DONE comes within 1,100 cycles, status_ready stays low
// until then, table and counter reads wait for the sweep and read zero, and FRAME follows the
// frame starts from the first one after reset.
task automatic test_ports_reset_init;
  integer p;
  integer i;
  integer k;
  integer ports;
  integer start_maps[0:NPORT-1];
  begin
    if (frames == 0) frames = 3;
    ports = (NPORT > 1) ? 2 : 1;
    pt_reset_check = 1'b1;
    pt_input_check = 1'b1;
    pt_tally_clear;

    // power-up reset, with every register read in the first cycles after it
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    pt_release;
    as_clear;
    pa_reset_values(draw(nports));
    as_run("after power-up reset", ACCESS_LIMIT);
    pa_judge_all("after power-up reset");
    pt_first_access("after power-up reset");
    pt_init_poll("power-up");
    pt_tables_clear("tables after power-up");
    watchdog_enable = 1'b1;

    // two ports loaded and committed, FRAME read across frame starts
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 40, co_offset, 0, 0);
    for (p = 1; p < nports; p = p + 1) u_strobe.start_port(p, 40 + draw(frame_cycles), co_offset, 0, 0);
    for (p = 0; p < ports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, 0);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
      ready_percent[p] = 50;
    end
    fork
      commit_admitted(0);
      if (ports > 1) commit_admitted(1);
    join
    run_frames(0, 1);
    pt_frame_edges(6);
    run_frames(0, frames);

    for (i = 0; i < 2; i = i + 1) begin

      // reset while port 0 sends a map and every port offers a status record
      while (!grant_valid[0]) @(posedge clk);
      repeat (5 + draw(40)) @(posedge clk);
      flip_follow_enable = 1'b0;
      wait_bus;
      while (u_apb.busy) @(posedge clk);
      for (p = 0; p < nports; p = p + 1) cl_flood_one[p] = 1'b1;
      @(negedge clk);
      $display("cycle %0d: reset %0d asserted with port 0 sending a map", tb_cycle, i + 1);
      rst_n = 1'b0;
      for (p = 0; p < nports; p = p + 1) u_strobe.stop_port(p);
      repeat (3 + draw(20)) @(posedge clk);
      pt_release;

      // The first access is a table read in the first reset, which must wait for the sweep and
      // read zero, and a register read in the second.
      as_clear;
      if (i == 0) begin
        pa_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 1, LR_E_RATES), 0, 0, PK_INIT_TABLE, PE_CLEAR, 32'hFFFF_FFFF,
               0, PD_NONE);
        pa_add(1'b0, LR_REG_STATUS, 0, 0, PK_REG_READ, PE_CLEAR, 32'h1, 32'h1, PD_NONE);
        pa_add(1'b0, entry_address(LR_WIN_COUNTERS, 0, 1, LR_E_USED_LO), 0, 0, PK_COUNTER, PE_CLEAR, 32'hFFFF_FFFF, 0,
               PD_NONE);
        pa_add(1'b0, entry_address(LR_WIN_CFG_ACTIVE, 0, 16, LR_E_CTRL), 0, 0, PK_TABLE_READ, PE_CLEAR, 32'hFFFF_FFFF,
               0, PD_NONE);
        as_run("table read after reset", ACCESS_LIMIT);
        pa_judge_all("table read after reset");
        pt_first_access("table read after reset");
        $display("cycle %0d: table read from the first cycle after reset completed %0d cycles after rst_n rose",
                 tb_cycle, ps_done_edge[0] - pt_reset_rise_edge);
      end else begin
        pa_reset_values(draw(nports));
        as_run("after reset in traffic", ACCESS_LIMIT);
        pa_judge_all("after reset in traffic");
        pt_first_access("after reset in traffic");
        pt_init_poll("reset in traffic");
      end
      repeat (100) @(posedge clk);
      for (p = 0; p < nports; p = p + 1) cl_flood_one[p] = 1'b0;
      tb_check(pt_ready_first >= 0, "no status_ready after initialization");
      flip_follow_enable = 1'b1;

      // restart, load and compare the maps
      for (p = 0; p < nports; p = p + 1) u_strobe.start_port(p, 20 + draw(frame_cycles), co_offset, 0, 0);
      for (p = 0; p < ports; p = p + 1) begin
        set_port(p, 38000, 1, 64, 3);
        load_full_table(p, 1 - i);
        enable_onus(p, NONU);
      end
      fork
        commit_admitted(0);
        if (ports > 1) commit_admitted(1);
      join
      u_model.clear_statistics;
      run_frames(0, 1);
      if (i == 1) pt_frame_edges(3);
      run_frames(0, frames);
      for (p = 0; p < ports; p = p + 1) check_port(p, frames - 1, 0);
    end
    $display("wait states after the resets:");
    for (k = 0; k < PK_KINDS; k = k + 1)
      if (pt_tally_count[k] > 0)
        $display("  %s: %0d accesses, wait states %0d to %0d, allowed %0d to %0d", pk_name(k), pt_tally_count[k],
                 pt_tally_least[k], pt_tally_most[k], pk_least(k), pk_most(k));
    $display("reset samples: %0d, faults %0d, output probes: %0d, faults %0d", pt_reset_samples, pt_reset_faults,
             pt_input_probes, pt_input_faults);
    tb_check(pt_reset_samples > 20, "too few cycles of reset were checked");
    tb_check(pt_input_probes >= 1000, $sformatf("only %0d output probes ran", pt_input_probes));
  end
endtask

// irq of a port in every cycle of a span, as sampled at the rising edge that ends each cycle
task automatic pt_irq_hold(input string label, input integer p, input integer first, input integer last,
                           input bit value);
  integer c;
  integer wrong;
  begin
    wrong = -1;
    tb_check(last - first < PT_HISTORY && last <= pt_edge && first > 0,
             $sformatf("%s: irq span %0d to %0d is not in the history", label, first, last));
    for (c = first; c <= last; c = c + 1) if (wrong < 0 && pt_irq_at[c%PT_HISTORY][p] !== value) wrong = c;
    tb_check(wrong < 0, $sformatf("%s: irq[%0d] is %b at cycle %0d, %b expected from cycle %0d to %0d", label, p,
                                  pt_irq_at[wrong%PT_HISTORY][p], wrong, value, first, last));
  end
endtask

// the cycle in which the event-queue unit took the access of a slot, two before its PREADY
function automatic integer pt_request_cycle(input integer k);
  pt_request_cycle = ps_done_edge[k] - 2;
endfunction

// every EVQ_STATUS read of the last sequence shows in IRQ the value of the pin in its request cycle
task automatic pt_status_pins(input string label, input integer p);
  integer k;
  reg [31:0] value;
  begin
    for (k = 0; k < as_count; k = k + 1) begin
      if (!u_apb.seq_write[k] && u_apb.seq_address[k] == port_reg(p, LR_P_EVQ_STATUS)) begin
        value = u_apb.seq_read_data[k];
        tb_check(pt_irq_at[pt_request_cycle(k)%PT_HISTORY][p] === value[EVQ_IRQ],
                 $sformatf("%s: EVQ_STATUS %h read in request cycle %0d, irq[%0d] was %b there", label, value,
                           pt_request_cycle(k), p, pt_irq_at[pt_request_cycle(k)%PT_HISTORY][p]));
      end
    end
  end
endtask

// run a sequence of event-queue accesses and judge each
task automatic pt_evq_run(input string label, input integer p);
  begin
    as_run(label, ACCESS_LIMIT);
    pa_judge_all(label);
    pt_status_pins(label, p);
  end
endtask

// read EVQ_STATUS every few cycles until LEVEL reaches a count
task automatic pt_evq_wait_level(input string label, input integer p, input integer level, output integer first_cycle);
  integer polls;
  reg [31:0] value;
  begin
    polls = 0;
    first_cycle = -1;
    value = 0;
    while (value[EVQ_LEVEL_W-1:0] < level && polls < 200) begin
      as_clear;
      pa_add(1'b0, port_reg(p, LR_P_EVQ_STATUS), 0, 8, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
      pt_evq_run(label, p);
      value = u_apb.seq_read_data[0];
      if (value[EVQ_LEVEL_W-1:0] != 0 && first_cycle < 0) first_cycle = pt_request_cycle(0);
      polls = polls + 1;
    end
    tb_check(value[EVQ_LEVEL_W-1:0] >= level, $sformatf("%s: LEVEL %0d after %0d polls, %0d expected", label,
                                                         value[EVQ_LEVEL_W-1:0], polls, level));
  end
endtask

// Queue rogue records on port 0, which each raise one ROGUE event, and wait until the block has
// taken them. They leave the upstream framer behind the records of the frame's bursts.
task automatic pt_rogue(input integer count);
  integer k;
  integer tag;
  integer target;
  integer waited;
  begin
    tag = g_port[0].u_up.frame_number % 16;
    target = u_model.mon_rogue[0] + count;
    for (k = 0; k < count; k = k + 1) g_port[0].u_up.push_burst_record(2, 100 + 64 * k, LR_VERDICT_ROGUE, tag, 0);
    waited = 0;
    while (u_model.mon_rogue[0] < target && waited < 2 * frame_cycles) begin
      @(posedge clk);
      waited = waited + 1;
    end
    tb_check(u_model.mon_rogue[0] >= target, $sformatf("%0d rogue records not taken within two frames", count));
    $display("cycle %0d: %0d rogue records taken after %0d cycles", tb_cycle, count, waited);
  end
endtask

// Pin irq of port 0 checked cycle by cycle against the event queue: it equals the IRQ bit of
// each EVQ_STATUS read in the cycle the unit takes the read, it follows IRQ_EN, the pop of the
// last event and the clear of the overflow flag in the next cycle, and it stays low with events
// queued while IRQ_EN is clear.
task automatic test_ports_irq;
  integer i;
  integer k;
  integer level;
  integer raised;
  integer held_from;
  integer done;
  reg [31:0] value;
  begin
    if (frames == 0) frames = 3;
    pt_reset_check = 1'b1;
    pt_input_check = 1'b1;
    pt_input_period = 2;
    pt_tally_clear;
    bring_up(1'b0, 3);
    set_port(0, 38000, 1, 64, 3);
    load_small_table(0, 0);
    enable_onus(0, 8);
    for (i = 0; i < 18; i = i + 1) begin
      traffic_mode[i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_ON_OFF;
      traffic_rate[i] = 300;
    end
    traffic_epoch = traffic_epoch + 1;
    commit(0);
    u_model.clear_statistics;
    run_frames(0, 2);

    // read the queue empty, then irq must stay low
    evq_reader_on[0] = 1'b0;
    wait_bus;
    wait_in_frame(0, frame_cycles / 4);
    as_clear;
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 1, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
    pt_evq_run("first status", 0);
    level = u_apb.seq_read_data[0][EVQ_LEVEL_W-1:0];
    as_clear;
    for (k = 0; k < level; k = k + 1) pa_add(1'b0, port_reg(0, LR_P_EVQ_DATA), 0, 0, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_DATA), 0, 0, PK_UNIT, PE_SET, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 40, PK_UNIT, PE_CLEAR, 32'h0000_071F, 0, PD_NONE);
    pt_evq_run("drain", 0);
    pt_irq_hold("empty queue", 0, pt_request_cycle(level) + 1, pt_request_cycle(level + 1), 1'b0);
    $display("cycle %0d: %0d events read, queue empty", tb_cycle, level);

    // three events with IRQ_EN set
    pt_rogue(3);
    pt_evq_wait_level("three events", 0, 3, raised);
    as_clear;
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 20, PK_UNIT, PE_CLEAR, 32'h0000_071F, 32'h0000_0603, PD_NONE);
    pa_add(1'b1, port_reg(0, LR_P_EVQ_CTRL), 32'h0, 0, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 0, PK_UNIT, PE_CLEAR, 32'h0000_071F, 32'h0000_0203, PD_NONE);
    pt_evq_run("IRQ_EN clear", 0);
    pt_irq_hold("events queued, IRQ_EN set", 0, raised, pt_request_cycle(1), 1'b1);
    held_from = pt_request_cycle(1) + 1;
    $display("cycle %0d: irq high from cycle %0d, IRQ_EN cleared in cycle %0d", tb_cycle, raised, held_from - 1);

    // more events while IRQ_EN is clear keep irq low
    pt_rogue(2);
    pt_evq_wait_level("five events", 0, 5, done);
    repeat (200) @(posedge clk);
    as_clear;
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 1, PK_UNIT, PE_CLEAR, 32'h0000_071F, 32'h0000_0205, PD_NONE);
    pa_add(1'b1, port_reg(0, LR_P_EVQ_CTRL), 32'h1, 0, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 0, PK_UNIT, PE_CLEAR, 32'h0000_071F, 32'h0000_0605, PD_NONE);
    pt_evq_run("IRQ_EN set", 0);
    pt_irq_hold("events queued, IRQ_EN clear", 0, held_from, pt_request_cycle(1), 1'b0);
    held_from = pt_request_cycle(1) + 1;

    // pop the five, irq drops in the cycle after the last pop
    as_clear;
    for (k = 0; k < 5; k = k + 1) pa_add(1'b0, port_reg(0, LR_P_EVQ_DATA), 0, (k == 0) ? 30 : 0, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 12, PK_UNIT, PE_CLEAR, 32'h0000_071F, 0, PD_NONE);
    pt_evq_run("pop five", 0);
    pt_irq_hold("events queued, IRQ_EN set again", 0, held_from, pt_request_cycle(4), 1'b1);
    pt_irq_hold("queue emptied by a pop", 0, pt_request_cycle(4) + 1, pt_request_cycle(5), 1'b0);
    $display("cycle %0d: irq low from cycle %0d, after the last pop", tb_cycle, pt_request_cycle(4) + 1);

    // overflow: 20 events into 16 places, read back, then OVF_CLR
    evq_overflow_ok[0] = 1'b1;
    wait_in_frame(0, frame_cycles / 4);
    pt_rogue(20);
    pt_evq_wait_level("overflow", 0, 16, raised);
    repeat (300) @(posedge clk);
    as_clear;
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 1, PK_UNIT, PE_CLEAR, 32'h0000_071F, 32'h0000_0710, PD_NONE);
    for (k = 0; k < 16; k = k + 1) pa_add(1'b0, port_reg(0, LR_P_EVQ_DATA), 0, 0, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 6, PK_UNIT, PE_CLEAR, 32'h0000_071F, 32'h0000_0700, PD_NONE);
    pa_add(1'b1, port_reg(0, LR_P_EVQ_CTRL), 32'h3, 9, PK_UNIT, PE_CLEAR, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 0, PK_UNIT, PE_CLEAR, 32'h0000_071F, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_DATA), 0, 3, PK_UNIT, PE_SET, 0, 0, PD_NONE);
    pa_add(1'b0, port_reg(0, LR_P_EVQ_CTRL), 0, 0, PK_UNIT, PE_CLEAR, 32'hFFFF_FFFF, 1, PD_NONE);
    pt_evq_run("overflow", 0);
    pt_irq_hold("full queue and overflow flag", 0, raised, pt_request_cycle(18), 1'b1);
    pt_irq_hold("overflow flag cleared", 0, pt_request_cycle(18) + 1, pt_request_cycle(21), 1'b0);
    $display("cycle %0d: 16 events read after an overflow, irq low from cycle %0d after OVF_CLR", tb_cycle,
             pt_request_cycle(18) + 1);
    u_model.evq_resync(0);
    evq_overflow_ok[0] = 1'b0;

    // normal reading again
    evq_reader_on[0] = 1'b1;
    run_frames(0, frames);
    $display("wait states of the event-queue accesses: %0d accesses, %0d to %0d, allowed %0d to %0d",
             pt_tally_count[PK_UNIT], pt_tally_least[PK_UNIT], pt_tally_most[PK_UNIT], pk_least(PK_UNIT),
             pk_most(PK_UNIT));
    pt_probes_report;
    events_settle(0);
    check_port(0, frames + 2, 0);
  end
endtask

// run one test of this file
task automatic run_ports_test(input string name);
  begin
    if (name == "ports_apb_waits") test_ports_apb_waits;
    else if (name == "ports_status_accept") test_ports_status_accept;
    else if (name == "ports_reset_init") test_ports_reset_init;
    else test_ports_irq;
  end
endtask

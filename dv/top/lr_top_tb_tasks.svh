// Top-level testbench helpers

integer framer_protocol[0:NPORT-1];

// fallback maps that the upstream framer could not play, because the downstream framer held them
// past their frame start or discarded them at the next cut-off
integer framer_unplayed[0:NPORT-1];

generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_protocol
    always @(negedge clk) begin
      framer_protocol[gi] = g_port[gi].u_dn.protocol_errors;
      framer_unplayed[gi] = g_port[gi].u_dn.late_fallbacks + g_port[gi].u_dn.discarded_fallbacks;
    end
  end
endgenerate

// draw a number below a bound
function automatic integer draw(input integer bound);
  begin
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    draw = (bound <= 1) ? 0 : (rng % bound);
  end
endfunction

// fold every checker into the verdict and stop
task automatic finish_test;
  integer p;
  begin
    monitor_finish;
    for (p = 0; p < nports; p = p + 1) begin
      $display("port %0d: %0d maps compared, %0d mismatched, %0d fallback, %0d flips, worst end-of-map %0d cycles after frame start",
               p, u_model.compared_maps[p], u_model.mismatched_maps[p], u_model.fallback_maps[p],
               u_model.flips[p], u_model.eom_latency_worst[p]);
      tb_check(framer_protocol[p] == 0, $sformatf("port %0d: %0d framing faults", p, framer_protocol[p]));
      tb_check(framer_faults[p] == 0, $sformatf("port %0d: %0d used maps break an invariant", p, framer_faults[p]));
    end
    tb_checks = tb_checks + u_model.checks;
    tb_errors = tb_errors + u_model.errors;
    if (u_model.errors != 0) $display("ERROR: model found %0d faults (first ones printed above)", u_model.errors);
    tb_finish;
  end
endtask

// APB accesses queued for one bus process, so that only one place calls the bus model
localparam integer CMDQ = 16384;
reg [LR_PADDR_W-1:0] cmd_address[0:CMDQ-1];
reg [31:0] cmd_data[0:CMDQ-1];
reg cmd_write[0:CMDQ-1];
reg [31:0] cmd_result[0:CMDQ-1];
integer cmd_head = 0;
integer cmd_tail = 0;

function automatic void queue_access(input bit write, input [LR_PADDR_W-1:0] address, input [31:0] data);
  begin
    cmd_write[cmd_tail%CMDQ] = write;
    cmd_address[cmd_tail%CMDQ] = address;
    cmd_data[cmd_tail%CMDQ] = data;
    cmd_tail = cmd_tail + 1;
  end
endfunction

initial begin : bus
  reg [31:0] value;
  bit error;
  forever begin
    @(posedge clk);
    while (cmd_head != cmd_tail) begin
      u_apb.apb_transfer(cmd_write[cmd_head%CMDQ], cmd_address[cmd_head%CMDQ], cmd_data[cmd_head%CMDQ], value,
                         error);
      tb_check(!error, $sformatf("APB %s %h ended with PSLVERR", cmd_write[cmd_head%CMDQ] ? "write" : "read",
                                 cmd_address[cmd_head%CMDQ]));
      cmd_result[cmd_head%CMDQ] = value;
      cmd_head = cmd_head + 1;
    end
  end
end

task automatic wait_bus;
  begin
    while (cmd_head != cmd_tail) @(posedge clk);
  end
endtask

// Each caller waits for its own access only, because several commits can poll at once.
task automatic reg_write(input [LR_PADDR_W-1:0] address, input [31:0] data);
  integer index;
  begin
    index = cmd_tail;
    queue_access(1'b1, address, data);
    while (cmd_head <= index) @(posedge clk);
  end
endtask

task automatic reg_read(input [LR_PADDR_W-1:0] address, output [31:0] data);
  integer index;
  begin
    index = cmd_tail;
    queue_access(1'b0, address, 32'd0);
    while (cmd_head <= index) @(posedge clk);
    data = cmd_result[index%CMDQ];
  end
endtask

function automatic [LR_PADDR_W-1:0] port_reg(input integer p, input [7:0] offset);
  port_reg = LR_PORT_BASE + p * LR_PORT_STRIDE + offset;
endfunction

function automatic [LR_PADDR_W-1:0] entry_address(input [LR_PADDR_W-1:0] window, input integer p,
                                                  input integer i, input [3:0] column);
  entry_address = window + p * LR_WIN_PORT_STRIDE + i * LR_WIN_ENTRY_STRIDE + column;
endfunction

// assert reset, then wait for the block to initialize
task automatic reset_block(input integer hold_cycles);
  integer p;
  begin
    rst_n = 1'b0;
    for (p = 0; p < nports; p = p + 1) u_strobe.stop_port(p);
    repeat (hold_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end
endtask

task automatic wait_init;
  reg [31:0] value;
  integer waited;
  begin
    waited = 0;
    value = 0;
    while (!value[0] && waited < 4000) begin
      reg_read(LR_REG_STATUS, value);
      waited = waited + 4;
      repeat (4) @(posedge clk);
    end
    tb_check(value[0], "INIT_DONE not set within 4,000 cycles of reset");
    $display("initialization done after about %0d cycles", waited);
  end
endtask

// burst profiles: overheads 14, 7, 32 and 4 words
function automatic void set_port(input integer p, input integer capacity, input integer dba_cycle,
                                 input integer aging, input integer holdover);
  begin
    queue_access(1'b1, port_reg(p, LR_P_CAPACITY), capacity);
    queue_access(1'b1, port_reg(p, LR_P_DBA_CYCLE), dba_cycle);
    queue_access(1'b1, port_reg(p, LR_P_PROFILE0), {8'd0, 8'd2, 8'd8, 8'd4});
    queue_access(1'b1, port_reg(p, LR_P_PROFILE1), {8'd0, 8'd1, 8'd4, 8'd2});
    queue_access(1'b1, port_reg(p, LR_P_PROFILE2), {8'd0, 8'd4, 8'd20, 8'd8});
    queue_access(1'b1, port_reg(p, LR_P_PROFILE3), {8'd0, 8'd1, 8'd2, 8'd1});
    queue_access(1'b1, port_reg(p, LR_P_AGING), aging);
    queue_access(1'b1, port_reg(p, LR_P_HOLDOVER), holdover);
    monitor_port(p);
  end
endfunction

function automatic [31:0] ctrl_word(input integer class_code, input integer monitored, input integer onu,
                                    input integer prof, input integer spread, input integer weight,
                                    input integer poll);
  reg [31:0] word;
  begin
    word = 32'd1;
    word[LR_CFG_CLASS_LSB+:LR_CLASS_W] = class_code;
    word[LR_CFG_TM] = monitored[0];
    word[LR_CFG_ONU_LSB+:LR_ONU_W] = onu;
    word[LR_CFG_PROF_LSB+:LR_PROF_W] = prof;
    word[LR_CFG_SPREAD_LSB+:LR_SPREAD_W] = spread;
    word[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = weight;
    word[LR_CFG_POLL_LSB+:LR_POLL_W] = poll;
    ctrl_word = word;
  end
endfunction

function automatic void write_entry(input integer p, input integer i, input [31:0] ctrl, input integer fixed,
                                    input integer assured, input integer maximum);
  begin
    queue_access(1'b1, entry_address(LR_WIN_CFG_SHADOW, p, i, LR_E_CTRL), ctrl);
    queue_access(1'b1, entry_address(LR_WIN_CFG_SHADOW, p, i, LR_E_RATES), (assured << 16) | fixed);
    queue_access(1'b1, entry_address(LR_WIN_CFG_SHADOW, p, i, LR_E_MAX), maximum);
  end
endfunction

// ONU enables
function automatic void enable_onus(input integer p, input integer count);
  integer word;
  reg [31:0] value;
  integer bit_index;
  begin
    for (word = 0; word * 32 < nonus; word = word + 1) begin
      value = 32'd0;
      for (bit_index = 0; bit_index < word_bits; bit_index = bit_index + 1)
        if (word * 32 + bit_index < count) value[bit_index] = 1'b1;
      queue_access(1'b1, port_reg(p, LR_P_ONU_EN0 + word * 4), value);
    end
  end
endfunction

task automatic set_onu(input integer p, input integer onu, input bit on);
  reg [31:0] value;
  begin
    value = u_model.onu_now[p][(onu/32)*32+:32];
    value[onu%32] = on;
    reg_write(port_reg(p, LR_P_ONU_EN0 + (onu / 32) * 4), value);
  end
endtask

// request a commit
task automatic commit_request(input integer p);
  begin
    reg_write(port_reg(p, LR_P_COMMIT), 32'd1);
  end
endtask

// wait up to twelve frames for a commit to be in force or rejected
task automatic commit_wait(input integer p);
  reg [31:0] status;
  reg [31:0] detail;
  integer polls;
  begin
    polls = 0;
    status = 32'd1;
    while (status[0] && polls < (12 * frame_cycles) / 200) begin
      repeat (200) @(posedge clk);
      reg_read(port_reg(p, LR_P_COMMIT_STATUS), status);
      polls = polls + 1;
    end
    tb_check(!status[0], $sformatf("port %0d: commit still pending after %0d polls of 200 cycles, phase %0d, result %0d",
                                   p, polls, status[3:1], status[5:4]));
    reg_read(port_reg(p, LR_P_COMMIT_DETAIL), detail);
    tb_check(status[5:4] == u_model.exp_result[p],
             $sformatf("port %0d: commit result %0d, model %0d", p, status[5:4], u_model.exp_result[p]));
    tb_check(detail[3:0] == u_model.exp_rule[p] && detail[13:4] == u_model.exp_index[p] &&
             detail[31:16] == u_model.exp_total[p],
             $sformatf("port %0d: commit detail rule %0d index %0d total %0d, model %0d %0d %0d", p,
                       detail[3:0], detail[13:4], detail[31:16], u_model.exp_rule[p],
                       u_model.exp_index[p], u_model.exp_total[p]));
    if (!status[0]) $display("port %0d: commit done, result %0d, model active bank %0d", p, status[5:4], u_model.active_bank[p]);
  end
endtask

// request a commit and wait until it is in force or rejected
task automatic commit(input integer p);
  begin
    commit_request(p);
    commit_wait(p);
  end
endtask

// Table of every allocation, with fixed, assured, sharing and spread entries, on about 200 of
// 256 ONUs. Every ONU with a valid entry reserves a burst at admission, so a table on every ONU
// would leave no burst for the anchor clusters of its spread allocations.
function automatic void load_full_table(input integer p, input integer variant);
  integer i;
  integer onu;
  integer kind;
  integer served;
  begin
    served = (NONU * 200) / 256;
    for (i = 0; i < NALLOC; i = i + 1) begin
      onu = (i * served) / NALLOC;
      kind = i % 16;
      if (kind == 0 && i % 256 == 16)
        write_entry(p, i, ctrl_word(0, 0, onu, onu % 4, 3, 0, 0), 64, 0, 64);
      else if (kind == 0)
        write_entry(p, i, ctrl_word(0, 0, onu, onu % 4, 0, 0, 0), 40 + (i % 5) * 10 + variant, 0,
                    40 + (i % 5) * 10 + variant);
      else if (kind % 4 == 1)
        write_entry(p, i, ctrl_word(1, 0, onu, onu % 4, 0, 0, 4), 0, 30 + variant, 120 + variant);
      else if (kind % 4 == 2)
        write_entry(p, i, ctrl_word(2, 0, onu, onu % 4, 0, (i + variant) % 8 + 1, 8), 0, 0, 800);
      else if (kind % 4 == 3)
        write_entry(p, i, ctrl_word(3, 0, onu, onu % 4, 0, (i + variant) % 4 + 1, 16), 0, 0, 1500);
      else
        write_entry(p, i, ctrl_word(2, (i % 64 == 4) ? 1 : 0, onu, onu % 4, 0, 2, 8), 0, 0, 400);
    end
  end
endfunction

// traffic: every non-fixed allocation offered a rate, fixed ones idle
task automatic set_table_traffic(input integer p, input integer mode, input integer rate);
  integer i;
  begin
    for (i = 0; i < NALLOC; i = i + 1) begin
      traffic_mode[p*NALLOC+i] = (i % 16 == 0) ? MODE_IDLE : mode;
      traffic_rate[p*NALLOC+i] = rate;
    end
    traffic_epoch = traffic_epoch + 1;
  end
endtask

// small table of one port
function automatic void load_small_table(input integer p, input integer variant);
  integer i;
  integer onu;
  begin
    for (i = 0; i < 16; i = i + 1) begin
      onu = i / 4;
      case (i % 4)
        0: write_entry(p, i, ctrl_word(0, 0, onu, onu % 4, 0, 0, 0), 100 + variant, 0, 100 + variant);
        1: write_entry(p, i, ctrl_word(1, 0, onu, onu % 4, 0, 0, 4), 0, 200, 400 + variant);
        2: write_entry(p, i, ctrl_word(2, 0, onu, onu % 4, 0, 8 + variant, 4), 0, 0, 2000);
        default: write_entry(p, i, ctrl_word(3, 0, onu, onu % 4, 0, 4, 6), 0, 0, 3000);
      endcase
    end
    write_entry(p, 16, ctrl_word(0, 0, 4, 0, 2, 0, 0), 40, 0, 40);
    write_entry(p, 17, ctrl_word(3, 0, 5, 1, 0, 1, 2), 0, 0, 500);
  end
endfunction

// strobes of every port, with phases and drifts
task automatic start_strobes(input bit same_phase, input integer drift);
  integer p;
  integer delay;
  begin
    u_strobe.frame_length = frame_cycles;
    for (p = 0; p < nports; p = p + 1) begin
      delay = same_phase ? 20 : 20 + draw(frame_cycles);
      u_strobe.start_port(p, delay, co_offset, (p % 2 == 0) ? p * drift : -p * drift, 0);
    end
  end
endtask

task automatic wait_frames(input integer p, input integer count);
  integer target;
  begin
    target = u_strobe.fs_count[p] + count;
    while (u_strobe.fs_count[p] < target) @(posedge clk);
  end
endtask

// compared maps and fallback maps of one port since the statistics were cleared
task automatic check_port(input integer p, input integer minimum_maps, input integer maximum_fallbacks);
  begin
    tb_check(u_model.compared_maps[p] >= minimum_maps,
             $sformatf("port %0d: %0d maps compared, at least %0d expected", p, u_model.compared_maps[p],
                       minimum_maps));
    tb_check(u_model.mismatched_maps[p] == 0,
             $sformatf("port %0d: %0d maps differ from the model", p, u_model.mismatched_maps[p]));
    if (maximum_fallbacks >= 0)
      tb_check(u_model.fallback_maps[p] <= maximum_fallbacks,
               $sformatf("port %0d: %0d fallback maps, at most %0d allowed", p, u_model.fallback_maps[p],
                         maximum_fallbacks));
  end
endtask

// bring the block up with strobes running
task automatic bring_up(input bit same_phase, input integer drift);
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    start_strobes(same_phase, drift);
    wait_init;
  end
endtask

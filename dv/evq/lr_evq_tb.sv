// lr_evq unit testbench
`timescale 1ns / 1ps

module lr_evq_tb;

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_tb_check.svh"

  localparam int NPORT = 4;
  localparam int NSRC = LR_EVS_N;
  localparam int DEPTH = 16;

  // the spare offset of the event-queue block
  localparam logic [7:0] OFFSET_SPARE = 8'h8C;

  // test knobs
  string test_name;
  int unsigned seed;
  int cycles;
  int ev_pct;
  int req_pct;
  int mid_resets;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // drives, decided at each rising edge and seen by the design one edge later
  logic [NPORT*NSRC-1:0] ev_valid;
  logic [NPORT*NSRC*LR_EV_W-1:0] ev_data;
  logic [NPORT-1:0] csr_bank;
  logic [15:0] enable[NPORT][2];
  logic ur_req;
  logic ur_write;
  logic [LR_PORT_W-1:0] ur_port;
  logic [7:0] ur_offset;
  logic [31:0] ur_wdata;
  logic [3:0] ur_strb;

  logic [NPORT*NSRC-1:0] ev_valid_d;
  logic [NPORT*NSRC*LR_EV_W-1:0] ev_data_d;
  logic [NPORT-1:0] csr_bank_d;
  logic [NPORT*16-1:0] csr_evq_en_d;
  logic [LR_UR_NTGT-1:0] csr_ur_req_d;
  logic csr_ur_write_d;
  logic [LR_PORT_W-1:0] csr_ur_port_d;
  logic [LR_UR_ADDR_W-1:0] csr_ur_addr_d;
  logic [31:0] csr_ur_wdata_d;
  logic [3:0] csr_ur_strb_d;

  logic evq_ur_done;
  logic [31:0] evq_ur_rdata;
  logic evq_ur_err;
  logic [NPORT-1:0] irq;

  lr_evq #(
      .NPORT(NPORT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_evq_en(csr_evq_en_d),
      .csr_bank(csr_bank_d),
      .ev_valid(ev_valid_d),
      .ev_data(ev_data_d),
      .csr_ur_req(csr_ur_req_d),
      .csr_ur_write(csr_ur_write_d),
      .csr_ur_port(csr_ur_port_d),
      .csr_ur_addr(csr_ur_addr_d),
      .csr_ur_wdata(csr_ur_wdata_d),
      .csr_ur_strb(csr_ur_strb_d),
      .evq_ur_done(evq_ur_done),
      .evq_ur_rdata(evq_ur_rdata),
      .evq_ur_err(evq_ur_err),
      .irq(irq)
  );

  // random numbers
  `include "lr_tb_random.svh"

  // ---------------------------------------------------------------------
  // model of the queues, from the event queue specification
  logic [31:0] m_queue[NPORT][DEPTH];
  int m_head[NPORT];
  int m_level[NPORT];
  bit m_overflow[NPORT];
  bit m_irq_en[NPORT];
  bit m_irq[NPORT];

  // expected answer of the request of the previous cycle
  bit exp_done;
  logic [31:0] exp_rdata;
  bit exp_err;

  // statistics
  int queued;
  int dropped;
  int disabled;
  int reads_ok;
  int reads_empty;
  int multi_cycles;
  int full_drops;
  int ovf_clears;
  int irq_high;
  int resets_done;

  task automatic model_reset();
    for (int p = 0; p < NPORT; p++) begin
      m_head[p] = 0;
      m_level[p] = 0;
      m_overflow[p] = 0;
      m_irq_en[p] = 1;
      m_irq[p] = 0;
    end
    exp_done = 0;
    exp_rdata = '0;
    exp_err = 0;
  endtask

  // one rising edge: answer the request, then queue the records
  task automatic model_step();
    int room[NPORT];
    bit clear[NPORT];
    bit pop[NPORT];
    exp_done = 0;
    exp_rdata = '0;
    exp_err = 0;
    for (int p = 0; p < NPORT; p++) begin
      room[p] = DEPTH - m_level[p];
      clear[p] = 0;
      pop[p] = 0;
    end

    // register access, on the values held before the edge
    if (csr_ur_req_d[LR_UR_EVQ]) begin
      int p = int'(csr_ur_port_d);
      logic [7:0] offset = csr_ur_addr_d[7:0];
      exp_done = 1;
      if (offset == LR_P_EVQ_DATA) begin
        if (!csr_ur_write_d) begin
          if (m_level[p] == 0) begin
            exp_err = 1;
            reads_empty++;
          end else begin
            exp_rdata = m_queue[p][m_head[p]];
            pop[p] = 1;
            reads_ok++;
          end
        end
      end else if (offset == LR_P_EVQ_STATUS) begin
        if (!csr_ur_write_d) begin
          exp_rdata[4:0] = 5'(m_level[p]);
          exp_rdata[8] = m_overflow[p];
          exp_rdata[9] = m_overflow[p] || m_level[p] != 0;
          exp_rdata[10] = m_irq[p];
        end
      end else if (offset == LR_P_EVQ_CTRL) begin
        if (!csr_ur_write_d) exp_rdata[0] = m_irq_en[p];
        else if (csr_ur_strb_d[0]) begin
          m_irq_en[p] = csr_ur_wdata_d[0];
          if (csr_ur_wdata_d[1]) begin
            clear[p] = 1;
            ovf_clears++;
          end
        end
      end else begin
        exp_err = 1;
      end
    end

    // records in source order, into the room held before the edge
    for (int p = 0; p < NPORT; p++) begin
      int bank = int'(csr_bank_d[p]);
      int offered = 0;
      bit drop = 0;
      if (clear[p]) m_overflow[p] = 0;
      for (int s = 0; s < NSRC; s++) begin
        logic [31:0] rec = ev_data_d[(p*NSRC+s)*LR_EV_W+:LR_EV_W];
        if (!ev_valid_d[p*NSRC+s]) continue;
        if (!enable[p][bank][rec[3:0]]) begin
          disabled++;
          continue;
        end
        offered++;
        if (room[p] > 0) begin
          m_queue[p][(m_head[p]+m_level[p])%DEPTH] = rec;
          m_level[p]++;
          room[p]--;
          queued++;
        end else begin
          drop = 1;
          dropped++;
          if (m_level[p] == DEPTH && !pop[p]) full_drops++;
        end
      end
      if (offered > 1) multi_cycles++;
      if (drop) m_overflow[p] = 1;
      if (pop[p]) begin
        m_head[p] = (m_head[p] + 1) % DEPTH;
        m_level[p]--;
      end
      m_irq[p] = m_irq_en[p] && (m_level[p] != 0 || m_overflow[p]);
    end
  endtask

  // ---------------------------------------------------------------------
  // cycle process
  bit bus_busy;
  int directed_count;
  bit directed_req[128];
  bit directed_write[128];
  int directed_port[128];
  logic [7:0] directed_offset[128];
  logic [31:0] directed_wdata[128];
  logic [3:0] directed_strb[128];
  logic [31:0] last_rdata;
  bit last_err;
  bit traffic;
  int hot_port;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle_check();
      model_step();
      drive();
    end else begin
      // the first reset has no falling edge, so its outputs are only known
      // after the first rising edge
      if (resets_done > 0) tb_check(irq == '0 && !evq_ur_done, "outputs low in reset");
    end
    drive_copies();
  end

  task automatic drive_copies();
    ev_valid_d <= ev_valid;
    ev_data_d <= ev_data;
    csr_bank_d <= csr_bank;
    for (int p = 0; p < NPORT; p++) begin
      csr_evq_en_d[p*16+:16] <= enable[p][csr_bank[p]];
    end
    csr_ur_req_d <= ur_req ? (LR_UR_NTGT'(1) << LR_UR_EVQ) : '0;
    csr_ur_write_d <= ur_write;
    csr_ur_port_d <= ur_port;
    csr_ur_addr_d <= {8'hA5, ur_offset};
    csr_ur_wdata_d <= ur_wdata;
    csr_ur_strb_d <= ur_strb;
  endtask

  // compare the outputs after the previous edge with the model
  task automatic cycle_check();
    tb_check(evq_ur_done == exp_done, $sformatf("done %0d, model %0d", evq_ur_done, exp_done));
    if (exp_done) begin
      tb_check(evq_ur_rdata == exp_rdata && evq_ur_err == exp_err, $sformatf(
               "answer %h err %0d, model %h err %0d", evq_ur_rdata, evq_ur_err, exp_rdata, exp_err));
      last_rdata = evq_ur_rdata;
      last_err = evq_ur_err;
      bus_busy = 0;
    end else begin
      tb_check(evq_ur_rdata == '0 && !evq_ur_err, "answer zero outside done");
    end
    for (int p = 0; p < NPORT; p++) begin
      tb_check(irq[p] == m_irq[p], $sformatf("port %0d: irq %0d, model %0d", p, irq[p], m_irq[p]));
      if (irq[p]) irq_high++;
    end
  endtask

  function automatic logic [31:0] random_record();
    logic [31:0] rec = rnd();
    rec[3:0] = 4'(rnd_below(16));
    return rec;
  endfunction

  // decide the drives of the next cycle
  task automatic drive();
    // the request is a pulse, the fields hold until done
    ur_req = 0;
    if (!bus_busy && directed_count != 0) begin
      ur_req = 1;
      ur_write = directed_write[0];
      ur_port = LR_PORT_W'(directed_port[0]);
      ur_offset = directed_offset[0];
      ur_wdata = directed_wdata[0];
      ur_strb = directed_strb[0];
      for (int i = 1; i < directed_count; i++) begin
        directed_write[i-1]  = directed_write[i];
        directed_port[i-1]   = directed_port[i];
        directed_offset[i-1] = directed_offset[i];
        directed_wdata[i-1]  = directed_wdata[i];
        directed_strb[i-1]   = directed_strb[i];
      end
      directed_count--;
      bus_busy = 1;
    end else if (!bus_busy && traffic && chance(req_pct)) begin
      int pick = rnd_below(100);
      ur_req = 1;
      ur_port = LR_PORT_W'(chance(70) ? hot_port : rnd_below(NPORT));
      ur_write = 0;
      ur_wdata = rnd();
      ur_strb = 4'(rnd());
      if (pick < 55) ur_offset = LR_P_EVQ_DATA;
      else if (pick < 75) ur_offset = LR_P_EVQ_STATUS;
      else if (pick < 85) ur_offset = LR_P_EVQ_CTRL;
      else if (pick < 95) begin
        ur_offset = LR_P_EVQ_CTRL;
        ur_write  = 1;
        ur_wdata[0] = chance(80);
      end else begin
        ur_offset = chance(50) ? OFFSET_SPARE : LR_P_EVQ_DATA + 8'(4 * rnd_below(4));
        ur_write  = chance(50);
      end
      bus_busy = 1;
    end

    // records, enables and bank flips
    if (traffic) begin
      for (int i = 0; i < NPORT * NSRC; i++) begin
        ev_valid[i] = chance(ev_pct);
        ev_data[i*LR_EV_W+:LR_EV_W] = random_record();
      end
      for (int p = 0; p < NPORT; p++) begin
        if (chance(1)) csr_bank[p] = ~csr_bank[p];
        if (chance(1)) enable[p][rnd_below(2)] = chance(50) ? 16'hFFFF : 16'(rnd());
      end
    end
  endtask

  task automatic push_request(bit write, int port, logic [7:0] offset, logic [31:0] wdata,
                              logic [3:0] strb);
    if (directed_count == 128) begin
      tb_error("register access list full");
      return;
    end
    directed_write[directed_count] = write;
    directed_port[directed_count] = port;
    directed_offset[directed_count] = offset;
    directed_wdata[directed_count] = wdata;
    directed_strb[directed_count] = strb;
    directed_count++;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_bus();
    int n = 0;
    while ((directed_count != 0 || bus_busy) && n < 1000) begin
      @(negedge clk);
      n++;
    end
    tb_check(n < 1000, "register accesses finished");
  endtask

  task automatic clear_drives();
    ev_valid = '0;
    ev_data = '0;
    ur_req = 0;
    ur_write = 0;
    ur_port = '0;
    ur_offset = '0;
    ur_wdata = '0;
    ur_strb = '0;
    bus_busy = 0;
    directed_count = 0;
  endtask

  // Reset at a falling edge. The drives of the first cycle after the
  // release are set before the last edge in reset, so that the design
  // sees them at the first edge out of reset.
  task automatic apply_reset(int low_cycles, bit first_access);
    @(negedge clk);
    rst_n = 1'b0;
    traffic = 0;
    clear_drives();
    model_reset();
    wait_cycles(low_cycles);
    if (first_access) begin
      ur_req = 1;
      ur_write = 0;
      ur_port = '0;
      ur_offset = LR_P_EVQ_STATUS;
      bus_busy = 1;
      ev_valid[LR_EVS_CSR] = 1'b1;
      ev_data[LR_EVS_CSR*LR_EV_W+:LR_EV_W] = 32'h0000_1230;
      enable[0][csr_bank[0]][0] = 1'b1;
    end
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    ev_valid = '0;
    resets_done++;
  endtask

  // ---------------------------------------------------------------------
  // scenarios
  task automatic run_random();
    int slice = cycles / (mid_resets + 1);
    for (int r = 0; r <= mid_resets; r++) begin
      $display("random: segment %0d of %0d", r + 1, mid_resets + 1);
      traffic = 1;
      for (int c = 0; c < slice; c += 500) begin
        // alternate heavy and light phases so the queues fill and drain
        ev_pct = chance(30) ? 25 : 1;
        req_pct = chance(50) ? 90 : 20;
        hot_port = rnd_below(NPORT);
        wait_cycles(500);
      end
      if (r < mid_resets) begin
        $display("random: reset in mid-traffic at %0t", $time);
        apply_reset(1 + rnd_below(4), 1);
        wait_cycles(2);
        tb_check(last_rdata[4:0] == 5'd0 && last_rdata[8] == 0,
                 "status read in the first cycle after reset");
      end
    end
    traffic = 0;
    ev_valid = '0;
    wait_bus();
    tb_check(queued > 0 && dropped > 0 && reads_ok > 0 && reads_empty > 0 && disabled > 0,
             "every kind of outcome seen");
    tb_check(multi_cycles > 0 && full_drops > 0 && ovf_clears > 0, "multi, full and clear seen");
  endtask

  function automatic logic [31:0] record(int code, int index);
    return {14'(index), 10'(index), 4'(index), 4'(code)};
  endfunction

  // one record per source in one cycle, read back in source order
  task automatic run_order();
    enable[0][0] = 16'hFFFF;
    enable[0][1] = 16'hFFFF;
    @(negedge clk);
    for (int s = 0; s < NSRC; s++) begin
      ev_valid[s] = 1'b1;
      ev_data[s*LR_EV_W+:LR_EV_W] = record(NSRC - s, s + 1);
    end
    @(negedge clk);
    ev_valid = '0;
    wait_cycles(2);

    // read one record at a time, against the model and by hand
    for (int s = 0; s < NSRC; s++) begin
      push_request(0, 0, LR_P_EVQ_DATA, 0, 0);
      wait_bus();
      tb_check(last_rdata == record(NSRC - s, s + 1),
               $sformatf("read %0d returned %h, the record of source %0d is %h", s, last_rdata, s,
                         record(NSRC - s, s + 1)));
    end
    tb_check(reads_ok == NSRC, "six records read");
  endtask

  // fill the queue, overflow, the interrupt, its enable and the clear
  task automatic run_overflow();
    enable[0][0] = 16'hFFFF;
    enable[0][1] = 16'hFFFF;
    enable[1][0] = 16'h0001;
    enable[1][1] = 16'h0001;
    for (int c = 0; c < 4; c++) begin
      @(negedge clk);
      for (int s = 0; s < NSRC; s++) begin
        ev_valid[s] = 1'b1;
        ev_data[s*LR_EV_W+:LR_EV_W] = record(s, c * NSRC + s);
        // port 1 sees only disabled codes
        ev_valid[NSRC+s] = 1'b1;
        ev_data[(NSRC+s)*LR_EV_W+:LR_EV_W] = record(1 + s, 0);
      end
    end
    @(negedge clk);
    ev_valid = '0;
    wait_cycles(2);
    tb_check(irq[0] && !irq[1], "irq on the overflowed port only");
    // mask the interrupt, then read everything out
    push_request(1, 0, LR_P_EVQ_CTRL, 32'h0, 4'h1);
    push_request(0, 0, LR_P_EVQ_STATUS, 0, 0);
    wait_bus();
    tb_check(last_rdata[4:0] == 5'd16 && last_rdata[8] && last_rdata[9] && !last_rdata[10],
             $sformatf("status %h after overflow with the interrupt masked", last_rdata));
    for (int i = 0; i < DEPTH + 1; i++) push_request(0, 0, LR_P_EVQ_DATA, 0, 0);
    wait_bus();
    tb_check(last_err, "read of the empty queue completes with an error");
    // the overflow flag alone holds the interrupt once enabled
    push_request(1, 0, LR_P_EVQ_CTRL, 32'h1, 4'h1);
    wait_bus();
    wait_cycles(2);
    tb_check(irq[0], "overflow alone raises irq");
    // byte lane 0 off: the clear is ignored
    push_request(1, 0, LR_P_EVQ_CTRL, 32'h2, 4'hE);
    wait_bus();
    wait_cycles(2);
    tb_check(irq[0], "clear without byte lane 0 ignored");
    push_request(1, 0, LR_P_EVQ_CTRL, 32'h3, 4'h1);
    wait_bus();
    wait_cycles(2);
    tb_check(!irq[0], "clear drops irq");
    // a drop in the cycle of the clear keeps the flag
    for (int c = 0; c < 3; c++) begin
      @(negedge clk);
      for (int s = 0; s < NSRC; s++) begin
        ev_valid[s] = 1'b1;
        ev_data[s*LR_EV_W+:LR_EV_W] = record(s, s);
      end
    end
    push_request(1, 0, LR_P_EVQ_CTRL, 32'h3, 4'h1);
    wait_cycles(1);
    ev_valid = '0;
    wait_bus();
    wait_cycles(2);
    tb_check(full_drops > 0, "records dropped at a full queue");
  endtask

  // the code each source raises at a cut-off or frame start
  function automatic int source_code(int source);
    case (source)
      LR_EVS_CSR: return int'(LR_EV_COMMIT_DONE);
      LR_EVS_MAP: return int'(LR_EV_FALLBACK);
      LR_EVS_QWN: return int'(LR_EV_QW_DONE);
      LR_EVS_MON: return int'(LR_EV_MISSING);
      LR_EVS_ALARM: return int'(LR_EV_ALARM);
      default: return int'(LR_EV_INGEST_FULL);
    endcase
  endfunction

  // Every source of every port offers in the same cycle, in runs of
  // consecutive cycles and with short gaps, while reads drain the queues.
  task automatic run_aligned(int bursts);
    int burst_cycles = 0;
    int reads_pushed = 0;
    for (int p = 0; p < NPORT; p++) begin
      enable[p][0] = 16'hFFFF;
      enable[p][1] = 16'hFFFF;
    end
    for (int b = 0; b < bursts; b++) begin
      int run = 1 + rnd_below(4);
      for (int c = 0; c < run; c++) begin
        @(negedge clk);
        for (int p = 0; p < NPORT; p++) begin
          for (int s = 0; s < NSRC; s++) begin
            ev_valid[p*NSRC+s] = 1'b1;
            ev_data[(p*NSRC+s)*LR_EV_W+:LR_EV_W] = {
              14'(b * 4 + c), 2'(p), 8'(s), 4'(b), 4'(source_code(s))
            };
          end
        end
        burst_cycles++;
      end
      @(negedge clk);
      ev_valid = '0;
      // reads to any port, a status read now and then
      if (directed_count < 32) begin
        for (int i = 0; i < 1 + rnd_below(12); i++) begin
          push_request(0, rnd_below(NPORT), chance(85) ? LR_P_EVQ_DATA : LR_P_EVQ_STATUS, 0, 0);
          reads_pushed++;
        end
      end
      if (chance(5)) begin
        push_request(1, rnd_below(NPORT), LR_P_EVQ_CTRL, 32'h3, 4'h1);
      end
      // now and then drain every port, so that the next burst finds room
      if (chance(30)) begin
        for (int i = 0; i < 2 * NSRC; i++) push_request(0, i % NPORT, LR_P_EVQ_DATA, 0, 0);
        wait_bus();
      end
      wait_cycles(rnd_below(7));
      if (b % 100 == 99) $display("aligned: %0d bursts, %0d queued, %0d dropped", b + 1, queued, dropped);
    end

    // drain every queue and account for every record
    wait_bus();
    for (int p = 0; p < NPORT; p++) begin
      for (int i = 0; i < DEPTH + 1; i++) push_request(0, p, LR_P_EVQ_DATA, 0, 0);
      wait_bus();
    end
    for (int p = 0; p < NPORT; p++) begin
      tb_check(m_level[p] == 0, $sformatf("port %0d drained", p));
    end
    $display("aligned: %0d burst cycles of %0d records, %0d reads pushed", burst_cycles,
             NPORT * NSRC, reads_pushed);
    tb_check(queued == reads_ok, $sformatf("%0d records queued, %0d read back", queued, reads_ok));
    tb_check(full_drops > 0 && multi_cycles > 0, "full queues and multi-record cycles seen");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("resets=%d", mid_resets)) mid_resets = 0;
    rng_state = seed * 2654435761 + 7;
    if (rng_state == 0) rng_state = 1;
    queued = 0;
    dropped = 0;
    disabled = 0;
    reads_ok = 0;
    reads_empty = 0;
    multi_cycles = 0;
    full_drops = 0;
    ovf_clears = 0;
    irq_high = 0;
    resets_done = 0;
    ev_pct = 5;
    req_pct = 50;
    hot_port = 0;
    last_rdata = '0;
    last_err = 0;
    csr_bank = '0;
    for (int p = 0; p < NPORT; p++) begin
      enable[p][0] = 16'hFFFF;
      enable[p][1] = 16'h0F0F;
    end
    $display("lr_evq_tb: test %s, seed %0d", test_name, seed);
    apply_reset(3, test_name == "first");
    if (test_name == "first") begin
      wait_cycles(2);
      tb_check(last_rdata == 32'h0, "status read in the first cycle after reset");
      wait_cycles(2);
      tb_check(irq[0], "record offered in the first cycle after reset is queued");
      push_request(0, 0, LR_P_EVQ_DATA, 0, 0);
      wait_bus();
      tb_check(last_rdata == 32'h0000_1230, "record of the first cycle read back");
      traffic = 1;
      ev_pct = 20;
      wait_cycles(3000);
      apply_reset(2, 1);
      wait_cycles(2);
      tb_check(last_rdata == 32'h0, "status read in the first cycle after a reset in traffic");
      traffic = 0;
      wait_bus();
    end else if (test_name == "random") run_random();
    else if (test_name == "order") run_order();
    else if (test_name == "overflow") run_overflow();
    else if (test_name == "aligned") begin
      int bursts;
      if (!$value$plusargs("bursts=%d", bursts)) bursts = 400;
      run_aligned(bursts);
    end
    else tb_error({"unknown test ", test_name});
    wait_cycles(5);
    $display("queued %0d, dropped %0d, disabled %0d, reads %0d ok %0d empty, %0d multi-record cycles",
             queued, dropped, disabled, reads_ok, reads_empty, multi_cycles);
    $display("full drops %0d, overflow clears %0d, irq high %0d port-cycles, resets %0d",
             full_drops, ovf_clears, irq_high, resets_done);
    tb_finish();
  end

  // stop a hung test
  `include "lr_tb_watchdog.svh"
  initial run_watchdog(5000000);

endmodule

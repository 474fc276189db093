// APB wait-state and copy-phase tests

function automatic bit apb_test_known(input string name);
  apb_test_known = (name == "apb_read_wait" || name == "apb_copy_write");
endfunction

// address groups of the wait-state tally
localparam integer AG_GLOBAL = 0;
localparam integer AG_PORT = 1;
localparam integer AG_COMMIT = 2;
localparam integer AG_ONU = 3;
localparam integer AG_QWN = 4;
localparam integer AG_EVQ = 5;
localparam integer AG_COUNTER = 6;
localparam integer AG_SHADOW = 7;
localparam integer AG_ACTIVE = 8;
localparam integer AG_COLUMN3 = 9;
localparam integer AG_INIT = 10;
localparam integer AG_GROUPS = 11;
localparam integer AG_NONE = -1;
localparam integer AG_BINS = 32;

// expectation of one access
localparam integer AX_MODEL = 0;
localparam integer AX_DATA = 1;
localparam integer AX_ERROR = 2;
localparam integer AX_OK = 3;

// A table access completes within 1,100 cycles when no copy is pending, and two of them are
// the setup and first access cycles. INIT_DONE comes within 1,100 cycles of reset.
localparam integer TABLE_WAIT_MAX = 1098;
localparam integer INIT_WAIT_MAX = 1100 + TABLE_WAIT_MAX;
localparam integer ACCESS_LIMIT = 4000;
localparam integer COPY_LIMIT = 20000;
localparam integer SEQ_SLOTS = 64;
localparam integer WRITE_FIRST = 32;
localparam [31:0] STATUS_PENDING = 32'h1;
localparam [31:0] STATUS_PHASE_MASK = 32'hF;
localparam integer PHASE_FLIP = 4;
localparam integer PHASE_COPY = 5;

// wait states that the interface specification gives each group
integer ag_min_allowed[0:AG_GROUPS-1];
integer ag_max_allowed[0:AG_GROUPS-1];

// tally of the reads
integer ag_reads[0:AG_GROUPS-1];
integer ag_checked[0:AG_GROUPS-1];
integer ag_back_to_back[0:AG_GROUPS-1];
integer ag_after_idle[0:AG_GROUPS-1];
integer ag_least[0:AG_GROUPS-1];
integer ag_most[0:AG_GROUPS-1];
integer ag_tally[0:AG_GROUPS*AG_BINS-1];
integer ag_writes;

// accesses of the sequence handed to the bus model
integer as_count;
integer as_group[0:SEQ_SLOTS-1];
integer as_expect[0:SEQ_SLOTS-1];
reg [31:0] as_value[0:SEQ_SLOTS-1];
integer as_end_cycle[0:SEQ_SLOTS-1];
integer as_sequences;

// mirrors of what the test wrote
reg [31:0] am_scratch;
reg [31:0] am_reg[0:NPORT*12-1];
reg [31:0] am_onu[0:NPORT*8-1];
reg [31:0] am_qw[0:NPORT*2-1];

// wait states counted at the pins, apart from the bus model's own count
integer apb_pin_waits;

initial begin : apb_pins
  apb_pin_waits = 0;
  forever begin
    @(posedge clk);
    if (u_apb.seq_running && psel && penable && !pready) apb_pin_waits = apb_pin_waits + 1;
    if (u_apb.seq_running && psel && penable && pready) as_end_cycle[u_apb.seq_index] = u_strobe.cycle;
  end
end

function automatic string ag_name(input integer group);
  case (group)
    AG_GLOBAL: ag_name = "global registers";
    AG_PORT: ag_name = "port configuration (shadow)";
    AG_COMMIT: ag_name = "commit, frame, bank, clusters";
    AG_ONU: ag_name = "ONU enables";
    AG_QWN: ag_name = "quiet-window unit registers";
    AG_EVQ: ag_name = "event queue registers";
    AG_COUNTER: ag_name = "counters";
    AG_SHADOW: ag_name = "shadow table";
    AG_ACTIVE: ag_name = "active table";
    AG_COLUMN3: ag_name = "table column 3";
    default: ag_name = "tables during initialization";
  endcase
endfunction

// set the bounds and clear the tally
task automatic ag_setup(input integer register_waits);
  integer g;
  integer b;
  begin
    for (g = 0; g < AG_GROUPS; g = g + 1) begin
      ag_reads[g] = 0;
      ag_checked[g] = 0;
      ag_back_to_back[g] = 0;
      ag_after_idle[g] = 0;
      ag_least[g] = -1;
      ag_most[g] = -1;
      for (b = 0; b < AG_BINS; b = b + 1) ag_tally[g*AG_BINS+b] = 0;
    end
    ag_writes = 0;
    as_sequences = 0;
    for (g = AG_GLOBAL; g <= AG_ONU; g = g + 1) begin
      ag_min_allowed[g] = register_waits;
      ag_max_allowed[g] = register_waits;
    end

    // The units answer at least one cycle after the request, and PREADY follows the answer.
    for (g = AG_QWN; g <= AG_COUNTER; g = g + 1) begin
      ag_min_allowed[g] = 1;
      ag_max_allowed[g] = -1;
    end

    // A table read completes two cycles after its slice grant.
    ag_min_allowed[AG_SHADOW] = 1;
    ag_max_allowed[AG_SHADOW] = TABLE_WAIT_MAX;
    ag_min_allowed[AG_ACTIVE] = 1;
    ag_max_allowed[AG_ACTIVE] = TABLE_WAIT_MAX;
    ag_min_allowed[AG_COLUMN3] = 0;
    ag_max_allowed[AG_COLUMN3] = 0;
    ag_min_allowed[AG_INIT] = 1;
    ag_max_allowed[AG_INIT] = INIT_WAIT_MAX;
  end
endtask

// start a new sequence
task automatic as_clear;
  begin
    as_count = 0;
    u_apb.seq_poll_index = -1;
  end
endtask

// add one access to the sequence
task automatic as_add(input bit write, input [LR_PADDR_W-1:0] address, input [31:0] data, input integer gap,
                      input integer group, input integer expect_kind, input [31:0] value);
  begin
    if (as_count >= SEQ_SLOTS) begin
      tb_error($sformatf("APB sequence longer than %0d accesses", SEQ_SLOTS));
    end else begin
      u_apb.seq_write[as_count] = write;
      u_apb.seq_address[as_count] = address;
      u_apb.seq_data[as_count] = data;
      u_apb.seq_gap[as_count] = gap;
      as_group[as_count] = group;
      as_expect[as_count] = expect_kind;
      as_value[as_count] = value;
      as_count = as_count + 1;
    end
  end
endtask

// repeat one access of the sequence until (read data & mask) == value
task automatic as_poll(input integer index, input [31:0] mask, input [31:0] value, input integer limit);
  begin
    u_apb.seq_poll_index = index;
    u_apb.seq_poll_mask = mask;
    u_apb.seq_poll_value = value;
    u_apb.seq_poll_limit = limit;
  end
endtask

// count one read in the tally
task automatic ag_count(input integer group, input integer waits, input bit back_to_back);
  begin
    ag_reads[group] = ag_reads[group] + 1;
    if (back_to_back) ag_back_to_back[group] = ag_back_to_back[group] + 1;
    else ag_after_idle[group] = ag_after_idle[group] + 1;
    if (ag_least[group] < 0 || waits < ag_least[group]) ag_least[group] = waits;
    if (waits > ag_most[group]) ag_most[group] = waits;
    if (waits >= AG_BINS - 1) ag_tally[group*AG_BINS+AG_BINS-1] = ag_tally[group*AG_BINS+AG_BINS-1] + 1;
    else ag_tally[group*AG_BINS+waits] = ag_tally[group*AG_BINS+waits] + 1;
  end
endtask

// Run the sequence, then check every access. An access past the limit of wait states ends the
// test at once, because the bus model has dropped it in mid-access.
task automatic as_run(input string label, input integer limit);
  integer k;
  integer pins;
  integer group;
  integer waits;
  bit error;
  reg [31:0] data;
  begin
    pins = apb_pin_waits;
    u_apb.apb_sequence(as_count, limit);
    as_sequences = as_sequences + 1;
    if (u_apb.seq_timeout) begin
      for (k = 0; k < as_count; k = k + 1)
        if (u_apb.seq_waits[k] >= limit)
          tb_error($sformatf("%s: %s of %h did not complete within %0d wait states", label,
                             u_apb.seq_write[k] ? "write" : "read", u_apb.seq_address[k], limit));
      tb_finish;
    end
    tb_check(!u_apb.seq_poll_missed, $sformatf("%s: the polled register never matched in %0d reads", label,
                                               u_apb.seq_polls));

    for (k = 0; k < as_count; k = k + 1) begin
      waits = u_apb.seq_waits[k];
      error = u_apb.seq_error[k];
      data = u_apb.seq_read_data[k];
      group = as_group[k];

      // wait states of the group
      if (group != AG_NONE && !u_apb.seq_write[k]) begin
        ag_count(group, waits, k > 0 && u_apb.seq_gap[k] == 0);
        tb_check(waits >= ag_min_allowed[group] && (ag_max_allowed[group] < 0 || waits <= ag_max_allowed[group]),
                 $sformatf("%s: read of %h (%s) took %0d wait states, allowed %0d to %0d", label,
                           u_apb.seq_address[k], ag_name(group), waits, ag_min_allowed[group],
                           ag_max_allowed[group]));
      end else if (group != AG_NONE) begin
        ag_writes = ag_writes + 1;
        if (group <= AG_ONU)
          tb_check(waits == 0, $sformatf("%s: register write of %h took %0d wait states", label,
                                         u_apb.seq_address[k], waits));
      end

      // data and error
      case (as_expect[k])
        AX_DATA: begin
          tb_check(!error && data == as_value[k], $sformatf("%s: read of %h returned %h%s, expected %h", label,
                                                            u_apb.seq_address[k], data, error ? " with PSLVERR" : "",
                                                            as_value[k]));
          if (group != AG_NONE) ag_checked[group] = ag_checked[group] + 1;
        end
        AX_ERROR:
        tb_check(error, $sformatf("%s: %s of %h completed without PSLVERR", label,
                                  u_apb.seq_write[k] ? "write" : "read", u_apb.seq_address[k]));
        AX_OK:
        tb_check(!error, $sformatf("%s: %s of %h completed with PSLVERR", label, u_apb.seq_write[k] ? "write" : "read",
                                   u_apb.seq_address[k]));
        default: ;
      endcase
    end
    tb_check(apb_pin_waits - pins == u_apb.seq_wait_total,
             $sformatf("%s: %0d wait states at the pins, %0d counted by the bus model", label, apb_pin_waits - pins,
                       u_apb.seq_wait_total));
  end
endtask

// STATUS with no commit pending
function automatic [31:0] apb_status_now;
  reg [31:0] value;
  integer p;
  begin
    value = 32'd1;
    for (p = 0; p < NPORT; p = p + 1) value[8+p] = u_model.active_bank[p][0];
    apb_status_now = value;
  end
endfunction

// field masks of the shadowed port registers
function automatic [31:0] apb_reg_mask(input integer k);
  case (k)
    0, 6, 9: apb_reg_mask = 32'h0000_FFFF;
    1: apb_reg_mask = 32'h0000_000F;
    2, 3, 4, 5: apb_reg_mask = 32'h00FF_FFFF;
    7, 8, 11: apb_reg_mask = 32'h0000_00FF;
    default: apb_reg_mask = 32'h000F_FFFF;
  endcase
endfunction

function automatic [31:0] apb_word;
  apb_word = (draw(65536) << 16) | draw(65536);
endfunction

// a legal value of one shadowed port register
function automatic [31:0] apb_reg_value(input integer k);
  reg [31:0] value;
  begin
    value = apb_word();
    case (k)
      0: value = draw(38881) | (draw(65536) << 16);
      1: value = 1 + draw(8);
      2, 3, 4, 5: value = (draw(256) << 24) | (draw(80) << 16) | (draw(80) << 8) | draw(80);
      default: ;
    endcase
    apb_reg_value = value;
  end
endfunction

// add one read of a group, with what it must return
task automatic as_read(input integer group, input integer p, input integer gap);
  integer k;
  integer i;
  integer column;
  reg [LR_PADDR_W-1:0] address;
  reg [31:0] value;
  integer expect_kind;
  begin
    expect_kind = AX_DATA;
    value = 32'd0;
    case (group)
      AG_GLOBAL: begin
        k = draw(5);
        address = LR_REG_ID + k * 4;
        case (k)
          0: value = LR_ID_VALUE;
          1: value = LR_VERSION_VALUE;
          2: value = NPORT | (NALLOC << 4) | (NONU << 16);
          3: value = apb_status_now();
          default: value = am_scratch;
        endcase
      end
      AG_PORT: begin
        k = draw(12);
        address = port_reg(p, k * 4);
        value = am_reg[p*12+k];
      end
      AG_COMMIT: begin
        k = draw(9);
        case (k)
          0: address = port_reg(p, LR_P_COMMIT);
          1: begin
            address = port_reg(p, LR_P_COMMIT_STATUS);
            value = u_model.exp_result[p] << 4;
          end
          2: begin
            address = port_reg(p, LR_P_COMMIT_DETAIL);
            value = u_model.exp_rule[p] | (u_model.exp_index[p] << 4) | (u_model.exp_total[p] << 16);
          end
          3: begin

            // the frame number moves at every frame start, so the model judges it
            address = port_reg(p, LR_P_FRAME);
            expect_kind = AX_OK;
          end
          4: begin
            address = port_reg(p, LR_P_BANK);
            value = u_model.active_bank[p];
          end
          default: begin
            i = k - 5;
            address = port_reg(p, LR_P_CLUSTER01 + i * 4);
            value = u_model.cluster_active[p*8+2*i] | (u_model.cluster_active[p*8+2*i+1] << 16);
          end
        endcase
      end
      AG_ONU: begin
        k = draw(8);
        address = port_reg(p, LR_P_ONU_EN0 + k * 4);
        value = am_onu[p*8+k];
      end
      AG_QWN: begin
        k = draw(6);
        address = port_reg(p, LR_P_QW_START + k * 4);
        if (k < 2) value = am_qw[p*2+k];
        else if (k == 5) expect_kind = AX_ERROR;
      end
      AG_EVQ: begin
        k = draw(2);
        if (k == 0) begin
          address = port_reg(p, LR_P_EVQ_STATUS);
          expect_kind = AX_OK;
        end else begin
          address = port_reg(p, LR_P_EVQ_CTRL);
          value = u_model.evq_irq_en[p];
        end
      end
      AG_COUNTER: begin

        // the replay and the used words move the counters, so the model judges them
        address = entry_address(LR_WIN_COUNTERS, p, draw(24), draw(4) * 4);
        expect_kind = AX_OK;
      end
      AG_SHADOW, AG_ACTIVE: begin

        // Shadow entries from WRITE_FIRST up are written in the same sequences, so only the active reads go there.
        i = (draw(4) == 0 && group == AG_ACTIVE) ? draw(NALLOC) : draw((group == AG_SHADOW) ? WRITE_FIRST : 24);
        column = draw(3);
        address = entry_address((group == AG_SHADOW) ? LR_WIN_CFG_SHADOW : LR_WIN_CFG_ACTIVE, p, i, column * 4);
        value = (group == AG_SHADOW) ? u_model.cfg_shadow[p*NALLOC+i][column*32+:32] :
            u_model.cfg_active[p*NALLOC+i][column*32+:32];
      end
      default: begin
        address = entry_address(draw(2) ? LR_WIN_CFG_SHADOW : LR_WIN_CFG_ACTIVE, p, draw(NALLOC), 4'hC);
      end
    endcase
    as_add(1'b0, address, 32'd0, gap, group, expect_kind, value);
  end
endtask

// add one write that the test mirrors and reads back later in the sequence
task automatic as_write(input integer p, input integer gap);
  integer k;
  integer i;
  integer column;
  reg [31:0] value;
  reg [LR_PADDR_W-1:0] address;
  begin
    case (draw(5))
      0: begin
        am_scratch = apb_word();
        as_add(1'b1, LR_REG_SCRATCH, am_scratch, gap, AG_GLOBAL, AX_OK, 0);
        as_add(1'b0, LR_REG_SCRATCH, 0, draw(2), AG_GLOBAL, AX_DATA, am_scratch);
      end
      1: begin
        k = draw(12);
        value = apb_reg_value(k);
        am_reg[p*12+k] = value & apb_reg_mask(k);
        as_add(1'b1, port_reg(p, k * 4), value, gap, AG_PORT, AX_OK, 0);
        as_add(1'b0, port_reg(p, k * 4), 0, draw(2), AG_PORT, AX_DATA, am_reg[p*12+k]);
      end
      2: begin

        // ONUs 8 and up carry no allocation, so the maps do not change
        k = draw(8);
        value = apb_word();
        if (k == 0) value[7:0] = am_onu[p*8][7:0];
        if (k * 32 >= NONU) am_onu[p*8+k] = 32'd0;
        else if ((k + 1) * 32 > NONU) am_onu[p*8+k] = value & ((32'd1 << (NONU - k * 32)) - 1);
        else am_onu[p*8+k] = value;
        as_add(1'b1, port_reg(p, LR_P_ONU_EN0 + k * 4), value, gap, AG_ONU, AX_OK, 0);
        as_add(1'b0, port_reg(p, LR_P_ONU_EN0 + k * 4), 0, draw(2), AG_ONU, AX_DATA, am_onu[p*8+k]);
      end
      3: begin
        k = draw(2);
        value = apb_word();
        am_qw[p*2+k] = value & 32'h0000_FFFF;
        as_add(1'b1, port_reg(p, LR_P_QW_START + k * 4), value, gap, AG_QWN, AX_OK, 0);
        as_add(1'b0, port_reg(p, LR_P_QW_START + k * 4), 0, draw(2), AG_QWN, AX_DATA, am_qw[p*2+k]);
      end
      default: begin

        // entries from WRITE_FIRST up stay out of every committed table
        i = WRITE_FIRST + draw(NALLOC - WRITE_FIRST);
        column = draw(3);
        value = apb_word();
        if (column == 2) value[31:16] = 16'd0;
        address = entry_address(LR_WIN_CFG_SHADOW, p, i, column * 4);
        as_add(1'b1, address, value, gap, AG_SHADOW, AX_OK, 0);
        as_add(1'b0, address, 0, draw(2), AG_SHADOW, AX_DATA, value);
      end
    endcase
  end
endtask

// take the mirrors from the state the model predicts
task automatic am_load;
  integer p;
  integer k;
  begin
    am_scratch = u_model.scratch;
    for (p = 0; p < NPORT; p = p + 1) begin
      for (k = 0; k < 12; k = k + 1) am_reg[p*12+k] = u_model.reg_shadow[p*12+k];
      for (k = 0; k < 8; k = k + 1) am_onu[p*8+k] = (k * 32 < NONU) ? u_model.onu_now[p][k*32+:32] : 32'd0;
      am_qw[p*2] = u_model.qw_start[p];
      am_qw[p*2+1] = u_model.qw_length[p];
    end
  end
endtask

// Read the event queue of a port empty with the reader stopped, the data reads back to back.
task automatic as_drain_events(input integer p);
  reg was_on;
  integer level;
  integer k;
  begin
    was_on = evq_reader_on[p];
    evq_reader_on[p] = 1'b0;
    wait_bus;
    as_clear;
    as_add(1'b0, port_reg(p, LR_P_EVQ_STATUS), 0, 1, AG_EVQ, AX_OK, 0);
    as_run("event queue level", ACCESS_LIMIT);
    level = u_apb.seq_read_data[0][4:0];
    as_clear;
    for (k = 0; k < level; k = k + 1) as_add(1'b0, port_reg(p, LR_P_EVQ_DATA), 0, (k == 0) ? 1 : 0, AG_EVQ, AX_OK, 0);
    as_add(1'b0, port_reg(p, LR_P_EVQ_STATUS), 0, 0, AG_EVQ, AX_OK, 0);
    as_run("event queue drain", ACCESS_LIMIT);
    $display("cycle %0d: port %0d: %0d events read back to back", tb_cycle, p, level);
    evq_reader_on[p] = was_on;
  end
endtask

// print the tally and check that every allowed count was seen
task automatic ag_report;
  integer g;
  integer b;
  string counts;
  string bound;
  begin
    $display("wait states of %0d reads and %0d writes in %0d sequences:", ag_reads[0] + ag_reads[1] + ag_reads[2] +
             ag_reads[3] + ag_reads[4] + ag_reads[5] + ag_reads[6] + ag_reads[7] + ag_reads[8] + ag_reads[9] +
             ag_reads[10], ag_writes, as_sequences);
    for (g = 0; g < AG_GROUPS; g = g + 1) begin
      counts = "";
      for (b = 0; b < AG_BINS; b = b + 1)
        if (ag_tally[g*AG_BINS+b] != 0 && b == AG_BINS - 1)
          counts = {counts, $sformatf(" %0d+:%0d", b, ag_tally[g*AG_BINS+b])};
        else if (ag_tally[g*AG_BINS+b] != 0) counts = {counts, $sformatf(" %0d:%0d", b, ag_tally[g*AG_BINS+b])};
      bound = "no bound";
      if (ag_max_allowed[g] >= 0) bound = $sformatf("%0d", ag_max_allowed[g]);
      $display("  %s: %0d reads, %0d data checked, %0d back to back, %0d after idle, allowed %0d to %s, seen %0d to %0d, tally%s",
               ag_name(g), ag_reads[g], ag_checked[g], ag_back_to_back[g], ag_after_idle[g], ag_min_allowed[g], bound,
               ag_least[g], ag_most[g], counts);
      tb_check(ag_reads[g] > 0, $sformatf("no read of the %s", ag_name(g)));
      if (g != AG_INIT)
        tb_check(ag_back_to_back[g] > 0 && ag_after_idle[g] > 0,
                 $sformatf("the %s were not read both back to back and after idle cycles", ag_name(g)));
    end

    // Groups with one allowed count must show it. The tables must show the free slice (a grant
    // at the request, two or fewer wait states) and a busy one (three or more).
    for (g = AG_GLOBAL; g <= AG_COLUMN3; g = g + 1)
      if (ag_min_allowed[g] == ag_max_allowed[g])
        tb_check(ag_tally[g*AG_BINS+ag_min_allowed[g]] > 0,
                 $sformatf("the %s never took their %0d wait states", ag_name(g), ag_min_allowed[g]));
    for (g = AG_SHADOW; g <= AG_ACTIVE; g = g + 1) begin
      tb_check(ag_least[g] >= 0 && ag_least[g] <= 2, $sformatf("no read of the %s found its slice free", ag_name(g)));
      tb_check(ag_most[g] >= 3, $sformatf("no read of the %s waited for a busy slice", ag_name(g)));
    end
  end
endtask

// Reads of every register group, back to back with PSEL held and after idle cycles, at points
// of the frame from the frame start, where the jobs read the tables, to its quiet end.
task automatic test_apb_read_wait;
  integer register_waits;
  integer round;
  integer rounds;
  integer p;
  integer k;
  integer i;
  integer offset;
  integer start;
  integer offsets[0:7];
  begin
    register_waits = 1;
    void'($value$plusargs("reg_read_waits=%d", register_waits));
    rounds = 24;
    void'($value$plusargs("rounds=%d", rounds));
    ag_setup(register_waits);
    $display("register reads must take %0d wait states", register_waits);
    offsets[0] = 8;
    offsets[1] = 300;
    offsets[2] = 1200;
    offsets[3] = frame_cycles * 43 / 500;
    offsets[4] = frame_cycles * 86 / 500;
    offsets[5] = frame_cycles * 129 / 500;
    offsets[6] = frame_cycles / 2;
    offsets[7] = co_offset + 200;

    // accesses in the first cycles after reset, while the tables are cleared
    reset_block(10);
    repeat (2) @(posedge clk);
    as_clear;
    as_add(1'b0, LR_REG_STATUS, 0, 0, AG_GLOBAL, AX_DATA, 32'd0);
    as_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 5, LR_E_CTRL), 0, 0, AG_INIT, AX_DATA, 32'd0);
    as_add(1'b0, entry_address(LR_WIN_CFG_ACTIVE, NPORT - 1, NALLOC - 1, LR_E_MAX), 0, 0, AG_INIT, AX_DATA, 32'd0);
    as_add(1'b0, entry_address(LR_WIN_COUNTERS, 1, 7, LR_E_USED_LO), 0, 1, AG_INIT, AX_DATA, 32'd0);
    as_add(1'b0, port_reg(0, LR_P_EVQ_STATUS), 0, 0, AG_EVQ, AX_DATA, 32'd0);
    as_add(1'b0, LR_REG_STATUS, 0, 0, AG_GLOBAL, AX_DATA, 32'd1);
    as_run("initialization", ACCESS_LIMIT);
    $display("cycle %0d: table reads after reset waited %0d, %0d and %0d cycles", tb_cycle, u_apb.seq_waits[1],
             u_apb.seq_waits[2], u_apb.seq_waits[3]);

    // a small table with lost bursts on every port, so that counters and events move
    watchdog_enable = 1'b1;
    start_strobes(1'b1, 0);
    for (p = 0; p < nports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_small_table(p, p);
      enable_onus(p, 8);
      for (i = 0; i < 18; i = i + 1) begin
        traffic_mode[p*NALLOC+i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_ON_OFF;
        traffic_rate[p*NALLOC+i] = 300;
      end
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit_admitted(0);
      if (NPORT > 1) commit_admitted(1);
      if (NPORT > 2) commit_admitted(2);
      if (NPORT > 3) commit_admitted(3);
    join
    g_port[0].u_up.missing_permille = 40;
    g_port[1].u_up.missing_permille = 40;
    u_model.clear_statistics;
    run_frames(0, 2);
    wait_bus;
    am_load;
    $display("cycle %0d: tables committed on %0d ports, reading from the next frame", tb_cycle, nports);

    // mixed sequences at points of the frame
    start = u_strobe.fs_count[0];
    for (round = 0; round < rounds; round = round + 1) begin
      offset = offsets[round%8];
      if (round % 8 == 0) wait_frames(0, 1);
      wait_in_frame(0, offset);
      p = draw(nports);
      as_clear;

      // The aligned ports run their jobs in turn, so each early offset finds one port in pass 1.
      // Only the first read of the train meets the pass, so the window it reads alternates.
      if (offset < offsets[6])
        for (k = 0; k < 4; k = k + 1)
          as_read(((k + round + round / 8) % 2) ? AG_ACTIVE : AG_SHADOW, (offset / offsets[3]) % nports, (k == 0) ? 1 : 0);
      while (as_count < SEQ_SLOTS - 2) begin
        if (draw(6) == 0) as_write(p, draw(2) ? 0 : 1 + draw(3));
        else as_read(draw(AG_INIT), draw(3) ? p : draw(nports), (draw(2) == 0) ? 0 : 1 + draw(3));
      end
      as_run($sformatf("round %0d", round), ACCESS_LIMIT);
      $display("cycle %0d: round %0d, %0d accesses from %0d cycles after the frame start", tb_cycle, round, as_count,
               offset);
      if (round % 6 == 5) as_drain_events(round % nports);
    end
    ag_report;
    g_port[0].u_up.missing_permille = 0;
    g_port[1].u_up.missing_permille = 0;
    run_frames(0, 2);
    for (p = 0; p < nports; p = p + 1) check_port(p, u_strobe.fs_count[0] - start - 2, 0);
  end
endtask

// Writes to the shadow bank of a port while its commit is pending, a few cycles before the flip,
// in the cycle after COMMIT_STATUS first reads COPY, and just after the copy. The rejected
// writes must change nothing, the last must land, and the maps of the commit that follows must
// match the model.
task automatic test_apb_copy_write;
  integer flip_fs;
  integer flips;
  integer i;
  integer p;
  reg [31:0] rates_old;
  reg [31:0] rates_new;
  reg [31:0] status;
  begin
    if (frames == 0) frames = 4;
    ag_setup(0);
    bring_up(1'b1, 0);
    set_port(0, 38000, 1, 64, 3);
    load_small_table(0, 0);
    enable_onus(0, 8);
    for (i = 0; i < 18; i = i + 1) begin
      traffic_mode[i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_ON_OFF;
      traffic_rate[i] = 300;
    end
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 2);

    // a second table, whose fixed entries 0, 4, 8 and 12 carry 102 words
    load_small_table(0, 2);
    rates_old = 102;
    rates_new = 60;
    wait_bus;
    wait_frames(0, 1);
    wait_in_frame(0, 2000);
    flips = u_model.flips[0];
    commit_request(0);
    $display("cycle %0d: commit requested on port 0", tb_cycle);

    // rejected while the commit is pending
    as_clear;
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 0, AG_NONE, AX_OK, 0);
    as_add(1'b1, entry_address(LR_WIN_CFG_SHADOW, 0, 0, LR_E_RATES), rates_new, 0, AG_NONE, AX_ERROR, 0);
    as_add(1'b1, port_reg(0, LR_P_CAPACITY), 30000, 0, AG_NONE, AX_ERROR, 0);
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 0, AG_NONE, AX_OK, 0);
    as_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 0, LR_E_RATES), 0, 0, AG_NONE, AX_DATA, rates_old);
    as_add(1'b0, port_reg(0, LR_P_CAPACITY), 0, 0, AG_NONE, AX_DATA, 38000);
    as_run("pending", ACCESS_LIMIT);
    $display("cycle %0d: writes in phases %0d and %0d ended with PSLVERR %0d and %0d after %0d and %0d wait states",
             tb_cycle, u_apb.seq_read_data[0][3:1], u_apb.seq_read_data[3][3:1], u_apb.seq_error[1],
             u_apb.seq_error[2], u_apb.seq_waits[1], u_apb.seq_waits[2]);
    tb_check(u_apb.seq_read_data[0][0] && u_apb.seq_read_data[3][0] && u_apb.seq_read_data[3][3:1] < PHASE_FLIP,
             $sformatf("COMMIT_STATUS %h and %h around the writes of a commit that was just requested",
                       u_apb.seq_read_data[0], u_apb.seq_read_data[3]));
    tb_check(u_apb.seq_waits[1] == 0 && u_apb.seq_waits[2] == 0,
             "a write that the register file rejects did not complete in its first access cycle");

    // wait for the flip, then write a few cycles before the frame start that flips
    as_clear;
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 1, AG_NONE, AX_OK, 0);
    as_poll(0, STATUS_PHASE_MASK, STATUS_PENDING | (PHASE_FLIP << 1), frame_cycles);
    as_run("poll for FLIP", ACCESS_LIMIT);
    flip_fs = u_strobe.next_fs[0];
    $display("cycle %0d: commit waits for its flip, next frame start at cycle %0d", tb_cycle, flip_fs);
    tb_check(u_strobe.cycle < flip_fs - 20, "the commit reached FLIP too close to the frame start");
    while (u_strobe.cycle < flip_fs - 8) @(negedge clk);

    // just before the flip, then at once when COMMIT_STATUS first reads COPY
    as_clear;
    as_add(1'b1, entry_address(LR_WIN_CFG_SHADOW, 0, 4, LR_E_RATES), rates_new, 0, AG_NONE, AX_ERROR, 0);
    as_add(1'b1, port_reg(0, LR_P_CAPACITY), 31000, 0, AG_NONE, AX_ERROR, 0);
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 0, AG_NONE, AX_OK, 0);
    as_add(1'b1, entry_address(LR_WIN_CFG_SHADOW, 0, 8, LR_E_RATES), rates_new, 0, AG_NONE, AX_ERROR, 0);
    as_add(1'b1, port_reg(0, LR_P_CAPACITY), 32000, 0, AG_NONE, AX_ERROR, 0);
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 0, AG_NONE, AX_OK, 0);
    as_poll(2, STATUS_PHASE_MASK, STATUS_PENDING | (PHASE_COPY << 1), frame_cycles);
    as_run("flip and copy", ACCESS_LIMIT);
    $display("cycle %0d: write before the flip completed %0d cycles from the frame start with PSLVERR %0d", tb_cycle,
             as_end_cycle[0] - flip_fs, u_apb.seq_error[0]);
    $display("cycle %0d: COPY first read %0d cycles from the frame start after %0d polls, write completed %0d cycles from it with PSLVERR %0d after %0d wait states",
             tb_cycle, as_end_cycle[2] - flip_fs, u_apb.seq_polls, as_end_cycle[3] - flip_fs, u_apb.seq_error[3],
             u_apb.seq_waits[3]);
    tb_check(as_end_cycle[1] < flip_fs, "the writes before the flip completed at or after its frame start");
    tb_check(u_apb.seq_read_data[5][0] && u_apb.seq_read_data[5][3:1] == PHASE_COPY,
             $sformatf("COMMIT_STATUS %h after the writes in the copy phase", u_apb.seq_read_data[5]));

    // Let the flip follower read the bank before the copy read holds the bus. The specification
    // bounds no shadow read during the copy, so this one gets a longer limit of its own.
    while (u_model.flips[0] == flips && u_strobe.cycle < flip_fs + 400) @(negedge clk);
    wait_bus;
    as_clear;
    as_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 8, LR_E_RATES), 0, 1, AG_NONE, AX_DATA, rates_old);
    as_add(1'b0, port_reg(0, LR_P_CAPACITY), 0, 0, AG_NONE, AX_DATA, 38000);
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 0, AG_NONE, AX_OK, 0);
    as_run("copy read", COPY_LIMIT);
    $display("cycle %0d: shadow read in the copy phase took %0d wait states, COMMIT_STATUS then %h", tb_cycle,
             u_apb.seq_waits[0], u_apb.seq_read_data[2]);

    // just after the copy, then read every written place back
    as_clear;
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 0, AG_NONE, AX_OK, 0);
    as_add(1'b1, entry_address(LR_WIN_CFG_SHADOW, 0, 12, LR_E_RATES), rates_new, 0, AG_NONE, AX_OK, 0);
    as_add(1'b1, port_reg(0, LR_P_CAPACITY), 36000, 0, AG_NONE, AX_OK, 0);
    as_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 12, LR_E_RATES), 0, 0, AG_NONE, AX_DATA, rates_new);
    as_add(1'b0, port_reg(0, LR_P_CAPACITY), 0, 0, AG_NONE, AX_DATA, 36000);
    as_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 0, LR_E_RATES), 0, 0, AG_NONE, AX_DATA, rates_old);
    as_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 4, LR_E_RATES), 0, 0, AG_NONE, AX_DATA, rates_old);
    as_add(1'b0, entry_address(LR_WIN_CFG_SHADOW, 0, 8, LR_E_RATES), 0, 0, AG_NONE, AX_DATA, rates_old);
    as_add(1'b0, entry_address(LR_WIN_CFG_ACTIVE, 0, 8, LR_E_RATES), 0, 0, AG_NONE, AX_DATA, rates_old);
    as_add(1'b0, port_reg(0, LR_P_COMMIT_STATUS), 0, 0, AG_NONE, AX_DATA, 32'h10);
    as_poll(0, STATUS_PENDING, 0, frame_cycles);
    as_run("after the copy", ACCESS_LIMIT);
    $display("cycle %0d: copy ended after %0d polls, write after it completed with PSLVERR %0d", tb_cycle,
             u_apb.seq_polls, u_apb.seq_error[1]);
    tb_check(u_model.flips[0] == flips + 1, $sformatf("%0d flips of port 0, 1 expected", u_model.flips[0] - flips));
    commit_wait(0);
    run_frames(0, 2);

    // put the last write in force and compare the maps
    commit_admitted(0);
    tb_check(u_model.cfg_active[12][LR_CFG_FIXED_LSB+:LR_WORD_W] == rates_new && u_model.reg_active[0][15:0] == 36000,
             "the model did not take the writes made after the copy");
    u_model.clear_statistics;
    run_frames(0, frames);
    check_port(0, frames - 1, 0);
    for (p = 1; p < nports; p = p + 1) check_port(p, frames - 2, 0);
  end
endtask

// run one test of this file
task automatic run_apb_test(input string name);
  begin
    if (name == "apb_read_wait") test_apb_read_wait;
    else test_apb_copy_write;
  end
endtask

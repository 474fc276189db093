// Event queue prediction

localparam integer EVQ_RING = 1024;
localparam integer EVQ_NSRC = LR_EVS_N;

// expected events per port and source, in the order the source raises them
reg [LR_EV_W-1:0] evq_event[0:NPORT*EVQ_NSRC*EVQ_RING-1];
integer evq_slack[0:NPORT*EVQ_NSRC*EVQ_RING-1];
integer evq_head[0:NPORT*EVQ_NSRC-1];
integer evq_tail[0:NPORT*EVQ_NSRC-1];

// statistics per port and code
integer evq_offered[0:NPORT*16-1];
integer evq_masked[0:NPORT*16-1];
integer evq_read[0:NPORT*16-1];
integer evq_mismatch[0:NPORT-1];
integer evq_pops[0:NPORT-1];
integer evq_empty_reads[0:NPORT-1];
integer evq_fallback_late[0:NPORT-1];
reg evq_irq_en[0:NPORT-1];
reg [31:0] evq_last_status[0:NPORT-1];

task automatic evq_reset;
  integer p;
  integer s;
  begin
    for (p = 0; p < NPORT; p = p + 1) begin
      evq_irq_en[p] = 1'b1;
      evq_last_status[p] = 32'd0;
      for (s = 0; s < EVQ_NSRC; s = s + 1) begin
        evq_head[p*EVQ_NSRC+s] = 0;
        evq_tail[p*EVQ_NSRC+s] = 0;
      end
    end
  end
endtask

task automatic evq_clear_statistics;
  integer p;
  integer k;
  begin
    for (p = 0; p < NPORT; p = p + 1) begin
      evq_mismatch[p] = 0;
      evq_pops[p] = 0;
      evq_empty_reads[p] = 0;
      evq_fallback_late[p] = 0;
      for (k = 0; k < 16; k = k + 1) begin
        evq_offered[p*16+k] = 0;
        evq_masked[p*16+k] = 0;
        evq_read[p*16+k] = 0;
      end
    end
  end
endtask

initial begin
  evq_reset;
  evq_clear_statistics;
end

// source of an event code, as the interface specification groups them
function automatic integer evq_source(input [3:0] code);
  case (code)
    LR_EV_COMMIT_DONE, LR_EV_COMMIT_REJECT: evq_source = LR_EVS_CSR;
    LR_EV_FALLBACK: evq_source = LR_EVS_MAP;
    LR_EV_QW_REJECT, LR_EV_QW_DONE, LR_EV_PLOAM_DONE, MQ_EV_PLOAM_DROPPED: evq_source = LR_EVS_QWN;
    LR_EV_MISSING, LR_EV_ROGUE, LR_EV_PROTOCOL: evq_source = LR_EVS_MON;
    LR_EV_ALARM: evq_source = LR_EVS_ALARM;
    LR_EV_INGEST_FULL: evq_source = LR_EVS_RPT;
    default: evq_source = -1;
  endcase
endfunction

function automatic [LR_EV_W-1:0] evq_make(input [3:0] code, input integer frame, input integer index,
                                          input integer aux);
  reg [LR_EV_W-1:0] record;
  begin
    record = {LR_EV_W{1'b0}};
    record[LR_EV_CODE_LSB+:4] = code;
    record[LR_EV_FTAG_LSB+:LR_FTAG_W] = frame % 16;
    record[LR_EV_INDEX_LSB+:10] = index;
    record[LR_EV_AUX_LSB+:14] = aux;
    evq_make = record;
  end
endfunction

// A source raises an event. It is queued only when its code is enabled in the active configuration.
// Slack allows the frame tag to be that many frames later, for events whose cycle the pins do not fix.
task automatic evq_offer(input integer p, input [3:0] code, input integer frame, input integer index,
                         input integer aux, input integer slack);
  integer s;
  integer q;
  reg [31:0] enables;
  begin
    enables = reg_active[p*NREG+9];
    s = evq_source(code);
    if (!enables[code]) begin
      evq_masked[p*16+code] = evq_masked[p*16+code] + 1;
    end else begin
      q = p * EVQ_NSRC + s;
      evq_event[q*EVQ_RING+evq_tail[q]%EVQ_RING] = evq_make(code, frame, index, aux);
      evq_slack[q*EVQ_RING+evq_tail[q]%EVQ_RING] = slack;
      evq_tail[q] = evq_tail[q] + 1;
      evq_offered[p*16+code] = evq_offered[p*16+code] + 1;
    end
  end
endtask

// events still expected on a port
function automatic integer evq_pending(input integer p);
  integer s;
  integer total;
  begin
    total = 0;
    for (s = 0; s < EVQ_NSRC; s = s + 1) total = total + evq_tail[p*EVQ_NSRC+s] - evq_head[p*EVQ_NSRC+s];
    evq_pending = total;
  end
endfunction

// FALLBACK carries a timing-dependent AUX, so only its code and tag are compared
function automatic bit evq_equal(input [LR_EV_W-1:0] got, input [LR_EV_W-1:0] expected, input integer slack);
  reg [LR_EV_W-1:0] mask;
  integer k;
  reg match;
  begin
    mask = {LR_EV_W{1'b1}};
    mask[LR_EV_FTAG_LSB+:LR_FTAG_W] = {LR_FTAG_W{1'b0}};
    if (expected[LR_EV_CODE_LSB+:4] == LR_EV_FALLBACK) mask[LR_EV_AUX_LSB+:14] = 14'd0;
    match = 1'b0;
    for (k = 0; k <= slack; k = k + 1)
      if (((got ^ expected) & mask) == 0 &&
          got[LR_EV_FTAG_LSB+:LR_FTAG_W] == (expected[LR_EV_FTAG_LSB+:LR_FTAG_W] + k) % 16)
        match = 1'b1;
    evq_equal = match;
  end
endfunction

function automatic string evq_text(input [LR_EV_W-1:0] record);
  evq_text = $sformatf("code %0d ftag %0d index %0d aux %0d", record[3:0], record[7:4], record[17:8],
                       record[31:18]);
endfunction

// An event read from the queue must be the oldest unread event of its source.
task automatic evq_take(input integer p, input [LR_EV_W-1:0] got);
  integer s;
  integer q;
  reg [LR_EV_W-1:0] expected;
  begin
    s = evq_source(got[LR_EV_CODE_LSB+:4]);
    if (s < 0) begin
      evq_mismatch[p] = evq_mismatch[p] + 1;
      model_check(1'b0, $sformatf("port %0d: event with unused code read: %s", p, evq_text(got)));
    end else begin
      q = p * EVQ_NSRC + s;
      if (evq_head[q] == evq_tail[q]) begin
        evq_mismatch[p] = evq_mismatch[p] + 1;
        model_check(1'b0, $sformatf("port %0d: event read that the model does not expect: %s", p, evq_text(got)));
      end else begin
        expected = evq_event[q*EVQ_RING+evq_head[q]%EVQ_RING];
        if (!evq_equal(got, expected, evq_slack[q*EVQ_RING+evq_head[q]%EVQ_RING])) begin
          evq_mismatch[p] = evq_mismatch[p] + 1;
          model_check(1'b0, $sformatf("port %0d: event read %s, model expects %s", p, evq_text(got),
                                      evq_text(expected)));
        end else begin
          model_check(1'b1, "event");
        end
        evq_head[q] = evq_head[q] + 1;
        evq_read[p*16+got[3:0]] = evq_read[p*16+got[3:0]] + 1;

        // count the fallback events that name a complete map as late, for the tests that force one
        if (got[LR_EV_CODE_LSB+:4] == LR_EV_FALLBACK && got[LR_EV_AUX_LSB+:14] == 14'd1)
          evq_fallback_late[p] = evq_fallback_late[p] + 1;
      end
    end
  end
endtask

// After an overflow the block kept a prefix of every source. Drop what the block dropped.
task automatic evq_resync(input integer p);
  integer s;
  begin
    for (s = 0; s < EVQ_NSRC; s = s + 1) evq_head[p*EVQ_NSRC+s] = evq_tail[p*EVQ_NSRC+s];
  end
endtask

// EVQ_STATUS fields
localparam integer EVQ_LEVEL_LSB = 0;
localparam integer EVQ_LEVEL_W = 5;
localparam integer EVQ_OVERFLOW = 8;
localparam integer EVQ_PENDING = 9;
localparam integer EVQ_IRQ = 10;
localparam integer EVQ_DEPTH = 16;

// event-queue registers of a port: a read of EVQ_DATA takes the oldest event
task automatic evq_apb(input integer p, input integer offset, input bit write, input [31:0] data,
                       input [3:0] strobe, input [31:0] read_data, input bit error, output bit known,
                       output [31:0] expected, output bit expect_error);
  reg pending;
  begin
    known = 1'b0;
    expected = 32'd0;
    expect_error = 1'b0;
    if (offset == LR_P_EVQ_DATA && !write) begin
      if (!error) evq_take(p, read_data);
      else model_check(read_data == 0, $sformatf("port %0d: EVQ_DATA read with PSLVERR returned %h", p, read_data));
      if (!error) evq_pops[p] = evq_pops[p] + 1;
      else evq_empty_reads[p] = evq_empty_reads[p] + 1;
    end else if (offset == LR_P_EVQ_STATUS && !write) begin
      pending = read_data[EVQ_LEVEL_LSB+:EVQ_LEVEL_W] != 0 || read_data[EVQ_OVERFLOW];
      model_check(read_data[EVQ_LEVEL_LSB+:EVQ_LEVEL_W] <= EVQ_DEPTH && read_data[EVQ_PENDING] == pending &&
                  read_data[EVQ_IRQ] == (pending && evq_irq_en[p]) &&
                  (read_data & ~32'h0000_071F) == 32'd0,
                  $sformatf("port %0d: EVQ_STATUS %h is not consistent, IRQ_EN %0d", p, read_data, evq_irq_en[p]));
      evq_last_status[p] = read_data;
    end else if (offset == LR_P_EVQ_CTRL) begin
      known = !write;
      expected = {31'd0, evq_irq_en[p]};
      if (write && !error && strobe[0]) evq_irq_en[p] = data[0];
    end
  end
endtask

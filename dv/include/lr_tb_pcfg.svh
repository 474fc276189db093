// Unit configuration fields for unit testbenches
//
// Included inside a testbench module. The testbench keeps the port
// configuration of each port and bank in the LR_PCFG_* layout, and these
// functions form from it what lr_csr presents to the units.

// job row of one port and bank, as lr_csr reads it at a job start
function automatic [LR_JC_W-1:0] tb_job_row(input [LR_PCFG_W-1:0] pcfg);
  reg [LR_JC_W-1:0] row;
  integer k;
  begin
    row = {LR_JC_W{1'b0}};
    row[LR_JC_CAP_LSB+:16] = pcfg[LR_PCFG_CAP_LSB+:16];
    row[LR_JC_DBA_LSB+:4] = pcfg[LR_PCFG_DBA_LSB+:4];
    for (k = 0; k < LR_NPROF; k = k + 1) begin
      row[LR_JC_OH_LSB+k*LR_JC_OH_W+:LR_JC_OH_W] =
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] +
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] +
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8];
    end
    for (k = 0; k < 8; k = k + 1) begin
      row[LR_JC_CLUSTER_LSB+k*LR_JC_CLUSTER_W+:LR_JC_CLUSTER_W] =
          pcfg[LR_PCFG_CLUSTER_LSB+k*16+:LR_JC_CLUSTER_W];
    end
    tb_job_row = row;
  end
endfunction

// replay fields of one port and bank
function automatic [LR_RPC_W-1:0] tb_replay_fields(input [LR_PCFG_W-1:0] pcfg);
  reg [LR_RPC_W-1:0] fields;
  reg [7:0] lead;
  integer k;
  begin
    fields = {LR_RPC_W{1'b0}};
    for (k = 0; k < LR_NPROF; k = k + 1) begin
      lead = pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] +
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8];
      fields[k*LR_RPC_PROF_W+LR_RPC_LEAD_LSB+:8] = lead;
      fields[k*LR_RPC_PROF_W+LR_RPC_OH_LSB+:8] =
          lead + pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8];
    end
    fields[LR_RPC_TMHIGH_LSB+:8] = pcfg[LR_PCFG_TMHIGH_LSB+:8];
    tb_replay_fields = fields;
  end
endfunction

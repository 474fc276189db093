// Burst profile setting for unit testbenches
//
// Included inside a testbench module after its declaration of the port
// configuration vector csr_pcfg.

// set the guard, preamble and delimiter of one profile of a port and bank
task automatic set_profile(input integer port, input integer bank, input integer prof,
                           input integer guard, input integer preamble, input integer delim);
  integer base;
  begin
    base = (port * 2 + bank) * LR_PCFG_W + LR_PCFG_PROF_LSB + prof * LR_PCFG_PROF_W;
    csr_pcfg[base+LR_PROF_GUARD_LSB+:8] = guard[7:0];
    csr_pcfg[base+LR_PROF_PRE_LSB+:8] = preamble[7:0];
    csr_pcfg[base+LR_PROF_DELIM_LSB+:8] = delim[7:0];
  end
endtask

# Linarite-DBA timing constraints

# 400 MHz core clock
set clk_period 2500

# Clock uncertainty figures (ps)
# The jitter is a budget for the cycle-to-cycle jitter of the line card's
# core clock. The skew is a budget for the clock tree that is not built yet.
# Hold takes no jitter, because a hold check launches and captures on the
# same edge.
set clock_jitter 25
set clock_skew 60

# The flow sources this file again before clock tree synthesis (PRE_CTS_TCL
# in syn/config.mk), with the constraints already loaded. From then on the
# propagated clock carries the real skew, so only the jitter stays.
if {[llength [all_clocks]] > 0} {
  set_clock_uncertainty -setup $clock_jitter [all_clocks]
  set_clock_uncertainty -hold 0 [all_clocks]
  return
}

# the flow names the block or unit it lays out
set design lr_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
  current_design $design
}

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup [expr {$clock_jitter + $clock_skew}] [get_clocks clk]
set_clock_uncertainty -hold $clock_skew [get_clocks clk]

# Port budgets
# The block's own ports face the line card with 40% of the period outside
# on each side. Between two units a connection is given the time after the
# clock edge at which the driving unit's port is valid (valid_at). The
# driver's output delay is the period less that time, and the receiver's
# input delay is that time plus the wire between the units, less the jitter
# that both unit runs charge and the assembled path pays once. The two
# delays of every connection therefore add up to the period plus the wire
# less the jitter, and a connection through a unit whose output is
# combinational from its inputs takes the valid time of its input, the wire
# and the unit's own share.
set block_delay [expr {$clk_period * 0.4}]
# The wire delay is an estimate for a buffered route between two units of
# the assembled block, the gates of lr_top on the way included.
set wire_delay 60
set default_valid_at [expr {($clk_period - $wire_delay + $clock_jitter) / 2}]

# Valid times of unit ports, first match wins: units, port names (without
# their bit index) and the valid time in ps, or "block" for a port wired to a
# port of lr_top. Every other unit port takes the default split.
set port_valid_at {
  lr_csr {psel penable pwrite paddr pwdata pstrb pprot prdata pready pslverr} block
  lr_rpt {st_valid st_data st_ready} block
  lr_map {gd_valid gd_data gd_ready} block
  lr_tln {tl_valid tl_data tl_ready} block
  lr_evq {irq} block
  lr_asg {fs} block

  * {rst_n fs co} 150
  * {csr_init_done rpt_init_done asg_init_done tme_init_done init_done} 300

  * {asg_p1_rd asg_p1_port asg_p1_bank asg_p1_index} 210
  * {tme_used_ready} 600
  * {used_ready rpt_used_valid} 1030
  * {mon_used_ready} 750
  * {rpt_req} 250
  * {cfg_req} 300
  * {asg_pass} 530
  * {rpt_gnt cfg_gnt} 940
  * {map_rp_valid rpt_rp_ready tme_rp_ready tln_rp_ready mon_rp_ready map_rp_ready tln_rp_valid
     mon_rp_valid} 1300

  * {tme_busy} 400
  * {rpt_fs_ready} 950
  * {asg_busy asg_pass1_done asg_job_done bpl_busy map_replay_busy map_standby_busy
     csr_bank csr_frame_num csr_dba_tag csr_dba_first csr_fbj_req} 800
  * {job_start job_port job_kind job_bank job_frame job_dba_tag job_dba_first job_abort} 1620

  * {csr_job_cfg qwn_job_win_count qwn_job_win_words} 600

  * {csr_ur_req csr_ur_write csr_ur_port csr_ur_addr csr_ur_wdata csr_ur_strb} 1000
}
# Reasons for the valid times of the table
# - rst_n, fs and co leave flops of lr_top (the reset synchronizer and the
#   strobe registers). lr_asg takes frame_start straight from the block port.
# - The init flags leave flops of four units and meet in one AND gate of
#   lr_top, which the wire delay covers.
# - Used-word handshake: lr_tme forms its used-word ready from the skid
#   flops of each port and init_done (valid at 300 ps), and lr_top gates it
#   with the ready of lr_mon and gates the valid of lr_rpt with both readies.
#   lr_rpt takes the ready into the issue of its updates and the pop of its
#   ingest FIFO. Its used_ready input and its used-word valid are budgeted at
#   1,030 ps, later than either ready (lr_mon 750 ps).
# - Slice grants: lr_rpt and lr_csr drive their slice requests from
#   registers, and lr_arb grants them combinationally with the pass of
#   lr_asg, which leaves flops of lr_asg through its state decode. The grant
#   then leaves lr_rpt most of the period for the issue of its updates, and
#   lr_csr for the address and enables of its slice RAMs. The request flops
#   of lr_csr also feed its own grant logic, so their valid time allows for
#   that fanout.
# - Replay handshake: the replay readies of lr_tme are combinational from the
#   pass 1 read address of lr_asg, which leaves flops that drive nothing
#   else, and lr_top gates each valid and ready with the other
#   consumers' readies. The readies (lr_tme 1,259 ps) and lr_map after
#   map_rp_ready (1,103 ps) share what is left of the period.
# - Job fields: lr_arb forms the job start and fields combinationally from the
#   busy flags and passes of the units and the frame state of lr_csr (up to
#   492 ps), and lr_rpt forms its FS ready combinationally from tme_busy and
#   its own pipeline state. tme_busy leaves per-port flags of lr_tme through
#   one OR gate. The other inputs of the job fields are valid at 800 ps.
# - The job configuration and the window count feed the pass 1 arithmetic of
#   lr_asg (1,586 ps after csr_job_cfg) and leave flops of lr_csr and lr_qwn.
# - The unit register bus leaves flops of lr_csr that take the APB access in
#   its setup phase. Synthesis merges them with the flops of the register
#   access, whose fanout inside lr_csr brings the bus to about 700 ps, and
#   the receivers only decode it.

# port delays of the block or of one unit
proc port_valid_time {design port} {
  global port_valid_at default_valid_at
  foreach {units names valid_at} $port_valid_at {
    if {$units ne "*" && [lsearch -exact $units $design] < 0} {
      continue
    }
    foreach name $names {
      if {$name eq $port} {
        return $valid_at
      }
    }
  }
  return $default_valid_at
}

# Port delays are timed from the clock pin of one of the block's own flops.
# The flops at the other end of a port sit in a neighbouring unit on the same
# clock tree, so after clock tree synthesis their clock arrives with about the
# same insertion delay. Timed from the clock port instead, the insertion delay
# would be false hold to repair at every flop fed from an input. Before clock
# tree synthesis the clock is ideal and the reference pin adds nothing.
set reference_pin ""
foreach pin [all_registers -clock_pins -edge_triggered] {
  if {![string match "*u_macro*" [get_full_name $pin]]} {
    set reference_pin $pin
    break
  }
}

# group the ports by delay
set input_groups [dict create]
set output_groups [dict create]
foreach port [all_inputs -no_clocks] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
  set valid_at [port_valid_time $design $name]
  if {$design eq "lr_top" || $valid_at eq "block"} {
    set delay $block_delay
  } else {
    set delay [expr {$valid_at + $wire_delay - $clock_jitter}]
  }
  dict lappend input_groups $delay $port
}
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
  set valid_at [port_valid_time $design $name]
  if {$design eq "lr_top" || $valid_at eq "block"} {
    set delay $block_delay
  } else {
    set delay [expr {$clk_period - $valid_at}]
  }
  dict lappend output_groups $delay $port
}

# apply the port delays
dict for {delay ports} $input_groups {
  set_input_delay -clock clk -reference_pin $reference_pin -max $delay $ports
  set_input_delay -clock clk -reference_pin $reference_pin -min 50 $ports
}
dict for {delay ports} $output_groups {
  set_output_delay -clock clk -reference_pin $reference_pin -max $delay $ports
  set_output_delay -clock clk -reference_pin $reference_pin -min -50 $ports
}

# Inputs are driven by a BUFx2 of the platform, the usual drive of a unit's
# output, and each output carries four input pins of that buffer (0.51 fF
# each at the slow corner) for its fanout in the neighbouring unit. The wire
# between the units is in the wire delay of the port budgets.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.04 [all_outputs]

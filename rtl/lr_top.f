+incdir+rtl/include
rtl/common/lr_spram.v
rtl/common/lr_tpram.v
rtl/common/lr_rst_sync.v
rtl/arb/lr_arb_rr.v
rtl/arb/lr_arb.v
rtl/csr/lr_csr_slice.v
rtl/csr/lr_csr_scan.v
rtl/csr/lr_csr_store.v
rtl/csr/lr_csr_port.v
rtl/csr/lr_csr_read.v
rtl/csr/lr_csr.v
rtl/rpt/lr_rpt.v
rtl/rpt/lr_rpt_port.v
rtl/rpt/lr_rpt_fifo.v
rtl/rpt/lr_rpt_ingest.v
rtl/rpt/lr_rpt_issue.v
rtl/rpt/lr_rpt_rmw.v
rtl/rpt/lr_rpt_update.v
rtl/asg/lr_asg_div.v
rtl/asg/lr_asg_onu.v
rtl/asg/lr_asg_p1.v
rtl/asg/lr_asg_kind.v
rtl/asg/lr_asg_lapsum.v
rtl/asg/lr_asg_lap.v
rtl/asg/lr_asg_round.v
rtl/asg/lr_asg_pipe.v
rtl/asg/lr_asg.v
rtl/bpl/lr_bpl_ingest.v
rtl/bpl/lr_bpl_layout.v
rtl/bpl/lr_bpl_walk.v
rtl/bpl/lr_bpl.v
rtl/map/lr_map_pipe.v
rtl/map/lr_map_port.v
rtl/map/lr_map.v
rtl/qwn/lr_qwn_queue.v
rtl/qwn/lr_qwn_check.v
rtl/qwn/lr_qwn_port.v
rtl/qwn/lr_qwn.v
rtl/tme/lr_tme_port.v
rtl/tme/lr_tme.v
rtl/evq/lr_evq_port.v
rtl/evq/lr_evq.v
rtl/mon/lr_mon_fifo.v
rtl/mon/lr_mon_count.v
rtl/mon/lr_mon_match.v
rtl/mon/lr_mon.v
rtl/tln/lr_tln.v
rtl/top/lr_top.v

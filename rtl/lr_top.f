+incdir+rtl/include
rtl/common/lr_spram.v
rtl/common/lr_rst_sync.v
rtl/arb/lr_arb_rr.v
rtl/arb/lr_arb.v
rtl/csr/lr_csr_slice.v
rtl/csr/lr_csr_scan.v
rtl/csr/lr_csr.v
rtl/rpt/lr_rpt.v
rtl/rpt/lr_rpt_port.v
rtl/rpt/lr_rpt_fifo.v
rtl/rpt/lr_rpt_rmw.v
rtl/rpt/lr_rpt_update.v
rtl/asg/lr_asg_div.v
rtl/asg/lr_asg_pipe.v
rtl/asg/lr_asg.v
rtl/bpl/lr_bpl_ingest.v
rtl/bpl/lr_bpl_layout.v
rtl/bpl/lr_bpl_walk.v
rtl/bpl/lr_bpl.v
rtl/map/lr_map_reader.v
rtl/map/lr_map_port.v
rtl/map/lr_map.v
rtl/top/lr_top.v

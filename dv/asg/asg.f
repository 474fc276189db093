+incdir+rtl/include
+incdir+dv/include
+incdir+dv/model
rtl/common/lr_spram.v
rtl/common/lr_tpram.v
rtl/asg/lr_asg_div.v
rtl/asg/lr_asg_onu.v
rtl/asg/lr_asg_p1.v
rtl/asg/lr_asg_kind.v
rtl/asg/lr_asg_lapsum.v
rtl/asg/lr_asg_lap.v
rtl/asg/lr_asg_round.v
rtl/asg/lr_asg_pipe.v
rtl/asg/lr_asg.v
dv/asg/lr_asg_tb_model.sv
dv/asg/lr_asg_tb.sv

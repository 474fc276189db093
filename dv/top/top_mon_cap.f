// Top-level image of the monitor, event-queue, traffic-monitor and capacity tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_MON
+define+LR_TB_GROUP_CAP
-f dv/top/top.f

// Top-level image of the monitor, event-queue, traffic-monitor, capacity and round tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_MON
+define+LR_TB_GROUP_CAP
+define+LR_TB_GROUP_ROUNDS
-f dv/top/top.f

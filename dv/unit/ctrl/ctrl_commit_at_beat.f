// plusargs: +test=commit_at_beat
--top-module tb_ctrl
+incdir+dv/unit/ctrl
dv/unit/ctrl/tb_ctrl.sv

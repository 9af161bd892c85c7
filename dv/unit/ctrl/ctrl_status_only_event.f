// plusargs: +test=status_only
--top-module tb_ctrl
+incdir+dv/unit/ctrl
dv/unit/ctrl/tb_ctrl.sv

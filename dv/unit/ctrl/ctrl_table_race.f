// plusargs: +test=table_race
--top-module tb_ctrl
+incdir+dv/unit/ctrl
dv/unit/ctrl/tb_ctrl.sv

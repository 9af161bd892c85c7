// build: rx8
// plusargs: +test=table_share
--top-module tb_ctrl
+incdir+dv/unit/ctrl
dv/unit/ctrl/tb_ctrl.sv

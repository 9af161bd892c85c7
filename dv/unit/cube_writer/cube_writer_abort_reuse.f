// plusargs: +abort_reuse
--top-module tb_cube_writer
dv/unit/cube_writer/tb_cube_writer.sv
dv/formal/fv_cube_writer_sva.sv

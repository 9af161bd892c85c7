// plusargs: +ecc
--top-module tb_cube_writer
dv/unit/cube_writer/tb_cube_writer.sv

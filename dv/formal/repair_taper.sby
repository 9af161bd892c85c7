[tasks]
control
data

[options]
mode prove
depth 1
timeout 300

[engines]
control: smtbmc yices
data: smtbmc bitwuzla

[script]
control: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 sgr_pkg.sv fv_repair_taper_rom.sv sgr_repair_taper.sv sgr_repair_taper_mutant.sv fv_repair_taper.sv --top fv_repair_taper
data: read_slang -D SYNTHESIS -D SGR_RANGE_MAX=256 -D FV_DATA_TASK sgr_pkg.sv fv_repair_taper_rom.sv sgr_repair_taper.sv sgr_repair_taper_mutant.sv fv_repair_taper.sv --top fv_repair_taper
prep -top fv_repair_taper

[files]
rtl/sgr_config.svh
rtl/sgr_assert.svh
rtl/sgr_pkg.sv
dv/formal/fv_repair_taper_rom.sv
rtl/sgr_repair_taper.sv
build/formal/mutants/sgr_repair_taper_mutant.sv
dv/formal/fv_repair_taper.sv

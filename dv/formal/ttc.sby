# Trigger control, MAX_LATENCY=63
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --single-unit -D FORMAL --top sgr_formal_ttc sgr_pkg.sv sgr_ttc_maps.sv assertions_on.sv sgr_ttc_queue.sv sgr_ttc.sv sgr_formal_ttc.sv
prep -top sgr_formal_ttc

[files]
rtl/pkg/sgr_pkg.sv
rtl/periphery/sgr_ttc_maps.sv
dv/formal/assertions_on.sv
rtl/periphery/sgr_ttc_queue.sv
rtl/periphery/sgr_ttc.sv
dv/formal/sgr_formal_ttc.sv

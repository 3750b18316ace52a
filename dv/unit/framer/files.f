rtl/pkg/sgr_pkg.sv
rtl/common/sgr_fifo.sv
rtl/periphery/sgr_framer_sched.sv
rtl/periphery/sgr_framer_scrambler.sv
rtl/periphery/sgr_framer_gearbox.sv
rtl/periphery/sgr_framer_prbs.sv
rtl/periphery/sgr_framer.sv
dv/unit/framer/tb_framer.sv

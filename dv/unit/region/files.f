rtl/pkg/sgr_pkg.sv
rtl/common/sgr_sync.sv
rtl/matrix/sgr_region_front.sv
rtl/matrix/sgr_region_buffer.sv
rtl/matrix/sgr_region.sv
dv/unit/region/tb_region.sv

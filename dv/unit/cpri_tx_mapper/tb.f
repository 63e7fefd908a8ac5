rtl/hfh_pkg.sv
rtl/hfh_playout_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_dl_frame_buffer.sv
rtl/hfh_cpri_tx_mapper.sv
rtl/assert/hfh_cpri_tx_mapper_assert.sv
dv/unit/cpri_tx_mapper/tb.sv

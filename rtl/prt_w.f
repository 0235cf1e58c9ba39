// Build W: one channel, four samples per clock
rtl/common/prt_pkg.sv
rtl/common/prt_ram_sp.sv
rtl/common/prt_sync.sv
rtl/common/prt_fifo.sv
rtl/host/prt_host.sv
rtl/timing/prt_timing.sv
rtl/ingress/prt_ingress.sv
rtl/coarse/prt_coarse.sv
rtl/taps/prt_taps.sv
rtl/agc/prt_agc.sv
rtl/agc/prt_status.sv
rtl/geom/prt_geom.sv
rtl/amp/prt_amp.sv
rtl/group/prt_group.sv
rtl/prt_top.sv
